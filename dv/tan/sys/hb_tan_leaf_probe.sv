// =============================================================================
// hb_tan_leaf_probe.sv : controller-side monitor bound into every leaf
// =============================================================================

module hb_tan_leaf_probe #(
    parameter int LEAF           = 0,
    parameter int FUSE_ADDR_BITS = 10
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ctrl_rst_n,
    input logic                      ctrl_ready,
    input logic                      ctrl_irq,
    input logic                      fuse_read,
    input logic [FUSE_ADDR_BITS-6:0] fuse_addr,
    input logic [              31:0] fuse_rdata,
    input logic                      fuse_prog,
    input logic [FUSE_ADDR_BITS-1:0] fuse_prog_addr,
    input logic                      fuse_wait
);
  import hb_tan_probe_pkg::*;

  bit     quiet_before;
  bit     owed;
  longint started;
  bit     ready_before;
  bit     abandoned;  // a request was dropped since the last one opened
  bit     deferred;   // the open request may wait for the answer of a dropped one

  // A request opens after a cycle with both requests low and is answered in
  // the first cycle with wait low. The controller drops a request before its
  // answer only in its own reset.
  always @(posedge clk) begin
    automatic bit     request = fuse_read === 1'b1 || fuse_prog === 1'b1;
    automatic longint now = cycle + 1;

    if (clear_request) begin
      reads[LEAF]      <= 0;
      pulses[LEAF]     <= 0;
      waits[LEAF]      <= 0;
      wait_worst[LEAF] <= 0;
      wait_total[LEAF] <= 0;
      excess[LEAF]     <= 0;
    end

    if (!ctrl_rst_n) begin
      if (owed) begin
        events.push_back('{EVENT_ABANDON, LEAF, 1'b0, 0, 32'h0, now});
        abandoned <= 1'b1;
      end
      owed         <= 1'b0;
      quiet_before <= 1'b1;
    end else if (!rst_n) begin
      // A request held through a network reset is issued again by the leaf
      // and stays the same request for the model. Its wait starts again in
      // the first cycle after the reset, where the new access begins. A
      // request that rises in the reset is sent after it, so it opens here
      // with no request cycle, which keeps it out of the box wait bound.
      if (!owed && request && quiet_before) begin
        events.push_back('{EVENT_REQUEST, LEAF, fuse_prog === 1'b1,
                           fuse_prog === 1'b1 ? int'(fuse_prog_addr) : int'(fuse_addr), 32'h0,
                           -1});
        owed      <= 1'b1;
        deferred  <= abandoned;
        abandoned <= 1'b0;
        if (!clear_request) begin
          if (fuse_prog === 1'b1) pulses[LEAF] <= pulses[LEAF] + 1;
          else reads[LEAF] <= reads[LEAF] + 1;
        end
      end
      if (owed || request) started <= now + 1;
      quiet_before <= !request;
    end else begin
      if (!owed && request && quiet_before) begin
        events.push_back('{EVENT_REQUEST, LEAF, fuse_prog === 1'b1,
                           fuse_prog === 1'b1 ? int'(fuse_prog_addr) : int'(fuse_addr), 32'h0,
                           now});
        owed      <= 1'b1;
        started   <= now;
        deferred  <= abandoned;
        abandoned <= 1'b0;
        if (fuse_wait !== 1'b1) anomalies <= anomalies + 1;
        if (!clear_request) begin
          if (fuse_prog === 1'b1) pulses[LEAF] <= pulses[LEAF] + 1;
          else reads[LEAF] <= reads[LEAF] + 1;
        end
      end
      if (owed && !request) begin
        events.push_back('{EVENT_ABANDON, LEAF, 1'b0, 0, 32'h0, now});
        anomalies <= anomalies + 1;
        owed      <= 1'b0;
        abandoned <= 1'b1;
      end
      if (owed && request && fuse_wait === 1'b0) begin
        events.push_back('{EVENT_ANSWER, LEAF, fuse_prog === 1'b1, 0, fuse_rdata, now});
        owed <= 1'b0;
        if (!clear_request) begin
          waits[LEAF]      <= waits[LEAF] + 1;
          wait_total[LEAF] <= wait_total[LEAF] + (now - started);
          // The leaf holds the first request after a controller reset until
          // the answer of the dropped one has arrived, which the ports do not
          // show, so that wait is left out of the worst case.
          if (!deferred && now - started > wait_worst[LEAF]) wait_worst[LEAF] <= now - started;
          // A read held R > 16 cycles lengthens the reload by at most R - 14.
          if (fuse_prog !== 1'b1 && now - started + 1 > 16)
            excess[LEAF] <= excess[LEAF] + (now - started + 1 - 14);
        end
      end
      quiet_before <= !request;
    end

    // status sidebands
    ready[LEAF] <= ctrl_ready === 1'b1;
    irq[LEAF]   <= ctrl_irq === 1'b1;
    if (ctrl_ready === 1'b1 && !ready_before) ready_rise[LEAF] <= now;
    ready_before <= ctrl_ready === 1'b1;
  end
endmodule

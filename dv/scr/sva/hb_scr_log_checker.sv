// =============================================================================
// hb_scr_log_checker.sv : log FIFO and counter assertions
// =============================================================================

module hb_scr_log_checker #(
    parameter int LOG_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic        fix_log_valid,
    input logic [31:0] fix_log_data,
    input logic        alloc_log_valid,
    input logic [31:0] alloc_log_data,

    input logic        log_pop,
    input logic        clear,
    input logic [ 7:0] log_count,
    input logic [31:0] log_head,

    input logic [1:0] fix_cancel,
    input logic       fix_drop,
    input logic       event_drop,
    input logic       pass_done,

    input logic [15:0] soft_count,
    input logic [15:0] hard_count,
    input logic [15:0] uncorr_count,
    input logic [15:0] repair_count,
    input logic [15:0] cancel_count,
    input logic [15:0] fix_drop_count,
    input logic [15:0] event_drop_count,
    input logic [15:0] log_drop_count,
    input logic [15:0] pass_count,

    input logic irq_uncorr,
    input logic irq_hard,
    input logic irq_repaired,
    input logic irq_repair_fail,
    input logic irq_drop,
    input logic irq_spare_bad
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_scr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int COUNTERS = 9;

  // ------------------------------------------------------------ reference FIFO
  // An alloc entry that arrives with a fix entry goes in one cycle later,
  // ahead of that cycle's entries. A pop in the same cycle frees no room.
  logic [31:0] queue      [       $];
  logic [15:0] expected   [COUNTERS];
  int          dropped;
  logic        held;
  logic [31:0] held_entry;

  function automatic logic [15:0] saturate(input logic [15:0] value, input int step);
    return (int'(value) + step > 16'hFFFF) ? 16'hFFFF : value + 16'(step);
  endfunction

  function automatic int kind_count(input logic [3:0] kind);
    return int'(fix_log_valid && (fix_log_data[LOG_TYPE_LSB+:4] == kind)) +
        int'(alloc_log_valid && (alloc_log_data[LOG_TYPE_LSB+:4] == kind));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
      held <= 1'b0;
      for (int c = 0; c < COUNTERS; c++) expected[c] <= 16'd0;
    end else begin
      automatic int space = LOG_DEPTH - queue.size();
      automatic int drops = 0;
      automatic int steps[COUNTERS];
      automatic logic [31:0] arriving[$];

      if (held) arriving.push_back(held_entry);
      if (fix_log_valid) arriving.push_back(fix_log_data);
      if (alloc_log_valid && !fix_log_valid) arriving.push_back(alloc_log_data);
      held <= alloc_log_valid && fix_log_valid;
      if (alloc_log_valid && fix_log_valid) held_entry <= alloc_log_data;

      if (log_pop && queue.size() != 0) void'(queue.pop_front());
      foreach (arriving[i]) begin
        if (space > 0) begin
          queue.push_back(arriving[i]);
          space--;
        end else begin
          drops++;
        end
      end

      steps[0] = kind_count(LOG_SOFT);
      steps[1] = kind_count(LOG_HARD);
      steps[2] = kind_count(LOG_UNCORR);
      steps[3] = kind_count(LOG_REPAIR);
      steps[4] = int'(fix_cancel);
      steps[5] = int'(fix_drop);
      steps[6] = int'(event_drop);
      steps[7] = drops;
      steps[8] = int'(pass_done);
      for (int c = 0; c < COUNTERS; c++) begin
        expected[c] <= clear ? 16'(steps[c]) : saturate(expected[c], steps[c]);
      end
      dropped <= drops;
    end
  end

  // ------------------------------------------------------------ FIFO
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(log_count) == queue.size());

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(log_count) <= LOG_DEPTH);

  a_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue.size() == 0) ? (log_head == 32'd0) : (log_head == queue[0]));

  a_empty_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_pop && (log_count == 8'd0) && !fix_log_valid && !alloc_log_valid |=> log_count == 8'd0);

  // ------------------------------------------------------------ counters
  a_soft_count :
  assert property (@(posedge clk) disable iff (!rst_n) soft_count == expected[0]);

  a_hard_count :
  assert property (@(posedge clk) disable iff (!rst_n) hard_count == expected[1]);

  a_uncorr_count :
  assert property (@(posedge clk) disable iff (!rst_n) uncorr_count == expected[2]);

  a_repair_count :
  assert property (@(posedge clk) disable iff (!rst_n) repair_count == expected[3]);

  a_cancel_count :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_count == expected[4]);

  a_fix_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) fix_drop_count == expected[5]);

  a_event_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) event_drop_count == expected[6]);

  a_log_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) log_drop_count == expected[7]);

  a_pass_count :
  assert property (@(posedge clk) disable iff (!rst_n) pass_count == expected[8]);

  // ------------------------------------------------------------ interrupt events
  a_drop_irq :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> irq_drop == ((dropped != 0) || $past(
      event_drop
  )));

  a_uncorr_irq :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> irq_uncorr == $past(
      kind_count(LOG_UNCORR) != 0
  ));

  a_hard_irq :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> irq_hard == $past(
      kind_count(LOG_HARD) != 0
  ));

  a_repaired_irq :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> irq_repaired == $past(
      kind_count(LOG_REPAIR) != 0
  ));

  a_repair_fail_irq :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> irq_repair_fail == $past(
      (kind_count(LOG_NO_SPARE) + kind_count(LOG_REFUSED) + kind_count(LOG_ABORT)) != 0
  ));

  a_spare_bad_irq :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> irq_spare_bad == $past(
      kind_count(LOG_SPARE_BAD) != 0
  ));

endmodule

bind hb_scr_log hb_scr_log_checker #(
    .LOG_DEPTH(LOG_DEPTH)
) u_hb_scr_log_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .fix_log_valid   (fix_log_valid),
    .fix_log_data    (fix_log_data),
    .alloc_log_valid (alloc_log_valid),
    .alloc_log_data  (alloc_log_data),
    .log_pop         (log_pop),
    .clear           (clear),
    .log_count       (log_count),
    .log_head        (log_head),
    .fix_cancel      (fix_cancel),
    .fix_drop        (fix_drop),
    .event_drop      (event_drop),
    .pass_done       (pass_done),
    .soft_count      (soft_count),
    .hard_count      (hard_count),
    .uncorr_count    (uncorr_count),
    .repair_count    (repair_count),
    .cancel_count    (cancel_count),
    .fix_drop_count  (fix_drop_count),
    .event_drop_count(event_drop_count),
    .log_drop_count  (log_drop_count),
    .pass_count      (pass_count),
    .irq_uncorr      (irq_uncorr),
    .irq_hard        (irq_hard),
    .irq_repaired    (irq_repaired),
    .irq_repair_fail (irq_repair_fail),
    .irq_drop        (irq_drop),
    .irq_spare_bad   (irq_spare_bad)
);

// =============================================================================
// hb_tan_gate_slave.sv : register port stand-in behind one leaf
// =============================================================================

module hb_tan_gate_slave
  import hb_tan_tb_pkg::*;
  import hb_tan_gate_pkg::*;
#(
    parameter int LEAF = 0
) (
    hb_tan_leaf_if bus
);
  hb_tan_apb_slave_model model;
  hb_tan_apb_transfer    current;
  hb_tan_rng             rng;
  longint unsigned       seed;
  bit                    seen_reset;
  bit                    stall;

  initial begin
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    rng   = new(seed * 64'd7001 + 64'(LEAF) * 64'd131 + 64'd5);
    model = new(LEAF, rng);
    hb_tan_gate_pkg::slaves[LEAF] = model;
    current = null;
    stall   = 1'b0;
  end

  assign bus.pready = !stall;

  // read data and error for the access phase
  always @(posedge bus.clk) begin
    if (!bus.rst_n) seen_reset = 1'b1;
    if (seen_reset && bus.rst_n) begin
      if (current != null && !bus.psel) begin
        model.errors.push_back($sformatf("%s ended without PREADY", current.describe()));
        current = null;
      end

      if (bus.psel && !bus.penable) begin
        if (current != null)
          model.errors.push_back($sformatf("%s followed by a setup phase", current.describe()));
        current             = new();
        current.leaf        = LEAF;
        current.write       = bus.pwrite;
        current.paddr       = bus.paddr;
        current.pwdata      = bus.pwdata;
        current.pstrb       = bus.pstrb;
        current.pprot       = bus.pprot;
        current.setup_cycle = bus.cycle + 1;
        current.end_cycle   = -1;
        model.log.push_back(current);
        if (!bus.pwrite && bus.pstrb != 4'h0)
          model.errors.push_back($sformatf("%s with strobes %h", current.describe(), bus.pstrb));
        if (bus.pprot != 3'd0)
          model.errors.push_back($sformatf("%s with PPROT %0d", current.describe(), bus.pprot));
        bus.prdata  <= bus.pwrite ? 32'h0 : model.value(bus.paddr);
        bus.pslverr <= model.refuses(bus.paddr);
      end else if (bus.psel && bus.penable) begin
        if (current == null) begin
          model.errors.push_back($sformatf("leaf %0d access phase without setup at cycle %0d",
                                           LEAF, bus.cycle + 1));
        end else begin
          if (bus.pwrite != current.write || bus.paddr != current.paddr ||
              bus.pwdata != current.pwdata || bus.pstrb != current.pstrb)
            model.errors.push_back($sformatf("%s changed in its access phase",
                                             current.describe()));
          if (bus.pready) begin
            current.prdata    = bus.prdata;
            current.pslverr   = bus.pslverr;
            current.completed = 1'b1;
            current.end_cycle = bus.cycle + 1;
            if (current.write && !current.pslverr) model.apply(current);
            current = null;
          end
        end
      end
    end
    stall <= bus.psel && model.wait_percent > 0 && rng.chance(model.wait_percent);
  end
endmodule

// =============================================================================
// tb_gate_reset.v : netlist leaves reset with known control outputs
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_reset;
  localparam integer MEMORIES       = 16;
  localparam integer ROW_BITS       = 10;
  localparam integer WORD_BITS      = 128;
  localparam integer FUSE_ADDR_BITS = 12;
  localparam integer RESET_CYCLES   = 8;
  localparam integer RUN_CYCLES     = 400;

  reg                           clk;
  reg                           rst_n;
  wire                          ready;
  wire                          irq;
  wire [31:0]                   prdata;
  wire                          pready;
  wire                          pslverr;
  wire [MEMORIES-1:0]           mem_ce;
  wire                          mem_we;
  wire [ROW_BITS+3:0]           mem_addr;
  wire [WORD_BITS-1:0]          mem_wdata;
  wire                          mem_spare_row;
  wire                          mem_spare_col;
  wire                          chain_shift;
  wire                          chain_si;
  wire                          chain_update;
  wire                          fuse_read;
  wire [FUSE_ADDR_BITS-6:0]     fuse_addr;
  wire                          fuse_prog;
  wire [FUSE_ADDR_BITS-1:0]     fuse_prog_addr;

  integer                       cycle;
  integer                       errors;
  integer                       checked;
  reg                           unknown_at_start;

  hb_bisr_large u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ready           (ready),
      .irq             (irq),
      .s_apb_psel      (1'b0),
      .s_apb_penable   (1'b0),
      .s_apb_pwrite    (1'b0),
      .s_apb_paddr     (12'h000),
      .s_apb_pwdata    (32'h0000_0000),
      .s_apb_pstrb     (4'h0),
      .s_apb_pprot     (3'b000),
      .s_apb_prdata    (prdata),
      .s_apb_pready    (pready),
      .s_apb_pslverr   (pslverr),
      .m_mem_ce        (mem_ce),
      .m_mem_we        (mem_we),
      .m_mem_addr      (mem_addr),
      .m_mem_wdata     (mem_wdata),
      .m_mem_spare_row (mem_spare_row),
      .m_mem_spare_col (mem_spare_col),
      .s_mem_rdata     ({MEMORIES * WORD_BITS{1'b0}}),
      .m_chain_shift   (chain_shift),
      .m_chain_si      (chain_si),
      .s_chain_so      (1'b0),
      .m_chain_update  (chain_update),
      .m_fuse_read     (fuse_read),
      .m_fuse_addr     (fuse_addr),
      .s_fuse_rdata    (32'h0000_0000),
      .m_fuse_prog     (fuse_prog),
      .m_fuse_prog_addr(fuse_prog_addr)
  );

  // ---------------------------------------------------------------- clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------- checks
  // Every flop starts at X. From the second reset edge on, each control
  // output must be 0 or 1 at every sample point.
  always @(negedge clk) begin
    if (cycle >= 2) begin
      checked = checked + 1;
      if (^{ready, irq, pready, pslverr, mem_ce, mem_we, mem_spare_row, mem_spare_col,
            chain_shift, chain_update, fuse_read, fuse_prog} === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10)
          $display("FAIL cycle %0d rst_n=%b: ready=%b irq=%b pready=%b pslverr=%b ce=%h we=%b spare=%b%b shift=%b update=%b fuse_read=%b fuse_prog=%b",
                   cycle, rst_n, ready, irq, pready, pslverr, mem_ce, mem_we, mem_spare_row,
                   mem_spare_col, chain_shift, chain_update, fuse_read, fuse_prog);
      end
    end
  end

  // ---------------------------------------------------------------- run
  initial begin
    cycle   = 0;
    errors  = 0;
    checked = 0;
    rst_n   = 1'b0;

    // The flops hold X before the first edge, so some data output must too.
    #1 unknown_at_start = (^{prdata, mem_addr, mem_wdata, chain_si, fuse_addr, fuse_prog_addr}
                           === 1'bx);
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    #1 rst_n = 1'b1;
    repeat (RUN_CYCLES) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    if (checked == 0) $display("FAIL no sample was checked");
    else if (!unknown_at_start) $display("FAIL gate_reset: the netlist did not start from X");
    else if (errors == 0)
      $display("PASS gate_reset: %0d samples, every control output known", checked);
    else $display("FAIL gate_reset: %0d of %0d samples with an unknown control output", errors, checked);
    $finish;
  end
endmodule

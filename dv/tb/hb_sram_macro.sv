// =============================================================================
// hb_sram_macro.sv : SRAM macro with spares, repair chain and faults
// =============================================================================

module hb_sram_macro
  import hb_tb_pkg::*;
#(
    parameter int MEMORY     = 0,
    parameter int ROWS       = 64,
    parameter int MUX_LOG2   = 1,
    parameter int WIDTH      = 8,
    parameter int INTERLEAVE = 0,
    parameter int SPARE_ROWS = 0,
    parameter int SPARE_COLS = 0,
    parameter int ROW_BITS   = 10,
    parameter int COL_BITS   = 10,
    parameter int WORD_BITS  = 128
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  ce,
    input  logic                  we,
    input  logic [ROW_BITS+3:0]   address,
    input  logic [WORD_BITS-1:0]  write_data,
    input  logic                  spare_row,
    input  logic                  spare_col,
    output logic [WORD_BITS-1:0]  read_data,
    input  logic                  chain_shift,
    input  logic                  chain_in,
    input  logic                  chain_update,
    output logic                  chain_out
);
  hb_sram_model         model;
  logic [WORD_BITS-1:0] stage;
  bit                   previous_rst_n;
  bit                   seen_reset;

  longint unsigned      seed;

  initial begin
    previous_rst_n = 1'b1;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    model = new(MEMORY, ROWS, MUX_LOG2, WIDTH, INTERLEAVE, SPARE_ROWS, SPARE_COLS, ROW_BITS,
                COL_BITS, seed);
    model.quiet = $test$plusargs("QUIET_BUS");
    model.trace = $test$plusargs("TRACE_FAILS");
    model.trace_ops = $test$plusargs("TRACE_OPS");
    srams[MEMORY] = model;
    chain_out = model.first_bit();
  end

  // Two-cycle read: the word is looked up at the edge that takes the read
  // and reaches the port one cycle later.
  always @(posedge clk) begin
    // The model returns the widest word and the small build uses the low half.
    /* verilator lint_off UNUSEDSIGNAL */
    automatic bit [127:0] word;
    /* verilator lint_on UNUSEDSIGNAL */
    automatic bit [127:0] data = '0;
    data[WORD_BITS-1:0] = write_data;
    // The design outputs mean nothing before its first reset edge.
    if (!seen_reset) begin
      word = model.noise();
      seen_reset <= !rst_n;
    end else if (!rst_n && !previous_rst_n) begin
      if (ce || chain_shift || chain_update) model.error("memory port or chain active during reset");
      word = model.noise();
    end else begin
      if (ce && !we)
        word = model.access(1'b0, int'(address[ROW_BITS+3:4]), int'(address[3:0]), spare_row,
                            spare_col, data);
      else begin
        if (ce)
          void'(model.access(1'b1, int'(address[ROW_BITS+3:4]), int'(address[3:0]), spare_row,
                             spare_col, data));
        word = model.noise();
      end
      if (chain_update) model.update();
      if (chain_shift && model.segment_bits == 0)
        model.error("chain shift through an empty segment");
      else if (chain_shift) void'(model.shift(chain_in));
    end

    // The output follows the register, also after the testbench randomizes it.
    chain_out <= model.first_bit();
    stage     <= word[WORD_BITS-1:0];
    read_data <= stage;
    previous_rst_n <= rst_n;
  end
endmodule

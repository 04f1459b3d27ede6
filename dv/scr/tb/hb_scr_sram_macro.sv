// =============================================================================
// hb_scr_sram_macro.sv : SRAM macro with its own port for the engine
// =============================================================================

module hb_scr_sram_macro
  import hb_scr_tb_pkg::*;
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
    input  logic                 clk,
    input  logic                 por_n,
    input  logic                 ce,
    input  logic                 we,
    input  logic [ROW_BITS+3:0]  address,
    input  logic [WORD_BITS-1:0] write_data,
    input  logic                 spare_row,
    input  logic                 spare_col,
    output logic [WORD_BITS-1:0] read_data,
    input  logic                 chain_shift,
    input  logic                 chain_in,
    input  logic                 chain_update,
    output logic                 chain_out
);
  hb_sram_model         model;
  logic [WORD_BITS-1:0] stage;
  longint unsigned      seed;
  int                   errors_seen;

  initial begin
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    model = new(MEMORY, ROWS, MUX_LOG2, WIDTH, INTERLEAVE, SPARE_ROWS, SPARE_COLS, ROW_BITS,
                COL_BITS, seed);
    model.trace_ops = $test$plusargs("TRACE_OPS");
    srams[MEMORY] = model;
    chain_out = model.first_bit();
  end

  // The macro sees only the power-on reset of the testbench. The engine's
  // own reset never reaches it, so functional accesses go on through it.
  always @(posedge clk) begin
    /* verilator lint_off UNUSEDSIGNAL */
    automatic bit [127:0] word;
    /* verilator lint_on UNUSEDSIGNAL */
    automatic bit [127:0] data = '0;
    data[WORD_BITS-1:0] = write_data;
    if (!por_n) begin
      if (ce === 1'b1 || chain_shift === 1'b1 || chain_update === 1'b1)
        model.error("memory port or chain active during power-on reset");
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
      if (ce !== 1'b0 && ce !== 1'b1) model.error("chip enable unknown");
      if (chain_update) model.update();
      if (chain_shift && model.segment_bits == 0)
        model.error("chain shift through an empty segment");
      else if (chain_shift) void'(model.shift(chain_in));
    end

    // Model errors are counted at the end of the run and shown here with
    // their time.
    if (model.errors.size() > errors_seen) begin
      $display("%0t macro %0d: %s", $time, MEMORY, model.errors[$]);
      errors_seen = model.errors.size();
    end

    chain_out <= model.first_bit();
    stage     <= word[WORD_BITS-1:0];
    read_data <= stage;
  end
endmodule

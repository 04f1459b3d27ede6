// =============================================================================
// hb_bist_formal.sv : formal harness of the sequencer end pulse
// =============================================================================

module hb_bist_formal (
    input wire clk,
    input wire rst_n,
    input wire bist_start,
    input wire bist_array,
    input wire bist_memory,
    input wire bist_order,
    input wire [1:0] bist_background,
    input wire [255:0] bist_mcode,
    input wire bist_abort,
    input wire m_op_stall
);

  `include "hb_defs.vh"
  `include "hb_formal_budget.svh"

  // ---------------------------------------------------------------- unit
  wire       bist_done;
  wire       bist_last_issue;
  wire       m_op_valid;
  wire       m_op_write;
  wire       m_op_invert;
  wire [2:0] m_op_row;
  wire [3:0] m_op_mux;
  wire       m_op_spare_row;
  wire       m_op_spare_col;
  wire [1:0] m_op_phase;
  wire [1:0] m_op_background;
  wire       m_op_memory;
  wire       m_op_last;

  hb_bist #(
      .SPARE_ROWS    (F_SPARE_ROWS),
      .SPARE_COLS    (F_SPARE_COLS),
      .MEMORIES      (F_MEMORIES),
      .ROW_BITS      (F_ROW_BITS),
      .MEM_ROWS      (32'h0008_0008),
      .MEM_MUX_LOG2  (8'h11),
      .MEM_WIDTH     (16'h0404),
      .MEM_SPARE_ROWS(8'h22),
      .MEM_SPARE_COLS(8'h22)
  ) u_bist (
      .clk            (clk),
      .rst_n          (rst_n),
      .bist_start     (bist_start),
      .bist_array     (bist_array),
      .bist_memory    (bist_memory),
      .bist_order     (bist_order),
      .bist_background(bist_background),
      .bist_mcode     (bist_mcode),
      .bist_abort     (bist_abort),
      .bist_done      (bist_done),
      .bist_last_issue(bist_last_issue),
      .m_op_valid     (m_op_valid),
      .m_op_stall     (m_op_stall),
      .m_op_write     (m_op_write),
      .m_op_invert    (m_op_invert),
      .m_op_row       (m_op_row),
      .m_op_mux       (m_op_mux),
      .m_op_spare_row (m_op_spare_row),
      .m_op_spare_col (m_op_spare_col),
      .m_op_phase     (m_op_phase),
      .m_op_background(m_op_background),
      .m_op_memory    (m_op_memory),
      .m_op_last      (m_op_last)
  );

  // ================================================================ environment
  // reset in the first cycle, free afterwards
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @* begin
    if (first_reg) assume (!rst_n);
  end

  // ================================================================ end pulse
  // bist_done and bist_last_issue follow the transfer of the last array
  // operation by SPAN_BIST cycles (one).
  reg last_taken_reg;

  always @(posedge clk) begin
    last_taken_reg <= rst_n && m_op_valid && !m_op_stall && m_op_last &&
        m_op_phase == PHASE_ARRAY;
  end

  a_done_after_last : assert property (@(posedge clk) !rst_n || !last_taken_reg ||
      (bist_done && bist_last_issue));

  // the property above checks the next cycle only
  if (SPAN_BIST != 1) begin : g_span_fixed
    $error("SPAN_BIST must be 1 for this harness");
  end

endmodule

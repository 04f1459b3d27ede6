// =============================================================================
// hb_cmp_formal.sv : formal harness of the compare stage drain
// =============================================================================

module hb_cmp_formal (
    input wire clk,
    input wire rst_n,
    input wire s_op_valid,
    input wire s_op_write,
    input wire s_op_invert,
    input wire [2:0] s_op_row,
    input wire [3:0] s_op_mux,
    input wire [1:0] s_op_background,
    input wire s_op_memory,
    input wire s_op_last,
    input wire [7:0] s_mem_rdata,
    input wire [11:0] cov_row,
    input wire [3:0] cov_valid,
    input wire cmp_log_clear
);

  `include "hb_defs.vh"
  `include "hb_formal_budget.svh"

  // ---------------------------------------------------------------- unit
  wire        s_op_stall;
  wire [ 1:0] m_mem_ce;
  wire        m_mem_we;
  wire [ 6:0] m_mem_addr;
  wire [ 3:0] m_mem_wdata;
  wire        m_mem_spare_row;
  wire        m_mem_spare_col;
  wire        m_fw_valid;
  wire        m_fw_ready = 1'b1;
  wire [ 2:0] m_fw_row;
  wire [ 1:0] m_fw_count;
  wire [ 5:0] m_fw_cols;
  wire        m_fw_last;
  wire        cmp_idle;
  wire        cmp_fail_word;
  wire        cmp_stall_cycle;
  wire [ 1:0] log_row_fail;
  wire [ 1:0] log_row_multi;
  wire [ 5:0] log_row_line;
  wire [ 1:0] log_col_fail;
  wire [ 1:0] log_col_multi;
  wire [ 5:0] log_col_line;
  wire [ 3:0] log_cross;

  hb_cmp #(
      .SPARE_ROWS    (F_SPARE_ROWS),
      .SPARE_COLS    (F_SPARE_COLS),
      .MEMORIES      (F_MEMORIES),
      .ROW_BITS      (F_ROW_BITS),
      .COL_BITS      (F_COL_BITS),
      .WORD_BITS     (F_WORD_BITS),
      .MEM_MUX_LOG2  (8'h11),
      .MEM_WIDTH     (16'h0404),
      .MEM_INTERLEAVE(2'h1),
      .MEM_SPARE_ROWS(8'h22),
      .MEM_SPARE_COLS(8'h22)
  ) u_cmp (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_op_valid     (s_op_valid),
      .s_op_stall     (s_op_stall),
      .s_op_write     (s_op_write),
      .s_op_invert    (s_op_invert),
      .s_op_row       (s_op_row),
      .s_op_mux       (s_op_mux),
      .s_op_spare_row (1'b0),
      .s_op_spare_col (1'b0),
      .s_op_phase     (PHASE_ARRAY),
      .s_op_background(s_op_background),
      .s_op_memory    (s_op_memory),
      .s_op_last      (s_op_last),
      .m_mem_ce       (m_mem_ce),
      .m_mem_we       (m_mem_we),
      .m_mem_addr     (m_mem_addr),
      .m_mem_wdata    (m_mem_wdata),
      .m_mem_spare_row(m_mem_spare_row),
      .m_mem_spare_col(m_mem_spare_col),
      .s_mem_rdata    (s_mem_rdata),
      .m_fw_valid     (m_fw_valid),
      .m_fw_ready     (m_fw_ready),
      .m_fw_row       (m_fw_row),
      .m_fw_count     (m_fw_count),
      .m_fw_cols      (m_fw_cols),
      .m_fw_last      (m_fw_last),
      .cov_row        (cov_row),
      .cov_valid      (cov_valid),
      .cmp_test_only  (1'b0),
      .cmp_log_clear  (cmp_log_clear),
      .cmp_flush      (1'b0),
      .cmp_idle       (cmp_idle),
      .cmp_fail_word  (cmp_fail_word),
      .cmp_stall_cycle(cmp_stall_cycle),
      .log_row_fail   (log_row_fail),
      .log_row_multi  (log_row_multi),
      .log_row_line   (log_row_line),
      .log_col_fail   (log_col_fail),
      .log_col_multi  (log_col_multi),
      .log_col_line   (log_col_line),
      .log_cross      (log_cross)
  );

  // ================================================================ environment
  // reset in the first cycle, free afterwards
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @* begin
    if (first_reg) assume (!rst_n);
  end

  // An operation held by the stall stays offered and unchanged.
  reg       held_reg;
  reg       held_write_reg;
  reg       held_invert_reg;
  reg [2:0] held_row_reg;
  reg [3:0] held_mux_reg;
  reg [1:0] held_background_reg;
  reg       held_last_reg;

  always @(posedge clk) begin
    held_reg            <= rst_n && s_op_valid && s_op_stall;
    held_write_reg      <= s_op_write;
    held_invert_reg     <= s_op_invert;
    held_row_reg        <= s_op_row;
    held_mux_reg        <= s_op_mux;
    held_background_reg <= s_op_background;
    held_last_reg       <= s_op_last;
  end

  always @* begin
    if (rst_n && held_reg) begin
      assume (s_op_valid);
      assume (s_op_write == held_write_reg);
      assume (s_op_invert == held_invert_reg);
      assume (s_op_row == held_row_reg);
      assume (s_op_mux == held_mux_reg);
      assume (s_op_background == held_background_reg);
      assume (s_op_last == held_last_reg);
    end
  end

  // One memory per phase, and a phase starts only while the stage is idle.
  reg memory_reg;

  always @(posedge clk) begin
    if (s_op_valid && !s_op_stall) memory_reg <= s_op_memory;
  end

  always @* begin
    if (rst_n && s_op_valid && !cmp_idle) assume (s_op_memory == memory_reg);
  end

  // ================================================================ drain
  // From the transfer of the last array operation to the transfer of the
  // fault word that carries m_fw_last. No operation is issued in between.
  reg       draining_reg;
  reg [5:0] elapsed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      draining_reg <= 1'b0;
      elapsed_reg  <= 6'd0;
    end else if (draining_reg && m_fw_valid && m_fw_ready && m_fw_last) begin
      draining_reg <= 1'b0;
    end else if (s_op_valid && !s_op_stall && s_op_last) begin
      draining_reg <= 1'b1;
      elapsed_reg  <= 6'd1;
    end else if (draining_reg && elapsed_reg != 6'h3f) begin
      elapsed_reg <= elapsed_reg + 6'd1;
    end
  end

  always @* begin
    if (rst_n && draining_reg) assume (!s_op_valid);
  end

  a_last_word_in_budget : assert property (@(posedge clk) !rst_n || !draining_reg ||
      elapsed_reg <= SPAN_CMP);

endmodule

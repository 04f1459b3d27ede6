// =============================================================================
// hb_cmp_log.v : spare-phase failure log
// =============================================================================

module hb_cmp_log #(
    parameter integer SPARE_ROWS = 5,
    parameter integer SPARE_COLS = 5,
    parameter integer ROW_BITS   = 10,
    parameter integer COL_BITS   = 10
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             clear,
    // spare-row access word, mapped
    input  wire                             row_valid,
    input  wire [             ROW_BITS-1:0] row_index,
    input  wire [             COL_BITS-1:0] row_column,
    input  wire                             row_multi,
    // spare-column access word
    input  wire                             col_valid,
    input  wire                             col_crossing,
    input  wire [             ROW_BITS-1:0] col_row,
    input  wire [           SPARE_COLS-1:0] col_fail,
    // log
    output wire [           SPARE_ROWS-1:0] log_row_fail,
    output wire [           SPARE_ROWS-1:0] log_row_multi,
    output wire [  SPARE_ROWS*COL_BITS-1:0] log_row_line,
    output wire [           SPARE_COLS-1:0] log_col_fail,
    output wire [           SPARE_COLS-1:0] log_col_multi,
    output wire [  SPARE_COLS*ROW_BITS-1:0] log_col_line,
    output wire [SPARE_ROWS*SPARE_COLS-1:0] log_cross
);

  integer                             i;
  integer                             j;

  reg     [           SPARE_ROWS-1:0] row_fail_reg;
  reg     [           SPARE_ROWS-1:0] row_fail_next;
  reg     [           SPARE_ROWS-1:0] row_multi_reg;
  reg     [           SPARE_ROWS-1:0] row_multi_next;
  reg     [           SPARE_ROWS-1:0] row_open_reg;
  reg     [  SPARE_ROWS*COL_BITS-1:0] row_line_reg;
  reg     [           SPARE_COLS-1:0] col_fail_reg;
  reg     [           SPARE_COLS-1:0] col_fail_next;
  reg     [           SPARE_COLS-1:0] col_multi_reg;
  reg     [           SPARE_COLS-1:0] col_multi_next;
  reg     [           SPARE_COLS-1:0] col_open_reg;
  reg     [  SPARE_COLS*ROW_BITS-1:0] col_line_reg;
  reg     [SPARE_ROWS*SPARE_COLS-1:0] cross_reg;
  reg     [SPARE_ROWS*SPARE_COLS-1:0] cross_next;

  always @* begin
    row_fail_next  = row_fail_reg;
    row_multi_next = row_multi_reg;
    col_fail_next  = col_fail_reg;
    col_multi_next = col_multi_reg;
    cross_next     = cross_reg;

    // spare rows
    for (i = 0; i < SPARE_ROWS; i = i + 1) begin
      if (row_valid && (row_index == i[ROW_BITS-1:0])) begin
        row_fail_next[i] = 1'b1;
        if (!row_fail_reg[i]) begin
          row_multi_next[i] = row_multi;
        end else begin
          row_multi_next[i] = row_multi_reg[i] | row_multi |
              (row_line_reg[i*COL_BITS+:COL_BITS] != row_column);
        end
      end
    end

    // spare columns in main rows
    for (j = 0; j < SPARE_COLS; j = j + 1) begin
      if (col_valid && !col_crossing && col_fail[j]) begin
        col_fail_next[j] = 1'b1;
        if (col_fail_reg[j] && (col_line_reg[j*ROW_BITS+:ROW_BITS] != col_row)) begin
          col_multi_next[j] = 1'b1;
        end
      end
    end

    // crossing cells
    for (i = 0; i < SPARE_ROWS; i = i + 1) begin
      for (j = 0; j < SPARE_COLS; j = j + 1) begin
        if (col_valid && col_crossing && (col_row == i[ROW_BITS-1:0]) && col_fail[j]) begin
          cross_next[i*SPARE_COLS+j] = 1'b1;
        end
      end
    end

    if (clear) begin
      row_fail_next  = {SPARE_ROWS{1'b0}};
      row_multi_next = {SPARE_ROWS{1'b0}};
      col_fail_next  = {SPARE_COLS{1'b0}};
      col_multi_next = {SPARE_COLS{1'b0}};
      cross_next     = {(SPARE_ROWS * SPARE_COLS) {1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      row_fail_reg  <= {SPARE_ROWS{1'b0}};
      row_open_reg  <= {SPARE_ROWS{1'b1}};
      row_multi_reg <= {SPARE_ROWS{1'b0}};
      col_fail_reg  <= {SPARE_COLS{1'b0}};
      col_open_reg  <= {SPARE_COLS{1'b1}};
      col_multi_reg <= {SPARE_COLS{1'b0}};
      cross_reg     <= {(SPARE_ROWS * SPARE_COLS) {1'b0}};
    end else begin
      row_fail_reg  <= row_fail_next;
      row_open_reg  <= ~row_fail_next;
      row_multi_reg <= row_multi_next;
      col_fail_reg  <= col_fail_next;
      col_open_reg  <= ~col_fail_next;
      col_multi_reg <= col_multi_next;
      cross_reg     <= cross_next;
    end
  end

  // A line is read only while its fail bit is set. It follows its input while
  // the line has not failed and freezes with the first failure, so it carries
  // neither reset nor clear. The open bits are the fail bits inverted in
  // flops of their own, so a line bit takes one AND-OR instead of an enable
  // mux.
  always @(posedge clk) begin
    for (i = 0; i < SPARE_ROWS; i = i + 1) begin
      row_line_reg[i*COL_BITS+:COL_BITS] <=
          (row_line_reg[i*COL_BITS+:COL_BITS] & {COL_BITS{row_fail_reg[i]}}) |
          (row_column & {COL_BITS{row_open_reg[i]}});
    end
    for (j = 0; j < SPARE_COLS; j = j + 1) begin
      col_line_reg[j*ROW_BITS+:ROW_BITS] <=
          (col_line_reg[j*ROW_BITS+:ROW_BITS] & {ROW_BITS{col_fail_reg[j]}}) |
          (col_row & {ROW_BITS{col_open_reg[j]}});
    end
  end

  assign log_row_fail  = row_fail_reg;
  assign log_row_multi = row_multi_reg;
  assign log_row_line  = row_line_reg;
  assign log_col_fail  = col_fail_reg;
  assign log_col_multi = col_multi_reg;
  assign log_col_line  = col_line_reg;
  assign log_cross     = cross_reg;

endmodule

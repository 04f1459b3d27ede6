// =============================================================================
// hb_ra_eval.v : four-stage assignment feasibility pipeline
// =============================================================================

module hb_ra_eval #(
    parameter integer SLOTS     = 10,
    parameter integer SLOT_BITS = 4,
    parameter integer ROWS      = 5,
    parameter integer COLS      = 5,
    parameter integer ROW_BITS  = 10,
    parameter integer COL_BITS  = 10
) (
    input wire clk,
    input wire rst_n,

    // assignment in
    input wire             eval_start,
    input wire             eval_valid,
    input wire             eval_last,
    input wire [SLOTS-1:0] eval_comb,
    input wire             eval_flush,

    // collector state
    input wire [        SLOTS*4-1:0] slot_kind,
    input wire [          SLOTS-1:0] rspill_valid,
    input wire [ SLOTS*COL_BITS-1:0] rspill_col,
    input wire [          SLOTS-1:0] rspill_ptr_valid,
    input wire [SLOTS*SLOT_BITS-1:0] rspill_ptr,
    input wire [          SLOTS-1:0] cspill_valid,
    input wire [ SLOTS*ROW_BITS-1:0] cspill_row,
    input wire [          SLOTS-1:0] cspill_ptr_valid,
    input wire [SLOTS*SLOT_BITS-1:0] cspill_ptr,

    // verdict, and the spills that take a row or a column line
    output wire               result_valid,
    output wire               result_last,
    output wire               result_feasible,
    output wire [  SLOTS-1:0] result_comb,
    output wire [2*SLOTS-1:0] result_row_line,
    output wire [2*SLOTS-1:0] result_col_line
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PAIRS = SLOTS * (SLOTS - 1) / 2;
  localparam integer PAIR_BITS = (ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS;
  localparam integer FREE_ROW_BITS = $clog2(ROWS + 1);
  localparam integer USED_BITS = $clog2(SLOTS + 1);

  integer i;
  integer k;

  // Pair (i, k) with k < i sits at i(i-1)/2 + k.
  function integer pair_index;
    input integer high;
    input integer low;
    begin
      pair_index = high * (high - 1) / 2 + low;
    end
  endfunction

  // ------------------------------------------------------------ kind classes
  reg [SLOTS-1:0] row_fixed;
  reg [SLOTS-1:0] col_fixed;
  reg [SLOTS-1:0] empty;

  always @* begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      case (slot_kind[i*HB_KIND_BITS+:HB_KIND_BITS])
        KIND_PIVOT_R, KIND_LINE_R, KIND_FUSED_R, KIND_NONE_R: begin
          row_fixed[i] = 1'b1;
          col_fixed[i] = 1'b0;
        end
        KIND_PIVOT_C, KIND_LINE_C, KIND_FUSED_C, KIND_NONE_C: begin
          row_fixed[i] = 1'b0;
          col_fixed[i] = 1'b1;
        end
        default: begin
          row_fixed[i] = 1'b0;
          col_fixed[i] = 1'b0;
        end
      endcase
      empty[i] = (slot_kind[i*HB_KIND_BITS+:HB_KIND_BITS] == KIND_EMPTY);
    end
  end

  // ------------------------------------------------------------ pointer decode
  // row_named[i*SLOTS+j]: the row spill of slot i points at slot j
  reg [SLOTS*SLOTS-1:0] row_named;
  reg [SLOTS*SLOTS-1:0] col_named;

  always @* begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        row_named[i*SLOTS+k] = rspill_ptr_valid[i] &&
            (rspill_ptr[i*SLOT_BITS+:SLOT_BITS] == k[SLOT_BITS-1:0]);
        col_named[i*SLOTS+k] = cspill_ptr_valid[i] &&
            (cspill_ptr[i*SLOT_BITS+:SLOT_BITS] == k[SLOT_BITS-1:0]);
      end
    end
  end

  // ------------------------------------------------------------ pair compares
  // One comparator bank serves both relations. In the start cycle it compares
  // the row-spill columns, which are held for the search. In every later
  // cycle it compares the column-spill rows, first read by stage 3 two cycles
  // after the start. The collector state is held during the search.
  reg [SLOTS*PAIR_BITS-1:0] pair_operand;
  reg [        PAIRS-1:0] pair_equal;
  reg [        PAIRS-1:0] row_same_reg;
  reg [        PAIRS-1:0] col_same_reg;

  always @* begin
    pair_operand = {(SLOTS * PAIR_BITS) {1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (eval_start) begin
        pair_operand[i*PAIR_BITS+:COL_BITS] = rspill_col[i*COL_BITS+:COL_BITS];
      end else begin
        pair_operand[i*PAIR_BITS+:ROW_BITS] = cspill_row[i*ROW_BITS+:ROW_BITS];
      end
    end
    for (i = 1; i < SLOTS; i = i + 1) begin
      for (k = 0; k < i; k = k + 1) begin
        pair_equal[pair_index(i, k)] = pair_operand[i*PAIR_BITS+:PAIR_BITS] ==
            pair_operand[k*PAIR_BITS+:PAIR_BITS];
      end
    end
  end

  always @(posedge clk) begin
    if (eval_start) begin
      row_same_reg <= pair_equal;
    end
    col_same_reg <= pair_equal;
  end

  // ============================================================ stage 1
  // kind check, covered spills, free lines
  reg [          SLOTS-1:0] uncovered_row;
  reg [          SLOTS-1:0] uncovered_col;
  reg                       rejected;
  reg [  FREE_ROW_BITS-1:0] free_rows;
  reg [           COLS-1:0] free_cols;
  reg [      USED_BITS-1:0] free_col_count;

  always @* begin
    rejected = |((row_fixed & ~eval_comb) | (col_fixed & eval_comb));
    free_rows = {FREE_ROW_BITS{1'b0}};
    free_col_count = {USED_BITS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      uncovered_row[i] = rspill_valid[i] && !eval_comb[i] &&
          !(|(row_named[i*SLOTS+:SLOTS] & ~eval_comb));
      uncovered_col[i] = cspill_valid[i] && eval_comb[i] &&
          !(|(col_named[i*SLOTS+:SLOTS] & eval_comb));
      free_rows = free_rows + {{(FREE_ROW_BITS - 1) {1'b0}}, empty[i] & eval_comb[i]};
      free_col_count = free_col_count + {{(USED_BITS - 1) {1'b0}}, empty[i] & ~eval_comb[i]};
    end
    // free columns as a thermometer, bit m set when more than m are free
    for (k = 0; k < COLS; k = k + 1) begin
      free_cols[k] = free_col_count > k[USED_BITS-1:0];
    end
  end

  reg                     stage1_valid_reg;
  reg                     stage1_last_reg;
  reg                     stage1_rejected_reg;
  reg [        SLOTS-1:0] stage1_comb_reg;
  reg [        SLOTS-1:0] stage1_uncovered_row_reg;
  reg [        SLOTS-1:0] stage1_uncovered_col_reg;
  reg [FREE_ROW_BITS-1:0] stage1_free_rows_reg;
  reg [         COLS-1:0] stage1_free_cols_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= eval_valid && !eval_flush;
    end
  end

  always @(posedge clk) begin
    stage1_last_reg          <= eval_last;
    stage1_rejected_reg      <= rejected;
    stage1_comb_reg          <= eval_comb;
    stage1_uncovered_row_reg <= uncovered_row;
    stage1_uncovered_col_reg <= uncovered_col;
    stage1_free_rows_reg     <= free_rows;
    stage1_free_cols_reg     <= free_cols;
  end

  // ============================================================ stage 2
  // Row step. The lowest uncovered row spill of each column leads its group,
  // the first FC leaders take their column and the other groups take rows.
  reg [SLOTS-1:0] row_leader;
  reg [SLOTS-1:0] row_take_col;
  reg [SLOTS-1:0] row_group_col;
  reg [SLOTS-1:0] row_take_row;
  reg [ COLS-1:0] cols_left;

  always @* begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      row_leader[i] = stage1_uncovered_row_reg[i];
      for (k = 0; k < i; k = k + 1) begin
        if (stage1_uncovered_row_reg[k] && row_same_reg[pair_index(i, k)]) begin
          row_leader[i] = 1'b0;
        end
      end
    end

    cols_left = stage1_free_cols_reg;
    for (i = 0; i < SLOTS; i = i + 1) begin
      row_take_col[i] = row_leader[i] && cols_left[0];
      if (row_leader[i]) begin
        cols_left = cols_left >> 1;
      end
    end

    for (i = 0; i < SLOTS; i = i + 1) begin
      row_group_col[i] = row_take_col[i];
      for (k = 0; k < i; k = k + 1) begin
        if (row_take_col[k] && row_same_reg[pair_index(i, k)]) begin
          row_group_col[i] = 1'b1;
        end
      end
    end
    row_take_row = stage1_uncovered_row_reg & ~row_group_col;
  end

  reg                     stage2_valid_reg;
  reg                     stage2_last_reg;
  reg                     stage2_rejected_reg;
  reg [        SLOTS-1:0] stage2_comb_reg;
  reg [        SLOTS-1:0] stage2_uncovered_col_reg;
  reg [        SLOTS-1:0] stage2_take_row_reg;
  reg [        SLOTS-1:0] stage2_take_col_reg;
  reg [FREE_ROW_BITS-1:0] stage2_free_rows_reg;
  reg [         COLS-1:0] stage2_cols_left_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid_reg <= 1'b0;
    end else begin
      stage2_valid_reg <= stage1_valid_reg && !eval_flush;
    end
  end

  always @(posedge clk) begin
    stage2_last_reg          <= stage1_last_reg;
    stage2_rejected_reg      <= stage1_rejected_reg;
    stage2_comb_reg          <= stage1_comb_reg;
    stage2_uncovered_col_reg <= stage1_uncovered_col_reg;
    stage2_take_row_reg      <= row_take_row;
    stage2_take_col_reg      <= row_take_col;
    stage2_free_rows_reg     <= stage1_free_rows_reg;
    stage2_cols_left_reg     <= cols_left;
  end

  // ============================================================ stage 3
  // Column step. A column spill on a column or a row the row step took is
  // settled. Of the others, the lowest of each row leads its group and the
  // first FR - RU leaders take their row.
  reg [    USED_BITS-1:0] rows_used;
  reg                     rows_over;
  reg [    USED_BITS-1:0] rows_free;
  reg [         ROWS-1:0] rows_left;
  reg [        SLOTS-1:0] settled;
  reg [        SLOTS-1:0] col_open;
  reg [        SLOTS-1:0] col_leader;
  reg [        SLOTS-1:0] col_take_row;

  always @* begin
    rows_used = {USED_BITS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      rows_used = rows_used + {{(USED_BITS - 1) {1'b0}}, stage2_take_row_reg[i]};
    end
    rows_free = {{(USED_BITS - FREE_ROW_BITS) {1'b0}}, stage2_free_rows_reg};
    rows_over = rows_used > rows_free;
    rows_free = rows_free - rows_used;
    for (k = 0; k < ROWS; k = k + 1) begin
      rows_left[k] = !rows_over && (rows_free > k[USED_BITS-1:0]);
    end

    // a column taken by a row-spill leader is the column of every slot its
    // pointer names, and a row taken by a row spill is its own slot's row
    for (i = 0; i < SLOTS; i = i + 1) begin
      settled[i] = 1'b0;
      for (k = 0; k < SLOTS; k = k + 1) begin
        if ((stage2_take_col_reg[k] && row_named[k*SLOTS+i]) ||
            (stage2_take_row_reg[k] && col_named[i*SLOTS+k])) begin
          settled[i] = 1'b1;
        end
      end
    end
    col_open = stage2_uncovered_col_reg & ~settled;

    for (i = 0; i < SLOTS; i = i + 1) begin
      col_leader[i] = col_open[i];
      for (k = 0; k < i; k = k + 1) begin
        if (col_open[k] && col_same_reg[pair_index(i, k)]) begin
          col_leader[i] = 1'b0;
        end
      end
    end

    for (i = 0; i < SLOTS; i = i + 1) begin
      col_take_row[i] = col_leader[i] && rows_left[0];
      if (col_leader[i]) begin
        rows_left = rows_left >> 1;
      end
    end
  end

  reg             stage3_valid_reg;
  reg             stage3_last_reg;
  reg             stage3_failed_reg;
  reg [SLOTS-1:0] stage3_comb_reg;
  reg [SLOTS-1:0] stage3_open_reg;
  reg [SLOTS-1:0] stage3_col_take_row_reg;
  reg [SLOTS-1:0] stage3_row_take_row_reg;
  reg [SLOTS-1:0] stage3_row_take_col_reg;
  reg [ COLS-1:0] stage3_cols_left_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage3_valid_reg <= 1'b0;
    end else begin
      stage3_valid_reg <= stage2_valid_reg && !eval_flush;
    end
  end

  always @(posedge clk) begin
    stage3_last_reg         <= stage2_last_reg;
    stage3_failed_reg       <= stage2_rejected_reg || rows_over;
    stage3_comb_reg         <= stage2_comb_reg;
    stage3_open_reg         <= col_open;
    stage3_col_take_row_reg <= col_take_row;
    stage3_row_take_row_reg <= stage2_take_row_reg;
    stage3_row_take_col_reg <= stage2_take_col_reg;
    stage3_cols_left_reg    <= stage2_cols_left_reg;
  end

  // ============================================================ stage 4
  // The column spills of the other row groups take their columns, which must
  // fit in the columns the row step left.
  reg [SLOTS-1:0] col_group_row;
  reg [SLOTS-1:0] col_take_col;
  reg [ COLS-1:0] cols_spare;
  reg             cols_over;

  always @* begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      col_group_row[i] = stage3_col_take_row_reg[i];
      for (k = 0; k < i; k = k + 1) begin
        if (stage3_col_take_row_reg[k] && col_same_reg[pair_index(i, k)]) begin
          col_group_row[i] = 1'b1;
        end
      end
    end
    col_take_col = stage3_open_reg & ~col_group_row;

    cols_spare = stage3_cols_left_reg;
    cols_over  = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (col_take_col[i]) begin
        cols_over  = cols_over || !cols_spare[0];
        cols_spare = cols_spare >> 1;
      end
    end
  end

  assign result_valid    = stage3_valid_reg;
  assign result_last     = stage3_last_reg;
  assign result_feasible = !stage3_failed_reg && !cols_over;
  assign result_comb     = stage3_comb_reg;
  assign result_row_line = {stage3_col_take_row_reg, stage3_row_take_row_reg};
  assign result_col_line = {col_take_col, stage3_row_take_col_reg};

endmodule

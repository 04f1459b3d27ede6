// =============================================================================
// hb_ra_eval.v : two-stage assignment feasibility pipeline
// =============================================================================

module hb_ra_eval #(
    parameter integer SLOTS     = 10,
    parameter integer SLOT_BITS = 4
) (
    input wire clk,
    input wire rst_n,

    // assignment in
    input wire             eval_valid,
    input wire             eval_last,
    input wire [SLOTS-1:0] eval_comb,
    input wire             eval_flush,

    // collector state
    input wire [        SLOTS*4-1:0] slot_kind,
    input wire [          SLOTS-1:0] rspill_valid,
    input wire [          SLOTS-1:0] rspill_ptr_valid,
    input wire [SLOTS*SLOT_BITS-1:0] rspill_ptr,
    input wire [          SLOTS-1:0] cspill_valid,
    input wire [          SLOTS-1:0] cspill_ptr_valid,
    input wire [SLOTS*SLOT_BITS-1:0] cspill_ptr,

    // verdict
    output wire             result_valid,
    output wire             result_last,
    output wire             result_feasible,
    output wire [SLOTS-1:0] result_comb,
    output wire [SLOTS-1:0] result_uncovered_row,
    output wire [SLOTS-1:0] result_uncovered_col
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer COUNT_BITS = $clog2(2 * SLOTS + 1);

  // ------------------------------------------------------------ kind classes
  reg     [     SLOTS-1:0] row_fixed;
  reg     [     SLOTS-1:0] col_fixed;
  reg     [     SLOTS-1:0] empty;
  reg     [COUNT_BITS-1:0] empty_count;
  integer                  kind_slot;
  integer                  cover_slot;
  integer                  count_slot;

  always @* begin
    empty_count = {COUNT_BITS{1'b0}};
    for (kind_slot = 0; kind_slot < SLOTS; kind_slot = kind_slot + 1) begin
      case (slot_kind[kind_slot*HB_KIND_BITS+:HB_KIND_BITS])
        KIND_PIVOT_R, KIND_LINE_R, KIND_FUSED_R, KIND_NONE_R: begin
          row_fixed[kind_slot] = 1'b1;
          col_fixed[kind_slot] = 1'b0;
        end
        KIND_PIVOT_C, KIND_LINE_C, KIND_FUSED_C, KIND_NONE_C: begin
          row_fixed[kind_slot] = 1'b0;
          col_fixed[kind_slot] = 1'b1;
        end
        default: begin
          row_fixed[kind_slot] = 1'b0;
          col_fixed[kind_slot] = 1'b0;
        end
      endcase
      empty[kind_slot] = (slot_kind[kind_slot*HB_KIND_BITS+:HB_KIND_BITS] == KIND_EMPTY);
      empty_count = empty_count + {{(COUNT_BITS - 1) {1'b0}}, empty[kind_slot]};
    end
  end

  // ------------------------------------------------------------ stage 1
  // covered flags through the pointers and the kind check
  reg [SLOTS-1:0] uncovered_row;
  reg [SLOTS-1:0] uncovered_col;
  reg             rejected;
  reg [SLOTS-1:0] pointer;
  reg             row_named_column;
  reg             col_named_row;

  always @* begin
    rejected = |((row_fixed & ~eval_comb) | (col_fixed & eval_comb));
    for (cover_slot = 0; cover_slot < SLOTS; cover_slot = cover_slot + 1) begin
      pointer = {SLOTS{1'b0}};
      pointer[rspill_ptr[cover_slot*SLOT_BITS+:SLOT_BITS]] = 1'b1;
      row_named_column = rspill_ptr_valid[cover_slot] && |(pointer & ~eval_comb);
      uncovered_row[cover_slot] = rspill_valid[cover_slot] && !eval_comb[cover_slot]
                                && !row_named_column;

      pointer = {SLOTS{1'b0}};
      pointer[cspill_ptr[cover_slot*SLOT_BITS+:SLOT_BITS]] = 1'b1;
      col_named_row = cspill_ptr_valid[cover_slot] && |(pointer & eval_comb);
      uncovered_col[cover_slot] = cspill_valid[cover_slot] && eval_comb[cover_slot]
                                && !col_named_row;
    end
  end

  reg                  stage1_valid_reg;
  reg                  stage1_last_reg;
  reg                  stage1_rejected_reg;
  reg [     SLOTS-1:0] stage1_comb_reg;
  reg [     SLOTS-1:0] stage1_uncovered_row_reg;
  reg [     SLOTS-1:0] stage1_uncovered_col_reg;
  reg [COUNT_BITS-1:0] stage1_empty_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg         <= 1'b0;
      stage1_last_reg          <= 1'b0;
      stage1_rejected_reg      <= 1'b0;
      stage1_comb_reg          <= {SLOTS{1'b0}};
      stage1_uncovered_row_reg <= {SLOTS{1'b0}};
      stage1_uncovered_col_reg <= {SLOTS{1'b0}};
      stage1_empty_count_reg   <= {COUNT_BITS{1'b0}};
    end else begin
      stage1_valid_reg         <= eval_valid && !eval_flush;
      stage1_last_reg          <= eval_last;
      stage1_rejected_reg      <= rejected;
      stage1_comb_reg          <= eval_comb;
      stage1_uncovered_row_reg <= uncovered_row;
      stage1_uncovered_col_reg <= uncovered_col;
      stage1_empty_count_reg   <= empty_count;
    end
  end

  // ------------------------------------------------------------ stage 2
  // uncovered spill count against the free spares
  reg [COUNT_BITS-1:0] uncovered_count;

  always @* begin
    uncovered_count = {COUNT_BITS{1'b0}};
    for (count_slot = 0; count_slot < SLOTS; count_slot = count_slot + 1) begin
      uncovered_count = uncovered_count
                      + {{(COUNT_BITS - 1) {1'b0}}, stage1_uncovered_row_reg[count_slot]}
                      + {{(COUNT_BITS - 1) {1'b0}}, stage1_uncovered_col_reg[count_slot]};
    end
  end

  reg             stage2_valid_reg;
  reg             stage2_last_reg;
  reg             stage2_feasible_reg;
  reg [SLOTS-1:0] stage2_comb_reg;
  reg [SLOTS-1:0] stage2_uncovered_row_reg;
  reg [SLOTS-1:0] stage2_uncovered_col_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid_reg         <= 1'b0;
      stage2_last_reg          <= 1'b0;
      stage2_feasible_reg      <= 1'b0;
      stage2_comb_reg          <= {SLOTS{1'b0}};
      stage2_uncovered_row_reg <= {SLOTS{1'b0}};
      stage2_uncovered_col_reg <= {SLOTS{1'b0}};
    end else begin
      stage2_valid_reg <= stage1_valid_reg && !eval_flush;
      stage2_last_reg <= stage1_last_reg;
      stage2_feasible_reg <= !stage1_rejected_reg && (uncovered_count <= stage1_empty_count_reg);
      stage2_comb_reg <= stage1_comb_reg;
      stage2_uncovered_row_reg <= stage1_uncovered_row_reg;
      stage2_uncovered_col_reg <= stage1_uncovered_col_reg;
    end
  end

  assign result_valid         = stage2_valid_reg;
  assign result_last          = stage2_last_reg;
  assign result_feasible      = stage2_feasible_reg;
  assign result_comb          = stage2_comb_reg;
  assign result_uncovered_row = stage2_uncovered_row_reg;
  assign result_uncovered_col = stage2_uncovered_col_reg;

endmodule

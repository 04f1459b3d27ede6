// =============================================================================
// hb_fc_match.v : slot comparators for one fault pair
// =============================================================================

module hb_fc_match #(
    parameter integer SLOTS      = 10,
    parameter integer SPARE_COLS = 5,
    parameter integer ROW_BITS   = 10,
    parameter integer COL_BITS   = 10,
    parameter integer SLOT_BITS  = 4
) (
    input  wire [            SLOTS*4-1:0] slot_kind,
    input  wire [     SLOTS*ROW_BITS-1:0] slot_row,
    input  wire [     SLOTS*COL_BITS-1:0] slot_col,
    input  wire [              SLOTS-1:0] rspill_valid,
    input  wire [     SLOTS*COL_BITS-1:0] rspill_col,
    input  wire [              SLOTS-1:0] cspill_valid,
    input  wire [     SLOTS*ROW_BITS-1:0] cspill_row,
    input  wire [           ROW_BITS-1:0] fault_row,
    input  wire [SPARE_COLS*COL_BITS-1:0] fault_cols,
    output wire [              SLOTS-1:0] slot_is_pivot,
    output wire [              SLOTS-1:0] slot_is_empty,
    output reg  [              SLOTS-1:0] row_match,
    output reg  [              SLOTS-1:0] cspill_row_match,
    output reg  [              SLOTS-1:0] row_pivot_slots,
    output reg  [              SLOTS-1:0] row_owner_slots,
    output wire                           row_covered,
    output wire                           row_in_use,
    output wire                           row_pivot,
    output wire                           row_pivot_full,
    output wire                           row_owner,
    output reg  [            2*SLOTS-1:0] col_match,
    output reg  [            2*SLOTS-1:0] rspill_col_match,
    output reg  [            2*SLOTS-1:0] col_pivot_slots,
    output reg  [            2*SLOTS-1:0] col_owner_slots,
    output reg  [                    1:0] col_in_use,
    output reg  [                    1:0] col_pivot,
    output reg  [                    1:0] col_pivot_full,
    output reg  [                    1:0] col_owner,
    output reg  [                    1:0] duplicate,
    output reg  [         SPARE_COLS-1:0] col_covered,
    output reg  [              SLOTS-1:0] empty_first,
    output reg  [              SLOTS-1:0] empty_second,
    output reg                            empty_any,
    output reg                            empty_two,
    output reg  [          SLOT_BITS-1:0] empty_first_index,
    output reg  [          SLOT_BITS-1:0] empty_second_index
);

  // shared codes of every unit, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  integer s;
  integer k;
  integer lane;

  // ------------------------------------------------------------- kind decode
  reg [SLOTS-1:0] is_empty;
  reg [SLOTS-1:0] is_pivot;
  reg [SLOTS-1:0] is_row_covering;
  reg [SLOTS-1:0] is_col_covering;
  reg [SLOTS-1:0] is_fused_r;
  reg [SLOTS-1:0] is_fused_c;
  reg [SLOTS-1:0] is_row_pivot;
  reg [SLOTS-1:0] is_col_pivot;
  reg [SLOTS-1:0] is_row_owner;
  reg [SLOTS-1:0] is_col_owner;

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      is_empty[s]        = slot_kind[s*4+:4] == KIND_EMPTY;
      is_pivot[s]        = slot_kind[s*4+:4] == KIND_PIVOT;
      is_row_covering[s] = slot_kind[s*4+:4] == KIND_PIVOT_R || slot_kind[s*4+:4] == KIND_LINE_R;
      is_col_covering[s] = slot_kind[s*4+:4] == KIND_PIVOT_C || slot_kind[s*4+:4] == KIND_LINE_C;
      is_fused_r[s]      = slot_kind[s*4+:4] == KIND_FUSED_R;
      is_fused_c[s]      = slot_kind[s*4+:4] == KIND_FUSED_C;
      is_row_owner[s]    = is_pivot[s] || slot_kind[s*4+:4] == KIND_WEAK_C;
      is_col_owner[s]    = is_pivot[s] || slot_kind[s*4+:4] == KIND_WEAK_R;
      is_row_pivot[s]    = is_row_owner[s] || slot_kind[s*4+:4] == KIND_PIVOT_C;
      is_col_pivot[s]    = is_col_owner[s] || slot_kind[s*4+:4] == KIND_PIVOT_R;
    end
  end

  assign slot_is_pivot = is_pivot;
  assign slot_is_empty = is_empty;

  // ------------------------------------------------------------ row matching
  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      row_match[s]        = slot_row[s*ROW_BITS+:ROW_BITS] == fault_row;
      cspill_row_match[s] = cspill_row[s*ROW_BITS+:ROW_BITS] == fault_row;
      row_pivot_slots[s]  = row_match[s] && is_row_pivot[s];
      row_owner_slots[s]  = row_match[s] && is_row_owner[s];
    end
  end

  assign row_covered    = |(row_match & is_row_covering);
  assign row_in_use     = |(row_match & is_fused_r);
  assign row_pivot      = |row_pivot_slots;
  assign row_pivot_full = |(row_pivot_slots & rspill_valid);
  assign row_owner      = |row_owner_slots;

  // ------------------------------------------------------ column comparators
  reg [SPARE_COLS*SLOTS-1:0] col_equal;

  always @* begin
    for (k = 0; k < SPARE_COLS; k = k + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        col_equal[k*SLOTS+s] = slot_col[s*COL_BITS+:COL_BITS] == fault_cols[k*COL_BITS+:COL_BITS];
      end
      col_covered[k] = |(col_equal[k*SLOTS+:SLOTS] & is_col_covering);
    end
  end

  // ---------------------------------------------------- first and second fault
  reg [SLOTS-1:0] cell_hit;

  always @* begin
    col_match        = col_equal[2*SLOTS-1:0];
    rspill_col_match = {2 * SLOTS{1'b0}};
    col_pivot_slots  = {2 * SLOTS{1'b0}};
    col_owner_slots  = {2 * SLOTS{1'b0}};
    col_in_use       = 2'b00;
    col_pivot        = 2'b00;
    col_pivot_full   = 2'b00;
    col_owner        = 2'b00;
    duplicate        = 2'b00;
    cell_hit         = {SLOTS{1'b0}};
    for (lane = 0; lane < 2; lane = lane + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        rspill_col_match[lane*SLOTS+s] =
            rspill_col[s*COL_BITS+:COL_BITS] == fault_cols[lane*COL_BITS+:COL_BITS];
        col_pivot_slots[lane*SLOTS+s] = col_match[lane*SLOTS+s] && is_col_pivot[s];
        col_owner_slots[lane*SLOTS+s] = col_match[lane*SLOTS+s] && is_col_owner[s];
        cell_hit[s] = (is_pivot[s] && row_match[s] && col_match[lane*SLOTS+s]) ||
            (rspill_valid[s] && row_match[s] && rspill_col_match[lane*SLOTS+s]) ||
            (cspill_valid[s] && cspill_row_match[s] && col_match[lane*SLOTS+s]);
      end
      col_in_use[lane]     = |(col_match[lane*SLOTS+:SLOTS] & is_fused_c);
      col_pivot[lane]      = |col_pivot_slots[lane*SLOTS+:SLOTS];
      col_pivot_full[lane] = |(col_pivot_slots[lane*SLOTS+:SLOTS] & cspill_valid);
      col_owner[lane]      = |col_owner_slots[lane*SLOTS+:SLOTS];
      duplicate[lane]      = |cell_hit;
    end
  end

  // ------------------------------------------------------- lowest EMPTY slots
  reg seen_one;
  reg seen_two;

  always @* begin
    seen_one           = 1'b0;
    seen_two           = 1'b0;
    empty_first        = {SLOTS{1'b0}};
    empty_second       = {SLOTS{1'b0}};
    empty_first_index  = {SLOT_BITS{1'b0}};
    empty_second_index = {SLOT_BITS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      empty_first[s]  = is_empty[s] && !seen_one;
      empty_second[s] = is_empty[s] && seen_one && !seen_two;
      if (empty_first[s]) empty_first_index = s[SLOT_BITS-1:0];
      if (empty_second[s]) empty_second_index = s[SLOT_BITS-1:0];
      seen_two = seen_two || (seen_one && is_empty[s]);
      seen_one = seen_one || is_empty[s];
    end
    empty_any = seen_one;
    empty_two = seen_two;
  end

endmodule

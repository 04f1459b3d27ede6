// =============================================================================
// hb_fc_update.v : slot and spill next state
// =============================================================================

module hb_fc_update #(
    parameter integer SLOTS     = 10,
    parameter integer ROW_BITS  = 10,
    parameter integer COL_BITS  = 10,
    parameter integer SLOT_BITS = 4
) (
    input  wire                       clear,
    input  wire                       active,
    // current state
    input  wire [        SLOTS*4-1:0] slot_kind,
    input  wire [ SLOTS*ROW_BITS-1:0] slot_row,
    input  wire [ SLOTS*COL_BITS-1:0] slot_col,
    input  wire [          SLOTS-1:0] rspill_valid,
    input  wire [ SLOTS*COL_BITS-1:0] rspill_col,
    input  wire [          SLOTS-1:0] rspill_ptr_valid,
    input  wire [SLOTS*SLOT_BITS-1:0] rspill_ptr,
    input  wire [          SLOTS-1:0] cspill_valid,
    input  wire [ SLOTS*ROW_BITS-1:0] cspill_row,
    input  wire [          SLOTS-1:0] cspill_ptr_valid,
    input  wire [SLOTS*SLOT_BITS-1:0] cspill_ptr,
    input  wire [          SLOTS-1:0] slot_is_pivot,
    input  wire [          SLOTS-1:0] slot_is_empty,
    input  wire [          SLOTS-1:0] empty_first,
    input  wire                       first_took_free,
    // comparators
    input  wire [          SLOTS-1:0] row_match,
    input  wire [          SLOTS-1:0] cspill_row_match,
    input  wire [        2*SLOTS-1:0] col_match,
    input  wire [        2*SLOTS-1:0] rspill_col_match,
    // addresses of the pair
    input  wire [       ROW_BITS-1:0] fault_row,
    input  wire [       COL_BITS-1:0] first_col,
    input  wire [       COL_BITS-1:0] second_col,
    // row allocation
    input  wire                       row_alloc,
    input  wire [          SLOTS-1:0] row_target,
    // column allocations of the first and second fault
    input  wire                       first_col_alloc,
    input  wire [          SLOTS-1:0] first_col_target,
    input  wire                       second_col_alloc,
    input  wire [          SLOTS-1:0] second_col_target,
    // new slot
    input  wire                       new_slot,
    input  wire                       new_second,
    input  wire [          SLOTS-1:0] new_target,
    input  wire [      SLOT_BITS-1:0] new_index,
    input  wire [                3:0] new_kind,
    // row spill store
    input  wire [          SLOTS-1:0] rspill_store,
    input  wire                       rspill_second,
    input  wire                       rspill_store_ptr_valid,
    input  wire [      SLOT_BITS-1:0] rspill_store_ptr,
    // column spill stores
    input  wire [          SLOTS-1:0] first_cspill_store,
    input  wire [          SLOTS-1:0] second_cspill_store,
    input  wire                       cspill_store_ptr_valid,
    input  wire [      SLOT_BITS-1:0] cspill_store_ptr,
    // next state
    output reg  [        SLOTS*4-1:0] slot_kind_next,
    output reg  [ SLOTS*ROW_BITS-1:0] slot_row_next,
    output reg  [ SLOTS*COL_BITS-1:0] slot_col_next,
    output reg  [          SLOTS-1:0] rspill_valid_next,
    output reg  [ SLOTS*COL_BITS-1:0] rspill_col_next,
    output reg  [          SLOTS-1:0] rspill_ptr_valid_next,
    output reg  [SLOTS*SLOT_BITS-1:0] rspill_ptr_next,
    output reg  [          SLOTS-1:0] cspill_valid_next,
    output reg  [ SLOTS*ROW_BITS-1:0] cspill_row_next,
    output reg  [          SLOTS-1:0] cspill_ptr_valid_next,
    output reg  [SLOTS*SLOT_BITS-1:0] cspill_ptr_next
);

  // shared codes of every unit, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  integer s;

  wire [SLOTS-1:0] first_col_match = col_match[SLOTS-1:0];
  wire [SLOTS-1:0] second_col_match = col_match[2*SLOTS-1:SLOTS];
  wire [SLOTS-1:0] first_rspill_match = rspill_col_match[SLOTS-1:0];
  wire [SLOTS-1:0] second_rspill_match = rspill_col_match[2*SLOTS-1:SLOTS];

  // ----------------------------------------------------------------- release
  // Spills stored this cycle all lie on the pair's row, so a row allocation
  // in the same cycle (only ever by the second fault) cancels them.
  wire [SLOTS-1:0] rspill_release = ({SLOTS{row_alloc}} & row_match) |
      ({SLOTS{first_col_alloc}} & first_rspill_match) |
      ({SLOTS{second_col_alloc}} & second_rspill_match);
  wire [SLOTS-1:0] cspill_release = ({SLOTS{row_alloc}} & cspill_row_match) |
      ({SLOTS{first_col_alloc}} & first_col_match) |
      ({SLOTS{second_col_alloc}} & second_col_match);
  wire [SLOTS-1:0] cspill_store = first_cspill_store | second_cspill_store;

  // --------------------------------------------- pointers of the new pivot
  wire [SLOTS-1:0] new_rspill_match = new_second ? second_rspill_match : first_rspill_match;
  wire [SLOTS-1:0] pivot_rspill = {SLOTS{new_slot}} & rspill_valid & new_rspill_match;
  wire [SLOTS-1:0] pivot_cspill = {SLOTS{new_slot}} &
      ((cspill_valid & cspill_row_match) | ({SLOTS{new_second}} & first_cspill_store));
  wire [COL_BITS-1:0] rspill_store_col = rspill_second ? second_col : first_col;

  // ---------------------------------------------------------------- per slot
  // Address fields of an EMPTY slot and of an invalid spill are don't-care,
  // so they are loaded in every active cycle with the value a store would
  // write. Their enables then come from registers instead of the late target
  // decode. Nothing moves outside seeding and collection, because the state
  // is read in place afterwards.
  always @* begin
    slot_kind_next    = slot_kind;
    rspill_valid_next = (rspill_valid & ~rspill_release) | (rspill_store & {SLOTS{!row_alloc}});
    cspill_valid_next = (cspill_valid & ~cspill_release) | (cspill_store & {SLOTS{!row_alloc}});

    for (s = 0; s < SLOTS; s = s + 1) begin
      // kind
      if (row_alloc && row_target[s]) begin
        slot_kind_next[s*4+:4] = (slot_is_pivot[s] || (new_slot && new_target[s])) ?
            KIND_PIVOT_R : KIND_LINE_R;
      end else if ((first_col_alloc && first_col_target[s]) ||
                   (second_col_alloc && second_col_target[s])) begin
        slot_kind_next[s*4+:4] = slot_is_pivot[s] ? KIND_PIVOT_C : KIND_LINE_C;
      end else if (new_slot && new_target[s]) begin
        slot_kind_next[s*4+:4] = new_kind;
      end

      // addresses of free slots, the lowest one for the first fault
      if (active && slot_is_empty[s]) begin
        slot_row_next[s*ROW_BITS+:ROW_BITS] = fault_row;
        slot_col_next[s*COL_BITS+:COL_BITS] = (empty_first[s] && first_took_free) ?
            first_col : second_col;
      end else begin
        slot_row_next[s*ROW_BITS+:ROW_BITS] = slot_row[s*ROW_BITS+:ROW_BITS];
        slot_col_next[s*COL_BITS+:COL_BITS] = slot_col[s*COL_BITS+:COL_BITS];
      end

      // row spill
      if (rspill_valid[s] || !active) begin
        rspill_col_next[s*COL_BITS+:COL_BITS] = rspill_col[s*COL_BITS+:COL_BITS];
        rspill_ptr_valid_next[s] = rspill_ptr_valid[s] || pivot_rspill[s];
        rspill_ptr_next[s*SLOT_BITS+:SLOT_BITS] = pivot_rspill[s] ?
            new_index : rspill_ptr[s*SLOT_BITS+:SLOT_BITS];
      end else begin
        rspill_col_next[s*COL_BITS+:COL_BITS]   = rspill_store_col;
        rspill_ptr_valid_next[s]                = rspill_store_ptr_valid;
        rspill_ptr_next[s*SLOT_BITS+:SLOT_BITS] = rspill_store_ptr;
      end

      // column spill
      if (cspill_valid[s] || !active) begin
        cspill_row_next[s*ROW_BITS+:ROW_BITS] = cspill_row[s*ROW_BITS+:ROW_BITS];
      end else begin
        cspill_row_next[s*ROW_BITS+:ROW_BITS] = fault_row;
      end
      if (pivot_cspill[s]) begin
        cspill_ptr_valid_next[s]                = 1'b1;
        cspill_ptr_next[s*SLOT_BITS+:SLOT_BITS] = new_index;
      end else if (cspill_valid[s] || !active) begin
        cspill_ptr_valid_next[s]                = cspill_ptr_valid[s];
        cspill_ptr_next[s*SLOT_BITS+:SLOT_BITS] = cspill_ptr[s*SLOT_BITS+:SLOT_BITS];
      end else begin
        cspill_ptr_valid_next[s]                = cspill_store_ptr_valid;
        cspill_ptr_next[s*SLOT_BITS+:SLOT_BITS] = cspill_store_ptr;
      end
    end

    // clear for seeding
    if (clear) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_kind_next[s*4+:4] = KIND_EMPTY;
      end
      rspill_valid_next = {SLOTS{1'b0}};
      cspill_valid_next = {SLOTS{1'b0}};
    end
  end

endmodule

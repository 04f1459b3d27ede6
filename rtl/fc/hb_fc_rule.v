// =============================================================================
// hb_fc_rule.v : single fault rule priority
// =============================================================================

module hb_fc_rule (
    input  wire       enable,
    input  wire       row_covered,
    input  wire       row_in_use,
    input  wire       col_covered,
    input  wire       col_in_use,
    input  wire       duplicate,
    input  wire       row_pivot,
    input  wire       row_pivot_full,
    input  wire       row_owner,
    input  wire       col_pivot,
    input  wire       col_pivot_full,
    input  wire       col_owner,
    input  wire       rows_spent,
    input  wire       cols_spent,
    input  wire       slot_free,
    output reg        take_row,
    output reg        take_col,
    output reg        store_rspill,
    output reg        store_cspill,
    output reg        new_pivot,
    output reg        abort,
    output reg  [2:0] reason
);

  // shared codes of every unit, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg try_row;
  reg try_col;

  always @* begin
    try_row      = 1'b0;
    try_col      = 1'b0;
    store_rspill = 1'b0;
    store_cspill = 1'b0;
    new_pivot    = 1'b0;
    abort        = 1'b0;
    reason       = WHY_NONE;

    // first matching rule
    if (!enable || row_covered || col_covered) begin
      try_row = 1'b0;
    end else if (row_in_use && col_in_use) begin
      abort  = 1'b1;
      reason = WHY_IN_USE;
    end else if (row_in_use) begin
      try_col = 1'b1;
    end else if (col_in_use) begin
      try_row = 1'b1;
    end else if (duplicate) begin
      try_row = 1'b0;
    end else if (row_pivot && !row_pivot_full) begin
      store_rspill = 1'b1;
    end else if (col_pivot && !col_pivot_full) begin
      store_cspill = 1'b1;
    end else if (row_pivot) begin
      try_row = !rows_spent;
      try_col = rows_spent;
    end else if (col_pivot) begin
      try_col = !cols_spent;
      try_row = cols_spent;
    end else if (slot_free) begin
      new_pivot = 1'b1;
    end else begin
      abort  = 1'b1;
      reason = WHY_OVERFLOW;
    end

    // an early allocation whose own kind is exhausted already fell back above,
    // so every failure here is a forced one or a missing EMPTY slot
    take_row = try_row && !rows_spent && (row_owner || slot_free);
    take_col = try_col && !cols_spent && (col_owner || slot_free);
    if ((try_row && !take_row) || (try_col && !take_col)) begin
      abort  = 1'b1;
      reason = WHY_EXHAUSTED;
    end
  end

endmodule

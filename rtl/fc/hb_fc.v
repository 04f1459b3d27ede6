// =============================================================================
// hb_fc.v : fault collector
// =============================================================================

module hb_fc #(
    parameter integer                  SPARE_ROWS     = 5,
    parameter integer                  SPARE_COLS     = 5,
    parameter integer                  MEMORIES       = 16,
    parameter integer                  ROW_BITS       = 10,
    parameter integer                  COL_BITS       = 10,
    parameter         [MEMORIES*4-1:0] MEM_SPARE_ROWS = 64'h4545_4545_4545_0455,
    parameter         [MEMORIES*4-1:0] MEM_SPARE_COLS = 64'h5345_3453_4534_5355,
    // derived
    parameter integer                  MEM_BITS       = (MEMORIES > 1) ? $clog2(MEMORIES) : 1,
    parameter integer                  SLOTS          = SPARE_ROWS + SPARE_COLS,
    parameter integer                  SLOT_BITS      = $clog2(SLOTS),
    parameter integer                  COUNT_BITS     = $clog2(SPARE_COLS + 2)
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // control
    input  wire                             fc_seed_start,
    input  wire [             MEM_BITS-1:0] fc_memory,
    output wire                             fc_seed_done,
    output reg                              fc_collect_done,
    output reg                              fc_aborted,
    output reg  [                      2:0] fc_reason,
    // captured segment
    input  wire [           SPARE_ROWS-1:0] inuse_row_en,
    input  wire [  SPARE_ROWS*ROW_BITS-1:0] inuse_row_addr,
    input  wire [           SPARE_COLS-1:0] inuse_col_en,
    input  wire [  SPARE_COLS*COL_BITS-1:0] inuse_col_addr,
    // spare log
    input  wire [           SPARE_ROWS-1:0] log_row_fail,
    input  wire [           SPARE_ROWS-1:0] log_row_multi,
    input  wire [  SPARE_ROWS*COL_BITS-1:0] log_row_line,
    input  wire [           SPARE_COLS-1:0] log_col_fail,
    input  wire [           SPARE_COLS-1:0] log_col_multi,
    input  wire [  SPARE_COLS*ROW_BITS-1:0] log_col_line,
    input  wire [SPARE_ROWS*SPARE_COLS-1:0] log_cross,
    // fault words
    input  wire                             s_fw_valid,
    output reg                              s_fw_ready,
    input  wire [             ROW_BITS-1:0] s_fw_row,
    input  wire [           COUNT_BITS-1:0] s_fw_count,
    input  wire [  SPARE_COLS*COL_BITS-1:0] s_fw_cols,
    input  wire                             s_fw_last,
    // covered rows
    output wire [       SLOTS*ROW_BITS-1:0] cov_row,
    output wire [                SLOTS-1:0] cov_valid,
    // collector state
    output wire [              SLOTS*4-1:0] slot_kind,
    output wire [       SLOTS*ROW_BITS-1:0] slot_row,
    output wire [       SLOTS*COL_BITS-1:0] slot_col,
    output wire [                SLOTS-1:0] rspill_valid,
    output wire [       SLOTS*COL_BITS-1:0] rspill_col,
    output wire [                SLOTS-1:0] rspill_ptr_valid,
    output wire [      SLOTS*SLOT_BITS-1:0] rspill_ptr,
    output wire [                SLOTS-1:0] cspill_valid,
    output wire [       SLOTS*ROW_BITS-1:0] cspill_row,
    output wire [                SLOTS-1:0] cspill_ptr_valid,
    output wire [      SLOTS*SLOT_BITS-1:0] cspill_ptr
);

  // shared codes of every unit, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEFT_BITS = $clog2(((SPARE_ROWS > SPARE_COLS) ? SPARE_ROWS : SPARE_COLS) + 1);
  localparam integer STEP_BITS = $clog2(SLOTS);
  localparam integer REST_COLS = (SPARE_COLS > 3) ? SPARE_COLS - 2 : 1;
  localparam [LEFT_BITS-1:0] ROWS_FULL = SPARE_ROWS[LEFT_BITS-1:0];
  localparam [LEFT_BITS-1:0] COLS_FULL = SPARE_COLS[LEFT_BITS-1:0];
  localparam [LEFT_BITS-1:0] LEFT_ONE = {{(LEFT_BITS - 1) {1'b0}}, 1'b1};

  integer k;

  function [SLOT_BITS-1:0] slot_index;
    input [SLOTS-1:0] onehot;
    integer s;
    begin
      slot_index = {SLOT_BITS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (onehot[s]) slot_index = slot_index | s[SLOT_BITS-1:0];
      end
    end
  endfunction

  // ================================================================ storage
  reg  [            SLOTS*4-1:0] slot_kind_reg;
  reg  [     SLOTS*ROW_BITS-1:0] slot_row_reg;
  reg  [     SLOTS*COL_BITS-1:0] slot_col_reg;
  reg  [              SLOTS-1:0] rspill_valid_reg;
  reg  [     SLOTS*COL_BITS-1:0] rspill_col_reg;
  reg  [              SLOTS-1:0] rspill_ptr_valid_reg;
  reg  [    SLOTS*SLOT_BITS-1:0] rspill_ptr_reg;
  reg  [              SLOTS-1:0] cspill_valid_reg;
  reg  [     SLOTS*ROW_BITS-1:0] cspill_row_reg;
  reg  [              SLOTS-1:0] cspill_ptr_valid_reg;
  reg  [    SLOTS*SLOT_BITS-1:0] cspill_ptr_reg;

  wire [            SLOTS*4-1:0] slot_kind_next;
  wire [     SLOTS*ROW_BITS-1:0] slot_row_next;
  wire [     SLOTS*COL_BITS-1:0] slot_col_next;
  wire [              SLOTS-1:0] rspill_valid_next;
  wire [     SLOTS*COL_BITS-1:0] rspill_col_next;
  wire [              SLOTS-1:0] rspill_ptr_valid_next;
  wire [    SLOTS*SLOT_BITS-1:0] rspill_ptr_next;
  wire [              SLOTS-1:0] cspill_valid_next;
  wire [     SLOTS*ROW_BITS-1:0] cspill_row_next;
  wire [              SLOTS-1:0] cspill_ptr_valid_next;
  wire [    SLOTS*SLOT_BITS-1:0] cspill_ptr_next;

  // ================================================================ control
  reg                            collect_reg;
  reg                            busy_reg;
  reg  [           ROW_BITS-1:0] word_row_reg;
  reg  [ REST_COLS*COL_BITS-1:0] word_cols_reg;
  reg  [          REST_COLS-1:0] word_mask_reg;
  reg                            word_last_reg;
  reg  [          LEFT_BITS-1:0] rows_left_reg;
  reg  [          LEFT_BITS-1:0] cols_left_reg;

  wire                           seeding;
  wire                           seed_finish;
  wire [           ROW_BITS-1:0] seed_next_row;
  wire [           COL_BITS-1:0] seed_next_col;
  wire                           seed_take_row;
  wire                           seed_take_col;
  wire                           seed_new;
  wire [                    3:0] seed_kind;
  wire                           seed_abort;
  wire [                    2:0] seed_reason;

  wire                           rows_spent = rows_left_reg == {LEFT_BITS{1'b0}};
  wire                           cols_spent = cols_left_reg == {LEFT_BITS{1'b0}};
  wire                           one_col_left = cols_left_reg == LEFT_ONE;

  // ----------------------------------------------------------- pair source
  wire                           accept = s_fw_valid && s_fw_ready;
  wire                           first_cycle = accept && collect_reg && !busy_reg && !fc_seed_start;
  wire                           word_active = first_cycle || (busy_reg && !fc_seed_start);

  reg  [           ROW_BITS-1:0] fault_row;
  reg  [SPARE_COLS*COL_BITS-1:0] fault_cols;

  // The pair comes from the held word while a word continues and from the
  // next seeding step while seeding, both loaded into the same registers so
  // that one registered select drives the source mux. Columns past the held
  // ones are masked off while a word continues.
  reg                            source_held_reg;

  always @* begin
    fault_row  = source_held_reg ? word_row_reg : s_fw_row;
    fault_cols = s_fw_cols;
    if (source_held_reg) begin
      fault_cols[REST_COLS*COL_BITS-1:0] = word_cols_reg;
    end
  end

  // ============================================================ comparators
  wire [     SLOTS-1:0] slot_is_pivot;
  wire [     SLOTS-1:0] slot_is_empty;
  wire [     SLOTS-1:0] row_match;
  wire [     SLOTS-1:0] cspill_row_match;
  wire [     SLOTS-1:0] row_pivot_slots;
  wire [     SLOTS-1:0] row_owner_slots;
  wire                  row_covered;
  wire                  row_in_use;
  wire                  row_pivot;
  wire                  row_pivot_full;
  wire                  row_owner;
  wire [   2*SLOTS-1:0] col_match;
  wire [   2*SLOTS-1:0] rspill_col_match;
  wire [   2*SLOTS-1:0] col_pivot_slots;
  wire [   2*SLOTS-1:0] col_owner_slots;
  wire [           1:0] col_in_use;
  wire [           1:0] col_pivot;
  wire [           1:0] col_pivot_full;
  wire [           1:0] col_owner;
  wire [           1:0] duplicate;
  wire [SPARE_COLS-1:0] col_covered;
  wire [     SLOTS-1:0] empty_first;
  wire [     SLOTS-1:0] empty_second;
  wire                  empty_any;
  wire                  empty_two;
  wire [ SLOT_BITS-1:0] empty_first_index;
  wire [ SLOT_BITS-1:0] empty_second_index;

  hb_fc_match #(
      .SLOTS     (SLOTS),
      .SPARE_COLS(SPARE_COLS),
      .ROW_BITS  (ROW_BITS),
      .COL_BITS  (COL_BITS),
      .SLOT_BITS (SLOT_BITS)
  ) u_match (
      .slot_kind         (slot_kind_reg),
      .slot_row          (slot_row_reg),
      .slot_col          (slot_col_reg),
      .rspill_valid      (rspill_valid_reg),
      .rspill_col        (rspill_col_reg),
      .cspill_valid      (cspill_valid_reg),
      .cspill_row        (cspill_row_reg),
      .fault_row         (fault_row),
      .fault_cols        (fault_cols),
      .slot_is_pivot     (slot_is_pivot),
      .slot_is_empty     (slot_is_empty),
      .row_match         (row_match),
      .cspill_row_match  (cspill_row_match),
      .row_pivot_slots   (row_pivot_slots),
      .row_owner_slots   (row_owner_slots),
      .row_covered       (row_covered),
      .row_in_use        (row_in_use),
      .row_pivot         (row_pivot),
      .row_pivot_full    (row_pivot_full),
      .row_owner         (row_owner),
      .col_match         (col_match),
      .rspill_col_match  (rspill_col_match),
      .col_pivot_slots   (col_pivot_slots),
      .col_owner_slots   (col_owner_slots),
      .col_in_use        (col_in_use),
      .col_pivot         (col_pivot),
      .col_pivot_full    (col_pivot_full),
      .col_owner         (col_owner),
      .duplicate         (duplicate),
      .col_covered       (col_covered),
      .empty_first       (empty_first),
      .empty_second      (empty_second),
      .empty_any         (empty_any),
      .empty_two         (empty_two),
      .empty_first_index (empty_first_index),
      .empty_second_index(empty_second_index)
  );

  // ================================================================ seeding
  hb_fc_seed #(
      .SPARE_ROWS    (SPARE_ROWS),
      .SPARE_COLS    (SPARE_COLS),
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .MEM_BITS      (MEM_BITS),
      .STEP_BITS     (STEP_BITS),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_seed (
      .clk           (clk),
      .rst_n         (rst_n),
      .seed_start    (fc_seed_start),
      .seed_memory   (fc_memory),
      .inuse_row_en  (inuse_row_en),
      .inuse_row_addr(inuse_row_addr),
      .inuse_col_en  (inuse_col_en),
      .inuse_col_addr(inuse_col_addr),
      .log_row_fail  (log_row_fail),
      .log_row_multi (log_row_multi),
      .log_row_line  (log_row_line),
      .log_col_fail  (log_col_fail),
      .log_col_multi (log_col_multi),
      .log_col_line  (log_col_line),
      .log_cross     (log_cross),
      .row_covered   (row_covered),
      .row_in_use    (row_in_use),
      .row_owner     (row_owner),
      .col_covered   (col_covered[0]),
      .col_in_use    (col_in_use[0]),
      .col_owner     (col_owner[0]),
      .rows_spent    (rows_spent),
      .cols_spent    (cols_spent),
      .slot_free     (empty_any),
      .seeding       (seeding),
      .seed_finish   (seed_finish),
      .next_row      (seed_next_row),
      .next_col      (seed_next_col),
      .take_row      (seed_take_row),
      .take_col      (seed_take_col),
      .new_slot      (seed_new),
      .new_kind      (seed_kind),
      .abort         (seed_abort),
      .reason        (seed_reason),
      .seed_done     (fc_seed_done)
  );

  // ============================================================= fault word
  localparam [COUNT_BITS-1:0] COUNT_MAX = SPARE_COLS[COUNT_BITS-1:0];

  wire                          count_over = s_fw_count > COUNT_MAX;
  reg  [        SPARE_COLS-1:0] count_mask;
  reg  [        SPARE_COLS-1:0] uncovered;
  reg  [        COUNT_BITS-1:0] uncovered_count;
  reg  [                   1:0] pair_mask;
  reg  [         REST_COLS-1:0] rest_mask;
  reg  [REST_COLS*COL_BITS-1:0] rest_cols;
  reg  [        SPARE_COLS-1:0] held_mask;

  always @* begin
    uncovered_count = {COUNT_BITS{1'b0}};
    for (k = 0; k < SPARE_COLS; k = k + 1) begin
      count_mask[k]   = !count_over && (k < s_fw_count);
      uncovered[k]    = count_mask[k] && !col_covered[k];
      uncovered_count = uncovered_count + {{(COUNT_BITS - 1) {1'b0}}, uncovered[k]};
    end
    if (count_over) uncovered_count = s_fw_count;

    held_mask = {SPARE_COLS{1'b0}};
    held_mask[REST_COLS-1:0] = word_mask_reg;
    pair_mask = busy_reg ? held_mask[1:0] : count_mask[1:0];

    // columns left after this pair, moved down by two
    rest_mask = {REST_COLS{1'b0}};
    rest_cols = {REST_COLS * COL_BITS{1'b0}};
    for (k = 0; k < REST_COLS; k = k + 1) begin
      if (k + 2 < SPARE_COLS) begin
        rest_mask[k] = busy_reg ? held_mask[k+2] : uncovered[k+2];
        rest_cols[k*COL_BITS+:COL_BITS] = fault_cols[(k+2)*COL_BITS+:COL_BITS];
      end
    end
  end

  // must-repair row
  wire force_row = first_cycle && !row_covered &&
      ({{(COUNT_BITS > LEFT_BITS ? 1 : LEFT_BITS - COUNT_BITS + 1) {1'b0}}, uncovered_count} >
       {{(LEFT_BITS > COUNT_BITS ? 1 : COUNT_BITS - LEFT_BITS + 1) {1'b0}}, cols_left_reg});
  wire force_abort = rows_spent || row_in_use || (!row_owner && !empty_any);
  wire [2:0] force_reason = (row_in_use && !rows_spent) ? WHY_IN_USE : WHY_EXHAUSTED;

  // ========================================================== first fault
  wire first_take_row;
  wire first_take_col;
  wire first_rspill;
  wire first_cspill;
  wire first_pivot;
  wire first_abort;
  wire [2:0] first_reason;

  hb_fc_rule u_first (
      .enable        (word_active && pair_mask[0]),
      .row_covered   (row_covered),
      .row_in_use    (row_in_use),
      .col_covered   (col_covered[0]),
      .col_in_use    (col_in_use[0]),
      .duplicate     (duplicate[0]),
      .row_pivot     (row_pivot),
      .row_pivot_full(row_pivot_full),
      .row_owner     (row_owner),
      .col_pivot     (col_pivot[0]),
      .col_pivot_full(col_pivot_full[0]),
      .col_owner     (col_owner[0]),
      .rows_spent    (rows_spent),
      .cols_spent    (cols_spent),
      .slot_free     (empty_any),
      .take_row      (first_take_row),
      .take_col      (first_take_col),
      .store_rspill  (first_rspill),
      .store_cspill  (first_cspill),
      .new_pivot     (first_pivot),
      .abort         (first_abort),
      .reason        (first_reason)
  );

  // ========================================================= second fault
  // The second fault is resolved once for every outcome of the first that
  // can change what it sees, and the outcome of the first picks the result.
  // Chaining the two updates does not meet the clock.
  localparam integer VARIANTS = 4;
  localparam integer VAR_PLAIN = 0;  // first dropped, aborted or stored a column spill
  localparam integer VAR_RSPILL = 1;  // first filled the row spill of row r
  localparam integer VAR_COL = 2;  // first allocated its column
  localparam integer VAR_PIVOT = 3;  // first became a pivot on row r

  wire [VARIANTS-1:0] var_take_row;
  wire [VARIANTS-1:0] var_take_col;
  wire [VARIANTS-1:0] var_rspill;
  wire [VARIANTS-1:0] var_cspill;
  wire [VARIANTS-1:0] var_pivot;
  wire [VARIANTS-1:0] var_abort;
  wire [VARIANTS*3-1:0] var_reason;

  wire [VARIANTS-1:0] var_row_pivot = {1'b1, row_pivot, row_pivot, row_pivot};
  wire [VARIANTS-1:0] var_row_full = {1'b0, row_pivot_full, 1'b1, row_pivot_full};
  wire [VARIANTS-1:0] var_row_owner = {1'b1, row_owner, row_owner, row_owner};
  wire [VARIANTS-1:0] var_cols_spent = {cols_spent, one_col_left, cols_spent, cols_spent};
  wire [VARIANTS-1:0] var_slot_free = {
    empty_any, (col_owner[0] ? empty_any : empty_two), empty_any, empty_any
  };

  genvar v;
  generate
    for (v = 0; v < VARIANTS; v = v + 1) begin : g_second
      hb_fc_rule u_second (
          .enable        (word_active && pair_mask[1]),
          .row_covered   (row_covered),
          .row_in_use    (row_in_use),
          .col_covered   (col_covered[1]),
          .col_in_use    (col_in_use[1]),
          .duplicate     (duplicate[1]),
          .row_pivot     (var_row_pivot[v]),
          .row_pivot_full(var_row_full[v]),
          .row_owner     (var_row_owner[v]),
          .col_pivot     (col_pivot[1]),
          .col_pivot_full(col_pivot_full[1]),
          .col_owner     (col_owner[1]),
          .rows_spent    (rows_spent),
          .cols_spent    (var_cols_spent[v]),
          .slot_free     (var_slot_free[v]),
          .take_row      (var_take_row[v]),
          .take_col      (var_take_col[v]),
          .store_rspill  (var_rspill[v]),
          .store_cspill  (var_cspill[v]),
          .new_pivot     (var_pivot[v]),
          .abort         (var_abort[v]),
          .reason        (var_reason[v*3+:3])
      );
    end
  endgenerate

  wire [VARIANTS-1:0] var_select;
  assign var_select[VAR_PLAIN] = !(first_take_row || first_take_col || first_rspill ||
                                   first_pivot || first_abort);
  assign var_select[VAR_RSPILL] = first_rspill;
  assign var_select[VAR_COL] = first_take_col;
  assign var_select[VAR_PIVOT] = first_pivot;

  wire       second_take_row = |(var_select & var_take_row);
  wire       second_take_col = |(var_select & var_take_col);
  wire       second_rspill = |(var_select & var_rspill);
  wire       second_cspill = |(var_select & var_cspill);
  wire       second_pivot = |(var_select & var_pivot);
  wire       second_abort = |(var_select & var_abort);
  reg  [2:0] second_reason;

  always @* begin
    second_reason = WHY_NONE;
    for (k = 0; k < VARIANTS; k = k + 1) begin
      second_reason = second_reason | ({3{var_select[k]}} & var_reason[k*3+:3]);
    end
  end

  // ================================================================ effects
  wire lane_on = !force_row;

  wire row_alloc_first = seed_take_row || (force_row && !force_abort) ||
      (lane_on && first_take_row);
  wire row_alloc_second = lane_on && second_take_row;
  wire col_alloc_first = seed_take_col || (lane_on && first_take_col);
  wire col_alloc_second = lane_on && second_take_col;
  wire new_first = seed_new || (lane_on && first_pivot);
  wire new_second = lane_on && second_pivot;
  wire rspill_first = lane_on && first_rspill;
  wire rspill_second = lane_on && second_rspill;

  reg abort_now;
  reg [2:0] abort_reason;

  always @* begin
    abort_now    = 1'b0;
    abort_reason = WHY_NONE;
    if (seed_abort) begin
      abort_now    = 1'b1;
      abort_reason = seed_reason;
    end else if (force_row) begin
      abort_now    = force_abort;
      abort_reason = force_reason;
    end else if (first_abort) begin
      abort_now    = 1'b1;
      abort_reason = first_reason;
    end else if (second_abort) begin
      abort_now    = 1'b1;
      abort_reason = second_reason;
    end
  end

  // targets
  wire first_took_free = new_first || (col_alloc_first && !col_owner[0]) ||
      (row_alloc_first && !row_owner);
  wire first_col_took_free = first_take_col && !col_owner[0];
  wire [SLOTS-1:0] second_free = first_col_took_free ? empty_second : empty_first;
  wire [SLOT_BITS-1:0] second_free_index = first_col_took_free ? empty_second_index : empty_first_index;

  wire [SLOTS-1:0] first_row_target = row_owner ? row_owner_slots : empty_first;
  wire [SLOTS-1:0] second_row_target = first_pivot ? empty_first :
      (row_owner ? row_owner_slots : second_free);
  wire [SLOTS-1:0] row_target = row_alloc_first ? first_row_target : second_row_target;

  wire [SLOTS-1:0] first_col_target = col_owner[0] ? col_owner_slots[SLOTS-1:0] : empty_first;
  wire [SLOTS-1:0] second_col_target = col_owner[1] ? col_owner_slots[2*SLOTS-1:SLOTS] :
      second_free;

  wire [SLOTS-1:0] new_target = new_second ? second_free : empty_first;
  wire [SLOT_BITS-1:0] new_index = new_second ? second_free_index : empty_first_index;
  wire [3:0] new_kind = seed_new ? seed_kind : KIND_PIVOT;

  wire [SLOTS-1:0] rspill_store = ({SLOTS{rspill_first}} & row_pivot_slots) |
      ({SLOTS{rspill_second}} & (first_pivot ? empty_first : row_pivot_slots));
  // spill pointers from the pivot comparators of the stored fault
  wire [SLOT_BITS-1:0] first_pivot_index = slot_index(col_pivot_slots[SLOTS-1:0]);
  wire [SLOT_BITS-1:0] second_pivot_index = slot_index(col_pivot_slots[2*SLOTS-1:SLOTS]);
  wire [SLOT_BITS-1:0] row_pivot_index = slot_index(row_pivot_slots);
  wire rspill_store_ptr_valid = rspill_second ? col_pivot[1] : col_pivot[0];
  wire [SLOT_BITS-1:0] rspill_store_ptr = rspill_second ? second_pivot_index : first_pivot_index;

  wire [SLOTS-1:0] first_cspill_store = {SLOTS{lane_on && first_cspill}} &
      col_pivot_slots[SLOTS-1:0];
  wire [SLOTS-1:0] second_cspill_store = {SLOTS{lane_on && second_cspill}} &
      col_pivot_slots[2*SLOTS-1:SLOTS];

  hb_fc_update #(
      .SLOTS    (SLOTS),
      .ROW_BITS (ROW_BITS),
      .COL_BITS (COL_BITS),
      .SLOT_BITS(SLOT_BITS)
  ) u_update (
      .clear                 (fc_seed_start),
      .active                (seeding || word_active),
      .slot_kind             (slot_kind_reg),
      .slot_row              (slot_row_reg),
      .slot_col              (slot_col_reg),
      .rspill_valid          (rspill_valid_reg),
      .rspill_col            (rspill_col_reg),
      .rspill_ptr_valid      (rspill_ptr_valid_reg),
      .rspill_ptr            (rspill_ptr_reg),
      .cspill_valid          (cspill_valid_reg),
      .cspill_row            (cspill_row_reg),
      .cspill_ptr_valid      (cspill_ptr_valid_reg),
      .cspill_ptr            (cspill_ptr_reg),
      .slot_is_pivot         (slot_is_pivot),
      .slot_is_empty         (slot_is_empty),
      .empty_first           (empty_first),
      .first_took_free       (first_took_free),
      .row_match             (row_match),
      .cspill_row_match      (cspill_row_match),
      .col_match             (col_match),
      .rspill_col_match      (rspill_col_match),
      .fault_row             (fault_row),
      .first_col             (fault_cols[COL_BITS-1:0]),
      .second_col            (fault_cols[2*COL_BITS-1:COL_BITS]),
      .row_alloc             (row_alloc_first || row_alloc_second),
      .row_target            (row_target),
      .first_col_alloc       (col_alloc_first),
      .first_col_target      (first_col_target),
      .second_col_alloc      (col_alloc_second),
      .second_col_target     (second_col_target),
      .new_slot              (new_first || new_second),
      .new_second            (new_second),
      .new_target            (new_target),
      .new_index             (new_index),
      .new_kind              (new_kind),
      .rspill_store          (rspill_store),
      .rspill_second         (rspill_second),
      .rspill_store_ptr_valid(rspill_store_ptr_valid),
      .rspill_store_ptr      (rspill_store_ptr),
      .first_cspill_store    (first_cspill_store),
      .second_cspill_store   (second_cspill_store),
      .cspill_store_ptr_valid(row_pivot),
      .cspill_store_ptr      (row_pivot_index),
      .slot_kind_next        (slot_kind_next),
      .slot_row_next         (slot_row_next),
      .slot_col_next         (slot_col_next),
      .rspill_valid_next     (rspill_valid_next),
      .rspill_col_next       (rspill_col_next),
      .rspill_ptr_valid_next (rspill_ptr_valid_next),
      .rspill_ptr_next       (rspill_ptr_next),
      .cspill_valid_next     (cspill_valid_next),
      .cspill_row_next       (cspill_row_next),
      .cspill_ptr_valid_next (cspill_ptr_valid_next),
      .cspill_ptr_next       (cspill_ptr_next)
  );

  // ============================================================ spare counts
  wire new_fixes_row = (new_first || new_second) &&
      (new_kind == KIND_FUSED_R || new_kind == KIND_NONE_R);
  wire new_fixes_col = (new_first || new_second) &&
      (new_kind == KIND_FUSED_C || new_kind == KIND_NONE_C);
  wire row_used = row_alloc_first || row_alloc_second || new_fixes_row;
  wire first_col_used = col_alloc_first || new_fixes_col;

  always @(posedge clk) begin
    if (!rst_n || fc_seed_start) begin
      rows_left_reg <= ROWS_FULL;
      cols_left_reg <= COLS_FULL;
    end else begin
      rows_left_reg <= rows_left_reg - {{(LEFT_BITS - 1) {1'b0}}, row_used};
      cols_left_reg <= cols_left_reg - {{(LEFT_BITS - 1) {1'b0}}, first_col_used} -
          {{(LEFT_BITS - 1) {1'b0}}, col_alloc_second};
    end
  end

  // ============================================================ word control
  wire busy_next = word_active && !abort_now && !force_row && !row_covered &&
      !row_alloc_first && !row_alloc_second && (|rest_mask);
  wire word_done = word_active && !busy_next;
  wire word_last = busy_reg ? word_last_reg : s_fw_last;
  wire seeding_next = fc_seed_start || (seeding && !seed_finish);
  wire collect_abort = abort_now && !seeding;

  always @(posedge clk) begin
    if (!rst_n) begin
      collect_reg     <= 1'b0;
      busy_reg        <= 1'b0;
      s_fw_ready      <= 1'b1;
      fc_collect_done <= 1'b0;
      fc_aborted      <= 1'b0;
    end else begin
      busy_reg        <= busy_next;
      s_fw_ready      <= !busy_next && !seeding_next;
      fc_collect_done <= !fc_seed_start && (collect_abort || (word_done && word_last));
      if (fc_seed_start) begin
        collect_reg <= 1'b0;
        fc_aborted  <= 1'b0;
      end else begin
        if (abort_now) begin
          fc_aborted <= 1'b1;
        end
        if (seed_finish && !seed_abort) begin
          collect_reg <= 1'b1;
        end else if (abort_now || (word_done && word_last)) begin
          collect_reg <= 1'b0;
        end
      end
    end
  end

  // reason of an abort, read only with fc_aborted
  always @(posedge clk) begin
    if (fc_seed_start) begin
      fc_reason <= WHY_NONE;
    end else if (abort_now) begin
      fc_reason <= abort_reason;
    end
  end

  // remaining columns of a word that needs more cycles, or the next seeding
  // step, only used while held
  always @(posedge clk) begin
    if (!rst_n) begin
      source_held_reg <= 1'b0;
    end else begin
      source_held_reg <= busy_next || seeding_next;
    end
  end

  always @(posedge clk) begin
    word_row_reg  <= seeding_next ? seed_next_row : fault_row;
    word_cols_reg <= rest_cols;
    if (seeding_next) begin
      word_cols_reg[COL_BITS-1:0] <= seed_next_col;
    end
    word_mask_reg <= rest_mask;
    word_last_reg <= word_last;
  end

  // ================================================================ storage
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_kind_reg        <= {SLOTS{KIND_EMPTY}};
      rspill_valid_reg     <= {SLOTS{1'b0}};
      rspill_ptr_valid_reg <= {SLOTS{1'b0}};
      cspill_valid_reg     <= {SLOTS{1'b0}};
      cspill_ptr_valid_reg <= {SLOTS{1'b0}};
    end else begin
      slot_kind_reg        <= slot_kind_next;
      rspill_valid_reg     <= rspill_valid_next;
      rspill_ptr_valid_reg <= rspill_ptr_valid_next;
      cspill_valid_reg     <= cspill_valid_next;
      cspill_ptr_valid_reg <= cspill_ptr_valid_next;
    end
  end

  always @(posedge clk) begin
    slot_row_reg   <= slot_row_next;
    slot_col_reg   <= slot_col_next;
    rspill_col_reg <= rspill_col_next;
    rspill_ptr_reg <= rspill_ptr_next;
    cspill_row_reg <= cspill_row_next;
    cspill_ptr_reg <= cspill_ptr_next;
  end

  // ================================================================ outputs
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_cov
      assign cov_valid[g] = slot_kind_reg[g*4+:4] == KIND_PIVOT_R ||
          slot_kind_reg[g*4+:4] == KIND_LINE_R;
    end
  endgenerate

  assign cov_row          = slot_row_reg;
  assign slot_kind        = slot_kind_reg;
  assign slot_row         = slot_row_reg;
  assign slot_col         = slot_col_reg;
  assign rspill_valid     = rspill_valid_reg;
  assign rspill_col       = rspill_col_reg;
  assign rspill_ptr_valid = rspill_ptr_valid_reg;
  assign rspill_ptr       = rspill_ptr_reg;
  assign cspill_valid     = cspill_valid_reg;
  assign cspill_row       = cspill_row_reg;
  assign cspill_ptr_valid = cspill_ptr_valid_reg;
  assign cspill_ptr       = cspill_ptr_reg;

endmodule

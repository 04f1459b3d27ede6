// =============================================================================
// hb_fc_seed.v : collector seeding sequencer
// =============================================================================

module hb_fc_seed #(
    parameter integer                  SPARE_ROWS     = 5,
    parameter integer                  SPARE_COLS     = 5,
    parameter integer                  MEMORIES       = 16,
    parameter integer                  ROW_BITS       = 10,
    parameter integer                  COL_BITS       = 10,
    parameter integer                  MEM_BITS       = 4,
    parameter integer                  STEP_BITS      = 4,
    parameter         [MEMORIES*4-1:0] MEM_SPARE_ROWS = {MEMORIES{4'd5}},
    parameter         [MEMORIES*4-1:0] MEM_SPARE_COLS = {MEMORIES{4'd5}}
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             seed_start,
    input  wire [             MEM_BITS-1:0] seed_memory,
    input  wire [           SPARE_ROWS-1:0] inuse_row_en,
    input  wire [  SPARE_ROWS*ROW_BITS-1:0] inuse_row_addr,
    input  wire [           SPARE_COLS-1:0] inuse_col_en,
    input  wire [  SPARE_COLS*COL_BITS-1:0] inuse_col_addr,
    input  wire [           SPARE_ROWS-1:0] log_row_fail,
    input  wire [           SPARE_ROWS-1:0] log_row_multi,
    input  wire [  SPARE_ROWS*COL_BITS-1:0] log_row_line,
    input  wire [           SPARE_COLS-1:0] log_col_fail,
    input  wire [           SPARE_COLS-1:0] log_col_multi,
    input  wire [  SPARE_COLS*ROW_BITS-1:0] log_col_line,
    input  wire [SPARE_ROWS*SPARE_COLS-1:0] log_cross,
    input  wire                             row_covered,
    input  wire                             row_in_use,
    input  wire                             row_owner,
    input  wire                             col_covered,
    input  wire                             col_in_use,
    input  wire                             col_owner,
    input  wire                             rows_spent,
    input  wire                             cols_spent,
    input  wire                             slot_free,
    output wire                             seeding,
    output wire                             seed_finish,
    output reg  [             ROW_BITS-1:0] next_row,
    output reg  [             COL_BITS-1:0] next_col,
    output reg                              take_row,
    output reg                              take_col,
    output reg                              new_slot,
    output reg  [                      3:0] new_kind,
    output reg                              abort,
    output reg  [                      2:0] reason,
    output reg                              seed_done
);

  // shared codes of every unit, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = SPARE_ROWS + SPARE_COLS;

  localparam integer LAST_SLOT = SLOTS - 1;
  localparam [STEP_BITS-1:0] LAST_STEP = LAST_SLOT[STEP_BITS-1:0];
  localparam [STEP_BITS-1:0] FIRST_COL_STEP = SPARE_ROWS[STEP_BITS-1:0];

  localparam [1:0] PASS_IN_USE = 2'd0;
  localparam [1:0] PASS_ABSENT = 2'd1;
  localparam [1:0] PASS_BAD = 2'd2;
  localparam [1:0] PASS_ONE_LINE = 2'd3;

  integer                 i;
  integer                 j;

  // ---------------------------------------------------------------- sequence
  reg                     active_reg;
  reg     [          1:0] pass_reg;
  reg     [STEP_BITS-1:0] step_reg;
  reg     [          3:0] mem_rows_reg;
  reg     [          3:0] mem_cols_reg;

  wire                    last_step = pass_reg == PASS_ONE_LINE && step_reg == LAST_STEP;
  wire                    finish = active_reg && (last_step || abort);

  reg                     active_next;
  reg     [          1:0] pass_next;
  reg     [STEP_BITS-1:0] step_next;

  always @* begin
    active_next = active_reg && !finish;
    pass_next   = pass_reg;
    step_next   = step_reg;
    if (seed_start) begin
      active_next = 1'b1;
      pass_next   = PASS_IN_USE;
      step_next   = {STEP_BITS{1'b0}};
    end else if (active_reg && step_reg == LAST_STEP) begin
      pass_next = pass_reg + 2'd1;
      step_next = {STEP_BITS{1'b0}};
    end else if (active_reg) begin
      step_next = step_reg + {{(STEP_BITS - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      seed_done  <= 1'b0;
    end else begin
      active_reg <= active_next;
      seed_done  <= finish && !seed_start;
    end
  end

  // pass and step are loaded by the start pulse and read only while active
  always @(posedge clk) begin
    pass_reg <= pass_next;
    step_reg <= step_next;
  end

  // spare counts of the memory, sampled at start
  always @(posedge clk) begin
    if (seed_start) begin
      mem_rows_reg <= MEM_SPARE_ROWS[seed_memory*4+:4];
      mem_cols_reg <= MEM_SPARE_COLS[seed_memory*4+:4];
    end
  end

  assign seeding     = active_reg;
  assign seed_finish = finish;

  // ---------------------------------------------------------- spare status
  reg [SPARE_ROWS-1:0] row_present;
  reg [SPARE_COLS-1:0] col_present;
  reg [SPARE_ROWS-1:0] row_enabled;
  reg [SPARE_COLS-1:0] col_enabled;
  reg [SPARE_ROWS-1:0] row_bad;
  reg [SPARE_COLS-1:0] col_bad;
  reg [SPARE_ROWS-1:0] row_one_line;
  reg [SPARE_COLS-1:0] col_one_line;
  reg                  cross_hit;

  // entries past the memory's own spare counts do not exist, so their
  // enables and log bits are ignored
  always @* begin
    for (i = 0; i < SPARE_ROWS; i = i + 1) begin
      row_present[i] = i < mem_rows_reg;
      row_enabled[i] = row_present[i] && inuse_row_en[i];
    end
    for (j = 0; j < SPARE_COLS; j = j + 1) begin
      col_present[j] = j < mem_cols_reg;
      col_enabled[j] = col_present[j] && inuse_col_en[j];
    end
    for (i = 0; i < SPARE_ROWS; i = i + 1) begin
      cross_hit = 1'b0;
      for (j = 0; j < SPARE_COLS; j = j + 1) begin
        cross_hit = cross_hit || (col_present[j] && log_cross[i*SPARE_COLS+j]);
      end
      row_bad[i] = row_present[i] && (log_row_multi[i] || (cross_hit && !row_enabled[i]));
      row_one_line[i] = row_present[i] && log_row_fail[i] && !row_bad[i];
    end
    for (j = 0; j < SPARE_COLS; j = j + 1) begin
      cross_hit = 1'b0;
      for (i = 0; i < SPARE_ROWS; i = i + 1) begin
        cross_hit = cross_hit || (row_enabled[i] && log_cross[i*SPARE_COLS+j]);
      end
      col_bad[j] = col_present[j] && (log_col_multi[j] || cross_hit);
      col_one_line[j] = col_present[j] && log_col_fail[j] && !col_bad[j];
    end
  end

  // ------------------------------------------------------- spare of the step
  reg is_col;
  reg present;
  reg enabled;
  reg bad;
  reg one_line;

  always @* begin
    is_col   = step_reg >= FIRST_COL_STEP;
    present  = 1'b0;
    enabled  = 1'b0;
    bad      = 1'b0;
    one_line = 1'b0;
    for (i = 0; i < SPARE_ROWS; i = i + 1) begin
      if (step_reg == i[STEP_BITS-1:0]) begin
        present  = row_present[i];
        enabled  = row_enabled[i];
        bad      = row_bad[i];
        one_line = row_one_line[i];
      end
    end
    for (j = 0; j < SPARE_COLS; j = j + 1) begin
      if (step_reg == FIRST_COL_STEP + j[STEP_BITS-1:0]) begin
        present  = col_present[j];
        enabled  = col_enabled[j];
        bad      = col_bad[j];
        one_line = col_one_line[j];
      end
    end
  end

  // ----------------------------------------------- address of the next step
  // The collector registers this address with the held fault word, so the
  // comparators start from flops in seeding as they do for a fault word.
  always @* begin
    next_row = {ROW_BITS{1'b0}};
    next_col = {COL_BITS{1'b0}};
    for (i = 0; i < SPARE_ROWS; i = i + 1) begin
      if (step_next == i[STEP_BITS-1:0]) begin
        next_row = (pass_next == PASS_IN_USE) ? inuse_row_addr[i*ROW_BITS+:ROW_BITS] :
            i[ROW_BITS-1:0];
        next_col = log_row_line[i*COL_BITS+:COL_BITS];
      end
    end
    for (j = 0; j < SPARE_COLS; j = j + 1) begin
      if (step_next == FIRST_COL_STEP + j[STEP_BITS-1:0]) begin
        next_row = log_col_line[j*ROW_BITS+:ROW_BITS];
        next_col = (pass_next == PASS_IN_USE) ? inuse_col_addr[j*COL_BITS+:COL_BITS] :
            j[COL_BITS-1:0];
      end
    end
  end

  // ------------------------------------------------------------ step action
  always @* begin
    take_row = 1'b0;
    take_col = 1'b0;
    new_slot = 1'b0;
    new_kind = is_col ? KIND_NONE_C : KIND_NONE_R;
    abort    = 1'b0;
    reason   = WHY_NONE;
    if (active_reg) begin
      case (pass_reg)
        PASS_IN_USE: begin
          new_slot = enabled;
          new_kind = is_col ? KIND_FUSED_C : KIND_FUSED_R;
        end
        PASS_ABSENT: begin
          new_slot = !present;
        end
        PASS_BAD: begin
          new_slot = bad && !enabled;
          abort    = bad && enabled;
          reason   = bad && enabled ? WHY_BAD_IN_USE : WHY_NONE;
        end
        default: begin
          // spare row i failed in column c: c is compared against the column
          // slots, and symmetrically for a spare column
          if (!one_line) begin
            new_slot = 1'b0;
          end else if (is_col ? (row_covered || row_in_use) : (col_covered || col_in_use)) begin
            new_slot = 1'b0;
          end else if (enabled) begin
            if (is_col ? rows_spent : cols_spent) begin
              abort  = 1'b1;
              reason = WHY_BAD_IN_USE;
            end else if (!(is_col ? row_owner : col_owner) && !slot_free) begin
              abort  = 1'b1;
              reason = WHY_EXHAUSTED;
            end else begin
              take_row = is_col;
              take_col = !is_col;
            end
          end else if (is_col ? row_owner : col_owner) begin
            // giving the spare up still needs a slot of its own
            if ((is_col ? rows_spent : cols_spent) && slot_free) begin
              new_slot = 1'b1;
            end else if (is_col ? rows_spent : cols_spent) begin
              abort  = 1'b1;
              reason = WHY_OVERFLOW;
            end else begin
              take_row = is_col;
              take_col = !is_col;
            end
          end else if (slot_free) begin
            new_slot = 1'b1;
            new_kind = is_col ? KIND_WEAK_C : KIND_WEAK_R;
          end else begin
            abort  = 1'b1;
            reason = WHY_OVERFLOW;
          end
        end
      endcase
    end
  end

endmodule

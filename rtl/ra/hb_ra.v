// =============================================================================
// hb_ra.v : redundancy analyzer, search, walk and result
// =============================================================================

module hb_ra #(
    parameter integer SPARE_ROWS = 5,
    parameter integer SPARE_COLS = 5,
    // verilator lint_off UNUSEDPARAM
    // Common build parameter, the analyzer serves one memory at a time.
    parameter integer MEMORIES   = 16,
    // verilator lint_on UNUSEDPARAM
    parameter integer ROW_BITS   = 10,
    parameter integer COL_BITS   = 10
) (
    input wire clk,
    input wire rst_n,

    // control
    input  wire                  ra_start,
    input  wire                  ra_abort,
    output wire                  ra_done,
    output wire                  ra_repairable,
    output wire                  ra_has_new,
    output wire [SPARE_ROWS-1:0] ra_unusable_row,
    output wire [SPARE_COLS-1:0] ra_unusable_col,

    // collector state
    input wire [                            (SPARE_ROWS+SPARE_COLS)*4-1:0] slot_kind,
    input wire [                     (SPARE_ROWS+SPARE_COLS)*ROW_BITS-1:0] slot_row,
    input wire [                     (SPARE_ROWS+SPARE_COLS)*COL_BITS-1:0] slot_col,
    input wire [                              (SPARE_ROWS+SPARE_COLS)-1:0] rspill_valid,
    input wire [                     (SPARE_ROWS+SPARE_COLS)*COL_BITS-1:0] rspill_col,
    input wire [                              (SPARE_ROWS+SPARE_COLS)-1:0] rspill_ptr_valid,
    input wire [(SPARE_ROWS+SPARE_COLS)*$clog2(SPARE_ROWS+SPARE_COLS)-1:0] rspill_ptr,
    input wire [                              (SPARE_ROWS+SPARE_COLS)-1:0] cspill_valid,
    input wire [                     (SPARE_ROWS+SPARE_COLS)*ROW_BITS-1:0] cspill_row,
    input wire [                              (SPARE_ROWS+SPARE_COLS)-1:0] cspill_ptr_valid,
    input wire [(SPARE_ROWS+SPARE_COLS)*$clog2(SPARE_ROWS+SPARE_COLS)-1:0] cspill_ptr,

    // result stream
    output wire                                                     m_res_valid,
    input  wire                                                     m_res_ready,
    output wire                                                     m_res_row,
    output wire [((ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS)-1:0] m_res_addr,
    output wire                                                     m_res_last
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SLOTS = SPARE_ROWS + SPARE_COLS;
  localparam integer SLOT_BITS = $clog2(SLOTS);
  localparam integer LINE_BITS = (ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS;
  localparam integer SPILLS = 2 * SLOTS;
  // NONE and WEAK slots hold a spare entry index in their address field
  localparam integer ENTRY_BITS = (SPARE_ROWS > SPARE_COLS) ? $clog2(SPARE_ROWS) :
      (SPARE_COLS > 1) ? $clog2(SPARE_COLS) : 1;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_SEARCH = 2'd1;
  localparam [1:0] STATE_WALK = 2'd2;
  localparam [1:0] STATE_RESULT = 2'd3;

  // ------------------------------------------------------------ helpers
  // Lowest set bit through a log-depth prefix OR rather than an increment,
  // to keep the carry chain out of the walk and stream loops.
  function automatic [SLOTS-1:0] lowest_slot;
    input [SLOTS-1:0] mask;
    reg [SLOTS-1:0] below;
    integer span;
    begin
      below = mask << 1;
      for (span = 1; span < SLOTS; span = span * 2) begin
        below = below | (below << span);
      end
      lowest_slot = mask & ~below;
    end
  endfunction

  function automatic [SPILLS-1:0] lowest_spill;
    input [SPILLS-1:0] mask;
    reg [SPILLS-1:0] below;
    integer span;
    begin
      below = mask << 1;
      for (span = 1; span < SPILLS; span = span * 2) begin
        below = below | (below << span);
      end
      lowest_spill = mask & ~below;
    end
  endfunction

  function [LINE_BITS-1:0] widen_row;
    input [ROW_BITS-1:0] row;
    begin
      widen_row = {LINE_BITS{1'b0}};
      widen_row[ROW_BITS-1:0] = row;
    end
  endfunction

  function [LINE_BITS-1:0] widen_col;
    input [COL_BITS-1:0] col;
    begin
      widen_col = {LINE_BITS{1'b0}};
      widen_col[COL_BITS-1:0] = col;
    end
  endfunction

  // ------------------------------------------------------------ state
  reg  [      1:0] state_reg;
  reg  [      1:0] state_next;
  reg              feed_reg;
  reg              feed_next;
  reg  [SLOTS-1:0] winner_reg;
  reg  [SLOTS-1:0] winner_next;

  wire             busy = (state_reg != STATE_IDLE);
  wire             abort_now = ra_abort && (busy || ra_start);
  wire             start_now = ra_start && !busy && !ra_abort;

  // ------------------------------------------------------------ search
  wire [SLOTS-1:0] comb;
  wire             comb_last;
  wire             feeding = start_now || (feed_reg && !abort_now);

  wire             verdict_valid;
  wire             verdict_last;
  wire             verdict_feasible;
  wire [SLOTS-1:0] verdict_comb;
  wire [SPILLS-1:0] verdict_row_line;
  wire [SPILLS-1:0] verdict_col_line;

  wire             searching = (state_reg == STATE_SEARCH) && !abort_now;
  wire             found = searching && verdict_valid && verdict_feasible;
  wire             exhausted = searching && verdict_valid && !verdict_feasible && verdict_last;

  hb_ra_comb #(
      .SLOTS(SLOTS),
      .ONES (SPARE_ROWS)
  ) u_comb (
      .clk         (clk),
      .rst_n       (rst_n),
      .comb_advance(feeding && !found),
      .comb        (comb),
      .comb_last   (comb_last)
  );

  hb_ra_eval #(
      .SLOTS    (SLOTS),
      .SLOT_BITS(SLOT_BITS),
      .ROWS     (SPARE_ROWS),
      .COLS     (SPARE_COLS),
      .ROW_BITS (ROW_BITS),
      .COL_BITS (COL_BITS)
  ) u_eval (
      .clk             (clk),
      .rst_n           (rst_n),
      .eval_start      (start_now),
      .eval_valid      (feeding),
      .eval_last       (comb_last),
      .eval_comb       (comb),
      .eval_flush      (found || abort_now),
      .slot_kind       (slot_kind),
      .rspill_valid    (rspill_valid),
      .rspill_col      (rspill_col),
      .rspill_ptr_valid(rspill_ptr_valid),
      .rspill_ptr      (rspill_ptr),
      .cspill_valid    (cspill_valid),
      .cspill_row      (cspill_row),
      .cspill_ptr_valid(cspill_ptr_valid),
      .cspill_ptr      (cspill_ptr),
      .result_valid    (verdict_valid),
      .result_last     (verdict_last),
      .result_feasible (verdict_feasible),
      .result_comb     (verdict_comb),
      .result_row_line (verdict_row_line),
      .result_col_line (verdict_col_line)
  );

  // ------------------------------------------------------------ walk
  // The winning assignment's steps name every spill that takes a line and
  // its kind, so the walk takes one line per cycle in spill order and never
  // visits a skipped spill. Spill k < SLOTS is the row spill of slot k, the
  // others are column spills.
  reg  [   SPILLS-1:0] row_line_reg;
  reg  [   SPILLS-1:0] row_line_next;
  reg  [   SPILLS-1:0] col_line_reg;
  reg  [   SPILLS-1:0] col_line_next;

  reg  [   SPILLS-1:0] pick;
  reg                  pick_row_line;
  reg  [ ROW_BITS-1:0] pick_row;
  reg  [ COL_BITS-1:0] pick_col;
  integer              pick_slot;
  integer              final_slot;
  integer              table_slot;
  integer              head_slot;

  reg  [    SLOTS-1:0] line_valid_reg;
  reg  [    SLOTS-1:0] line_valid_next;
  reg  [SLOTS*LINE_BITS-1:0] line_addr_reg;
  reg  [SLOTS*LINE_BITS-1:0] line_addr_next;

  reg  [    SLOTS-1:0] empty;
  reg  [    SLOTS-1:0] free_row;
  reg  [    SLOTS-1:0] free_col;
  reg  [    SLOTS-1:0] take;
  reg  [LINE_BITS-1:0] take_addr;
  wire                 walking = (state_reg == STATE_WALK) && !abort_now;
  wire                 walk_end = ~|((row_line_reg | col_line_reg) & ~pick);

  always @* begin
    pick = lowest_spill(row_line_reg | col_line_reg);
    pick_row_line = |(pick & row_line_reg);

    // a row spill takes its row or its column, a column spill likewise
    pick_row = {ROW_BITS{1'b0}};
    pick_col = {COL_BITS{1'b0}};
    for (pick_slot = 0; pick_slot < SLOTS; pick_slot = pick_slot + 1) begin
      empty[pick_slot] = (slot_kind[pick_slot*HB_KIND_BITS+:HB_KIND_BITS] == KIND_EMPTY);
      pick_row = pick_row
               | (slot_row[pick_slot*ROW_BITS+:ROW_BITS] & {ROW_BITS{pick[pick_slot]}})
               | (cspill_row[pick_slot*ROW_BITS+:ROW_BITS] & {ROW_BITS{pick[SLOTS+pick_slot]}});
      pick_col = pick_col
               | (rspill_col[pick_slot*COL_BITS+:COL_BITS] & {COL_BITS{pick[pick_slot]}})
               | (slot_col[pick_slot*COL_BITS+:COL_BITS] & {COL_BITS{pick[SLOTS+pick_slot]}});
    end

    // the lowest free slot of the kind takes the line
    free_row = empty & winner_reg & ~line_valid_reg;
    free_col = empty & ~winner_reg & ~line_valid_reg;
    if (pick_row_line) begin
      take      = lowest_slot(free_row);
      take_addr = widen_row(pick_row);
    end else begin
      take      = lowest_slot(free_col);
      take_addr = widen_col(pick_col);
    end
    if (!walking) begin
      take = {SLOTS{1'b0}};
    end

    if (found) begin
      row_line_next = verdict_row_line;
      col_line_next = verdict_col_line;
    end else begin
      row_line_next = row_line_reg & ~pick;
      col_line_next = col_line_reg & ~pick;
    end
  end

  // loaded when the search finds its assignment, read only in the walk
  always @(posedge clk) begin
    row_line_reg <= row_line_next;
    col_line_reg <= col_line_next;
  end

  // ------------------------------------------------------------ final lines
  reg     [       SLOTS-1:0] final_valid;
  reg     [  SPARE_ROWS-1:0] unusable_row;
  reg     [  SPARE_COLS-1:0] unusable_col;
  reg     [HB_KIND_BITS-1:0] kind;
  integer                    entry;

  always @* begin
    unusable_row = {SPARE_ROWS{1'b0}};
    unusable_col = {SPARE_COLS{1'b0}};
    for (final_slot = 0; final_slot < SLOTS; final_slot = final_slot + 1) begin
      kind = slot_kind[final_slot*HB_KIND_BITS+:HB_KIND_BITS];
      case (kind)
        KIND_PIVOT, KIND_PIVOT_R, KIND_PIVOT_C, KIND_LINE_R, KIND_LINE_C: begin
          final_valid[final_slot] = 1'b1;
        end
        KIND_WEAK_R: final_valid[final_slot] = !winner_reg[final_slot];
        KIND_WEAK_C: final_valid[final_slot] = winner_reg[final_slot];
        KIND_EMPTY:  final_valid[final_slot] = line_valid_reg[final_slot];
        default:     final_valid[final_slot] = 1'b0;
      endcase

      for (entry = 0; entry < SPARE_ROWS; entry = entry + 1) begin
        unusable_row[entry] = unusable_row[entry]
                            | ((slot_row[final_slot*ROW_BITS+:ENTRY_BITS] == entry[ENTRY_BITS-1:0])
                               && (kind == KIND_NONE_R
                                   || (kind == KIND_WEAK_R && winner_reg[final_slot])));
      end
      for (entry = 0; entry < SPARE_COLS; entry = entry + 1) begin
        unusable_col[entry] = unusable_col[entry]
                            | ((slot_col[final_slot*COL_BITS+:ENTRY_BITS] == entry[ENTRY_BITS-1:0])
                               && (kind == KIND_NONE_C
                                   || (kind == KIND_WEAK_C && !winner_reg[final_slot])));
      end
    end
  end

  // ------------------------------------------------------------ line table
  // A slot that is not EMPTY gets its final line as soon as the assignment
  // is found, and an EMPTY slot the line the walk gives it, so the table
  // already holds every final address when the result is published.
  always @* begin
    line_valid_next = line_valid_reg;
    line_addr_next  = line_addr_reg;
    if (start_now) begin
      line_valid_next = {SLOTS{1'b0}};
    end else if (found) begin
      line_valid_next = {SLOTS{1'b0}};
      for (table_slot = 0; table_slot < SLOTS; table_slot = table_slot + 1) begin
        if (!empty[table_slot]) begin
          line_addr_next[table_slot*LINE_BITS+:LINE_BITS] = verdict_comb[table_slot] ?
              widen_row(slot_row[table_slot*ROW_BITS+:ROW_BITS]) :
              widen_col(slot_col[table_slot*COL_BITS+:COL_BITS]);
        end
      end
    end else if (state_reg == STATE_RESULT && !abort_now) begin
      line_valid_next = final_valid;
    end else begin
      line_valid_next = line_valid_reg | take;
      for (table_slot = 0; table_slot < SLOTS; table_slot = table_slot + 1) begin
        if (take[table_slot]) begin
          line_addr_next[table_slot*LINE_BITS+:LINE_BITS] = take_addr;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg <= {SLOTS{1'b0}};
    end else begin
      line_valid_reg <= line_valid_next;
    end
  end

  always @(posedge clk) begin
    line_addr_reg <= line_addr_next;
  end

  // ------------------------------------------------------------ control
  always @* begin
    state_next  = state_reg;
    feed_next   = feed_reg;
    winner_next = winner_reg;

    if (abort_now) begin
      state_next = STATE_IDLE;
      feed_next  = 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start_now) begin
            state_next = STATE_SEARCH;
            feed_next  = !comb_last;
          end
        end
        STATE_SEARCH: begin
          if (feed_reg && comb_last) begin
            feed_next = 1'b0;
          end
          if (found) begin
            feed_next   = 1'b0;
            winner_next = verdict_comb;
            if (|{verdict_col_line, verdict_row_line}) begin
              state_next = STATE_WALK;
            end else begin
              state_next = STATE_RESULT;
            end
          end else if (exhausted) begin
            state_next = STATE_IDLE;
          end
        end
        STATE_WALK: begin
          if (walk_end) begin
            state_next = STATE_RESULT;
          end
        end
        default: begin
          state_next = STATE_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      feed_reg  <= 1'b0;
    end else begin
      state_reg <= state_next;
      feed_reg  <= feed_next;
    end
  end

  always @(posedge clk) begin
    winner_reg <= winner_next;
  end

  // ------------------------------------------------------------ result
  reg                   done_reg;
  reg                   repairable_reg;
  reg                   has_new_reg;
  reg  [SPARE_ROWS-1:0] unusable_row_reg;
  reg  [SPARE_COLS-1:0] unusable_col_reg;

  wire                  publish = (state_reg == STATE_RESULT) && !abort_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg       <= 1'b0;
      repairable_reg <= 1'b0;
      has_new_reg    <= 1'b0;
    end else begin
      done_reg <= publish || exhausted || abort_now;
      if (publish) begin
        repairable_reg <= 1'b1;
        has_new_reg    <= |final_valid;
      end else if (exhausted || abort_now || start_now) begin
        repairable_reg <= 1'b0;
        has_new_reg    <= 1'b0;
      end
    end
  end

  // entries are read only after ra_done
  always @(posedge clk) begin
    if (publish) begin
      unusable_row_reg <= unusable_row;
      unusable_col_reg <= unusable_col;
    end else if (exhausted || abort_now || start_now) begin
      unusable_row_reg <= {SPARE_ROWS{1'b0}};
      unusable_col_reg <= {SPARE_COLS{1'b0}};
    end
  end

  // ------------------------------------------------------------ result stream
  // Lines leave in slot order. The first one is loaded in the publish cycle,
  // later ones from the table as each beat is taken.
  reg                        stream_valid_reg;
  reg                        stream_row_reg;
  reg  [      LINE_BITS-1:0] stream_addr_reg;
  reg                        stream_last_reg;
  reg  [          SLOTS-1:0] queue_reg;

  reg  [          SLOTS-1:0] queue_source;
  reg                        load;
  reg  [          SLOTS-1:0] head;
  reg  [      LINE_BITS-1:0] head_addr;
  wire                       taken = stream_valid_reg && m_res_ready;

  always @* begin
    if (publish) begin
      queue_source = final_valid;
      load         = 1'b1;
    end else begin
      queue_source = queue_reg;
      load         = taken;
    end
    head = lowest_slot(queue_source);
    head_addr = {LINE_BITS{1'b0}};
    for (head_slot = 0; head_slot < SLOTS; head_slot = head_slot + 1) begin
      head_addr = head_addr
                | (line_addr_reg[head_slot*LINE_BITS+:LINE_BITS] & {LINE_BITS{head[head_slot]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start_now || abort_now) begin
      stream_valid_reg <= 1'b0;
    end else if (load) begin
      stream_valid_reg <= |queue_source;
    end
  end

  // beat payload and queue, read only while the stream is valid
  always @(posedge clk) begin
    if (load) begin
      stream_row_reg  <= |(head & winner_reg);
      stream_addr_reg <= head_addr;
      stream_last_reg <= ~|(queue_source & ~head);
      queue_reg       <= queue_source & ~head;
    end
  end

  // ------------------------------------------------------------ outputs
  assign ra_done         = done_reg;
  assign ra_repairable   = repairable_reg;
  assign ra_has_new      = has_new_reg;
  assign ra_unusable_row = unusable_row_reg;
  assign ra_unusable_col = unusable_col_reg;

  assign m_res_valid     = stream_valid_reg;
  assign m_res_row       = stream_row_reg;
  assign m_res_addr      = stream_addr_reg;
  assign m_res_last      = stream_last_reg;

endmodule

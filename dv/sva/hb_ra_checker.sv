// =============================================================================
// hb_ra_checker.sv : redundancy analyzer port assertions
// =============================================================================

module hb_ra_checker #(
    parameter integer SPARE_ROWS = 5,
    parameter integer SPARE_COLS = 5,
    // verilator lint_off UNUSEDPARAM
    // Common build parameter, passed by the bind like every other one.
    parameter integer MEMORIES   = 16,
    // verilator lint_on UNUSEDPARAM
    parameter integer ROW_BITS   = 10,
    parameter integer COL_BITS   = 10
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic                                                             ra_start,
    input logic                                                             ra_abort,
    input logic                                                             ra_done,
    input logic                                                             ra_repairable,
    input logic                                                             ra_has_new,
    input logic [                                           SPARE_ROWS-1:0] ra_unusable_row,
    input logic [                                           SPARE_COLS-1:0] ra_unusable_col,
    input logic [                            (SPARE_ROWS+SPARE_COLS)*4-1:0] slot_kind,
    input logic [                     (SPARE_ROWS+SPARE_COLS)*ROW_BITS-1:0] slot_row,
    input logic [                     (SPARE_ROWS+SPARE_COLS)*COL_BITS-1:0] slot_col,
    input logic [                              (SPARE_ROWS+SPARE_COLS)-1:0] rspill_valid,
    input logic [                     (SPARE_ROWS+SPARE_COLS)*COL_BITS-1:0] rspill_col,
    input logic [                              (SPARE_ROWS+SPARE_COLS)-1:0] rspill_ptr_valid,
    input logic [(SPARE_ROWS+SPARE_COLS)*$clog2(SPARE_ROWS+SPARE_COLS)-1:0] rspill_ptr,
    input logic [                              (SPARE_ROWS+SPARE_COLS)-1:0] cspill_valid,
    input logic [                     (SPARE_ROWS+SPARE_COLS)*ROW_BITS-1:0] cspill_row,
    input logic [                              (SPARE_ROWS+SPARE_COLS)-1:0] cspill_ptr_valid,
    input logic [(SPARE_ROWS+SPARE_COLS)*$clog2(SPARE_ROWS+SPARE_COLS)-1:0] cspill_ptr,
    input logic                                                             m_res_valid,
    input logic                                                             m_res_ready,
    input logic                                                             m_res_row,
    input logic [        ((ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS)-1:0] m_res_addr,
    input logic                                                             m_res_last,
    // search pipeline and walk
    input logic [                                                      1:0] state_reg,
    input logic                                                             found,
    input logic [                                                 SLOTS-1:0] verdict_comb,
    input logic [                                               2*SLOTS-1:0] verdict_row_line,
    input logic [                                               2*SLOTS-1:0] verdict_col_line,
    input logic                                                             walking,
    input logic [                                                 SLOTS-1:0] take,
    input logic                                                             pick_row_line,
    input logic [                                                 SLOTS-1:0] free_row,
    input logic [                                                 SLOTS-1:0] free_col,
    input logic [                                               2*SLOTS-1:0] row_line_reg,
    input logic [                                               2*SLOTS-1:0] col_line_reg,
    input logic [                              SLOTS*(SLOTS-1)/2-1:0] row_same,
    input logic [                              SLOTS*(SLOTS-1)/2-1:0] col_same
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int SLOTS = SPARE_ROWS + SPARE_COLS;
  localparam int SLOT_BITS = $clog2(SLOTS);

  function automatic int choose(input int n, input int k);
    int result = 1;
    for (int i = 1; i <= k; i++) result = result * (n - k + i) / i;
    return result;
  endfunction

  // Cycles from ra_start to ra_done. The spec allows C + 3 for the search,
  // Sr + Sc for the walk and one for the result. A search without a feasible
  // assignment evaluates all C assignments and answers at C + 3.
  localparam int ASSIGNMENTS = choose(SLOTS, SPARE_ROWS);
  localparam int BUDGET = ASSIGNMENTS + 3 + SLOTS + 1;
  localparam int EXHAUSTED = ASSIGNMENTS + 3;

  // ------------------------------------------------------------ run tracking
  logic        running_q;
  logic        aborted_q;
  int unsigned elapsed_q;
  int unsigned beats_q;

  wire         stop = ra_abort && (running_q || ra_start);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      aborted_q <= 1'b0;
      elapsed_q <= 0;
      beats_q   <= 0;
    end else begin
      if (ra_start && !running_q) begin
        running_q <= 1'b1;
        aborted_q <= ra_abort;
        elapsed_q <= 1;
        beats_q   <= 0;
      end else if (running_q) begin
        elapsed_q <= elapsed_q + 1;
        if (ra_abort) aborted_q <= 1'b1;
      end
      if (ra_done) running_q <= 1'b0;
      if (m_res_valid && m_res_ready) beats_q <= beats_q + 1;
    end
  end

  // ------------------------------------------------------------ handshake
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ra_start |-> !running_q || ra_done);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ra_done |=> !ra_done);

  a_done_follows_start :
  assert property (@(posedge clk) disable iff (!rst_n) ra_done |-> running_q);

  a_abort_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop && !ra_done |=> ra_done && !ra_repairable && !ra_has_new);

  // ------------------------------------------------------------ latency
  a_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> elapsed_q <= BUDGET);

  a_exhaustive_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      ra_done && !ra_repairable && !aborted_q |-> elapsed_q == EXHAUSTED);

  // ------------------------------------------------------------ collector held
  a_state_held :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && !ra_start |-> $stable(
      slot_kind
  ) && $stable(
      slot_row
  ) && $stable(
      slot_col
  ) && $stable(
      rspill_valid
  ) && $stable(
      rspill_col
  ) && $stable(
      rspill_ptr_valid
  ) && $stable(
      rspill_ptr
  ) && $stable(
      cspill_valid
  ) && $stable(
      cspill_row
  ) && $stable(
      cspill_ptr_valid
  ) && $stable(
      cspill_ptr
  ));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_kind_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_q |-> slot_kind[slot*HB_KIND_BITS+:HB_KIND_BITS] <= KIND_WEAK_C);

    a_row_pointer_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_q && rspill_valid[slot] && rspill_ptr_valid[slot]
        |-> int'(rspill_ptr[slot*SLOT_BITS+:SLOT_BITS]) < SLOTS);

    a_col_pointer_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_q && cspill_valid[slot] && cspill_ptr_valid[slot]
        |-> int'(cspill_ptr[slot*SLOT_BITS+:SLOT_BITS]) < SLOTS);
  end

  // ------------------------------------------------------------ search pipeline
  // The pair compares are held from the cycle after the start (row spills)
  // and from two cycles after it (column spills) for the rest of the search.
  logic [SLOTS*(SLOTS-1)/2-1:0] row_same_held;
  logic [SLOTS*(SLOTS-1)/2-1:0] col_same_held;
  logic [SLOTS-1:0]             empty_slots;
  int                           pair;

  always_comb begin
    pair = 0;
    for (int i = 1; i < SLOTS; i++) begin
      for (int k = 0; k < i; k++) begin
        row_same_held[pair] = rspill_col[i*COL_BITS+:COL_BITS] == rspill_col[k*COL_BITS+:COL_BITS];
        col_same_held[pair] = cspill_row[i*ROW_BITS+:ROW_BITS] == cspill_row[k*ROW_BITS+:ROW_BITS];
        pair++;
      end
    end
    for (int k = 0; k < SLOTS; k++) begin
      empty_slots[k] = slot_kind[k*HB_KIND_BITS+:HB_KIND_BITS] == KIND_EMPTY;
    end
  end

  a_row_pairs_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q && !aborted_q && !ra_start && elapsed_q >= 1 |-> row_same == row_same_held);

  a_col_pairs_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q && !aborted_q && !ra_start && elapsed_q >= 2 |-> col_same == col_same_held);

  // The steps of the winning assignment name each spill at most once, only
  // valid spills, and never more lines of a kind than it has free.
  a_lines_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      found |-> (verdict_row_line & verdict_col_line) == '0);

  a_lines_on_spills :
  assert property (@(posedge clk) disable iff (!rst_n)
      found |-> ((verdict_row_line | verdict_col_line) & ~{cspill_valid, rspill_valid}) == '0);

  a_rows_within_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      found |-> $countones(verdict_row_line) <= $countones(empty_slots & verdict_comb));

  a_cols_within_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      found |-> $countones(verdict_col_line) <= $countones(empty_slots & ~verdict_comb));

  // The walk takes one line in each of its cycles, from a free slot of the
  // kind, and ends when the lines of the steps are taken.
  a_walk_takes_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking |-> $onehot(take) && (row_line_reg | col_line_reg) != '0);

  a_walk_kind_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking |-> (pick_row_line ? (take & ~free_row) : (take & ~free_col)) == '0);

  a_walk_no_extra_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      !walking |-> take == '0);

  int unsigned walk_cycles_q;
  int unsigned walk_lines_q;

  always_ff @(posedge clk) begin
    if (found) begin
      walk_cycles_q <= 0;
      walk_lines_q  <= $countones(verdict_row_line | verdict_col_line);
    end else if (walking) begin
      walk_cycles_q <= walk_cycles_q + 1;
    end
  end

  a_walk_lines_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking |-> walk_cycles_q < walk_lines_q);

  a_walk_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_reg == 2'd3 && !ra_abort |-> walk_cycles_q == walk_lines_q &&
      (row_line_reg | col_line_reg) == '0);

  // NONE and WEAK slots hold an entry index, which the result decodes from
  // the low bits only
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_entry
    a_row_entry_index :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_q && (slot_kind[slot*HB_KIND_BITS+:HB_KIND_BITS] == KIND_NONE_R ||
                      slot_kind[slot*HB_KIND_BITS+:HB_KIND_BITS] == KIND_WEAK_R)
        |-> int'(slot_row[slot*ROW_BITS+:ROW_BITS]) < SPARE_ROWS);

    a_col_entry_index :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_q && (slot_kind[slot*HB_KIND_BITS+:HB_KIND_BITS] == KIND_NONE_C ||
                      slot_kind[slot*HB_KIND_BITS+:HB_KIND_BITS] == KIND_WEAK_C)
        |-> int'(slot_col[slot*COL_BITS+:COL_BITS]) < SPARE_COLS);
  end

  // ------------------------------------------------------------ result
  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !running_q && !ra_start && !ra_done |=> $stable(
      ra_repairable
  ) && $stable(
      ra_has_new
  ) && $stable(
      ra_unusable_row
  ) && $stable(
      ra_unusable_col
  ));

  a_new_needs_repair :
  assert property (@(posedge clk) disable iff (!rst_n) ra_has_new |-> ra_repairable);

  a_stream_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_res_valid |-> (!running_q || ra_done) && ra_repairable && ra_has_new);

  a_stream_offered :
  assert property (@(posedge clk) disable iff (!rst_n) ra_done && ra_has_new |-> m_res_valid);

  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_res_valid && !m_res_ready && !ra_start |=> m_res_valid && $stable(
      m_res_row
  ) && $stable(
      m_res_addr
  ) && $stable(
      m_res_last
  ));

  a_stream_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_res_valid && m_res_ready && m_res_last |=> !m_res_valid);

  a_stream_length :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_valid |-> beats_q < SLOTS);

endmodule

bind hb_ra hb_ra_checker #(
    .SPARE_ROWS(SPARE_ROWS),
    .SPARE_COLS(SPARE_COLS),
    .MEMORIES  (MEMORIES),
    .ROW_BITS  (ROW_BITS),
    .COL_BITS  (COL_BITS)
) u_hb_ra_checker (
    .row_same(u_eval.row_same_reg),
    .col_same(u_eval.col_same_reg),
    .*
);

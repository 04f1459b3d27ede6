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
    input logic                                                             m_res_last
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

  // Cycles from ra_start to ra_done. The spec allows C + 2 for the search,
  // Sr + Sc for the walk and one for the result. A search without a feasible
  // assignment evaluates all C assignments and answers at C + 2.
  localparam int ASSIGNMENTS = choose(SLOTS, SPARE_ROWS);
  localparam int BUDGET = ASSIGNMENTS + 2 + SLOTS + 1;
  localparam int EXHAUSTED = ASSIGNMENTS + 2;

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
) u_hb_ra_checker (.*);

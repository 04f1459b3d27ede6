// =============================================================================
// hb_bist_checker.sv : march sequencer port assertions
// =============================================================================

module hb_bist_checker #(
    parameter integer                   SPARE_ROWS     = 5,
    parameter integer                   SPARE_COLS     = 5,
    parameter integer                   MEMORIES       = 16,
    parameter integer                   ROW_BITS       = 10,
    parameter         [MEMORIES*16-1:0] MEM_ROWS       = {MEMORIES{16'd1024}},
    parameter         [ MEMORIES*4-1:0] MEM_MUX_LOG2   = {MEMORIES{4'd4}},
    parameter         [ MEMORIES*8-1:0] MEM_WIDTH      = {MEMORIES{8'd64}},
    parameter         [ MEMORIES*4-1:0] MEM_SPARE_ROWS = {MEMORIES{4'd5}},
    parameter         [ MEMORIES*4-1:0] MEM_SPARE_COLS = {MEMORIES{4'd5}}
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               bist_start,
    input logic                                               bist_array,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] bist_memory,
    // The address order is checked against the testbench model only.
    // verilator lint_off UNUSEDSIGNAL
    input logic                                               bist_order,
    // verilator lint_on UNUSEDSIGNAL
    input logic [                                        1:0] bist_background,
    input logic [                                  16*16-1:0] bist_mcode,
    input logic                                               bist_abort,
    input logic                                               bist_done,
    input logic                                               bist_last_issue,
    input logic                                               m_op_valid,
    input logic                                               m_op_stall,
    input logic                                               m_op_write,
    input logic                                               m_op_invert,
    input logic [                               ROW_BITS-1:0] m_op_row,
    input logic [                                        3:0] m_op_mux,
    input logic                                               m_op_spare_row,
    input logic                                               m_op_spare_col,
    input logic [                                        1:0] m_op_phase,
    input logic [                                        1:0] m_op_background,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] m_op_memory,
    input logic                                               m_op_last
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;

  // ------------------------------------------------------------------ geometry
  function automatic int unsigned rows_of(input logic [MEM_BITS-1:0] memory);
    return 32'(MEM_ROWS[16*memory+:16]);
  endfunction

  function automatic int unsigned mux_of(input logic [MEM_BITS-1:0] memory);
    return 32'(1) << MEM_MUX_LOG2[4*memory+:4];
  endfunction

  function automatic int unsigned spare_rows_of(input logic [MEM_BITS-1:0] memory);
    return 32'(MEM_SPARE_ROWS[4*memory+:4]);
  endfunction

  function automatic int unsigned spare_cols_of(input logic [MEM_BITS-1:0] memory);
    return 32'(MEM_SPARE_COLS[4*memory+:4]);
  endfunction

  function automatic int unsigned phase_addresses(input logic [1:0] phase,
                                                  input logic [MEM_BITS-1:0] memory);
    case (phase)
      PHASE_SPARE_ROW: return spare_rows_of(memory) * mux_of(memory);
      PHASE_SPARE_COL: return rows_of(memory) + spare_rows_of(memory);
      default:         return rows_of(memory) * mux_of(memory);
    endcase
  endfunction

  // operations per address of the whole program
  function automatic int unsigned program_ops(input logic [16*16-1:0] mcode);
    int unsigned total = 0;
    for (int e = 0; e < 16; e++) begin
      int unsigned count = 32'(mcode[16*e+MC_COUNT_LSB+:3]);
      if (count == 0) break;
      total += (count == 7) ? 6 : count;
    end
    return total;
  endfunction

  // ---------------------------------------------------------- build parameters
  initial begin
    for (int m = 0; m < MEMORIES; m++) begin
      a_rows : assert (MEM_ROWS[16*m+:16] >= 1 && 32'(MEM_ROWS[16*m+:16]) <= (1 << ROW_BITS));
      a_mux : assert (MEM_MUX_LOG2[4*m+:4] >= 1 && MEM_MUX_LOG2[4*m+:4] <= 4);
      a_width : assert (MEM_WIDTH[8*m+:8] >= 1);
      a_spare_rows : assert (32'(MEM_SPARE_ROWS[4*m+:4]) <= SPARE_ROWS);
      a_spare_cols : assert (32'(MEM_SPARE_COLS[4*m+:4]) <= SPARE_COLS);
    end
  end

  // ---------------------------------------------------------- session tracking
  logic array_q;
  logic [MEM_BITS-1:0] memory_q;
  logic [1:0] background_q;
  logic running_q;
  logic aborted_q;
  logic [2:0] seen_q;
  logic [2:0] closed_q;
  logic [31:0] phase_ops_q;

  wire transfer = m_op_valid && !m_op_stall;
  wire abort_taken = bist_abort && ((running_q && !bist_done) || bist_start);
  wire more_phases = (m_op_phase == PHASE_SPARE_ROW) && (spare_cols_of(m_op_memory) != 0);
  wire [2:0] phase_bit = 3'b001 << m_op_phase;
  wire [31:0] phase_length = phase_addresses(m_op_phase, m_op_memory) * program_ops(bist_mcode);
  wire [31:0] row_limit = m_op_spare_row ? spare_rows_of(m_op_memory) : rows_of(m_op_memory);
  wire [31:0] mux_limit = mux_of(m_op_memory);
  wire [ROW_BITS+MEM_BITS+12:0] operation = {
    m_op_write,
    m_op_invert,
    m_op_row,
    m_op_mux,
    m_op_spare_row,
    m_op_spare_col,
    m_op_phase,
    m_op_background,
    m_op_memory,
    m_op_last
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      array_q      <= 1'b0;
      memory_q     <= '0;
      background_q <= BG_SOLID;
      running_q    <= 1'b0;
      aborted_q    <= 1'b0;
      seen_q       <= 3'b000;
      closed_q     <= 3'b000;
      phase_ops_q  <= 32'd0;
    end else if (bist_start && (!running_q || bist_done)) begin
      array_q      <= bist_array;
      memory_q     <= bist_memory;
      background_q <= bist_background;
      running_q    <= 1'b1;
      aborted_q    <= 1'b0;
      seen_q       <= 3'b000;
      closed_q     <= 3'b000;
      phase_ops_q  <= 32'd0;
    end else begin
      if (bist_done) running_q <= 1'b0;
      if (abort_taken) aborted_q <= 1'b1;
      if (transfer) seen_q <= seen_q | phase_bit;
      if (transfer && m_op_last) closed_q <= closed_q | phase_bit;
      if (transfer) phase_ops_q <= m_op_last ? 32'd0 : phase_ops_q + 32'd1;
    end
  end

  // ------------------------------------------------------------ start and done
  a_start_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bist_start |-> !running_q || bist_done);

  a_no_op_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !running_q |-> !m_op_valid);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bist_done |=> !bist_done);

  a_done_in_session :
  assert property (@(posedge clk) disable iff (!rst_n) bist_done |-> running_q && !m_op_valid);

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer && m_op_last && !more_phases |=> bist_done);

  a_abort_stops :
  assert property (@(posedge clk) disable iff (!rst_n) abort_taken |=> !m_op_valid && bist_done);

  // ---------------------------------------------------------- operation stream
  a_hold_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op_valid && m_op_stall && !bist_abort |=> m_op_valid && $stable(
      operation
  ));

  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer && !m_op_last && !bist_abort |=> m_op_valid);

  a_spare_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer && m_op_last && more_phases && !bist_abort |=>
      m_op_valid && m_op_phase == PHASE_SPARE_COL);

  // The pulse is cleared by a reset, even when the last operation was still
  // offered in the reset cycle.
  a_last_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      bist_last_issue == $past(rst_n && transfer && m_op_last && m_op_phase == PHASE_ARRAY));

  a_session_fields :
  assert property (@(posedge clk) disable iff (!rst_n) m_op_valid |->
      m_op_memory == memory_q && m_op_background == background_q &&
      (m_op_phase == PHASE_ARRAY) == array_q);

  // ----------------------------------------------------------------- addresses
  a_phase_access :
  assert property (@(posedge clk) disable iff (!rst_n) m_op_valid |->
      (m_op_phase == PHASE_SPARE_ROW && m_op_spare_row && !m_op_spare_col) ||
      (m_op_phase == PHASE_SPARE_COL && m_op_spare_col && m_op_mux == 4'd0) ||
      (m_op_phase == PHASE_ARRAY && !m_op_spare_row && !m_op_spare_col));

  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_op_valid |-> 32'(m_op_row) < row_limit);

  a_mux_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_op_valid |-> 32'(m_op_mux) < mux_limit);

  // -------------------------------------------------------- one last per phase
  a_phase_order :
  assert property (@(posedge clk) disable iff (!rst_n) transfer |->
      (m_op_phase == PHASE_SPARE_ROW && seen_q[2:1] == 2'b00) ||
      (m_op_phase == PHASE_SPARE_COL && !seen_q[2] && seen_q[0] == closed_q[0]) ||
      (m_op_phase == PHASE_ARRAY && seen_q[1:0] == 2'b00));

  a_nothing_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer |-> (closed_q & phase_bit) == 3'b000);

  a_last_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer |-> m_op_last == (phase_ops_q + 1 == phase_length));

  a_last_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      bist_done && !aborted_q && !abort_taken |-> closed_q == seen_q);

endmodule

bind hb_bist hb_bist_checker #(
    .SPARE_ROWS    (SPARE_ROWS),
    .SPARE_COLS    (SPARE_COLS),
    .MEMORIES      (MEMORIES),
    .ROW_BITS      (ROW_BITS),
    .MEM_ROWS      (MEM_ROWS),
    .MEM_MUX_LOG2  (MEM_MUX_LOG2),
    .MEM_WIDTH     (MEM_WIDTH),
    .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
    .MEM_SPARE_COLS(MEM_SPARE_COLS)
) u_hb_bist_checker (.*);

// =============================================================================
// hb_rep_checker.sv : repair chain port assertions
// =============================================================================

module hb_rep_checker #(
    parameter integer                  SPARE_ROWS     = 5,
    parameter integer                  SPARE_COLS     = 5,
    parameter integer                  MEMORIES       = 16,
    parameter integer                  ROW_BITS       = 10,
    parameter integer                  COL_BITS       = 10,
    parameter         [MEMORIES*4-1:0] MEM_SPARE_ROWS = {16{4'd5}},
    parameter         [MEMORIES*4-1:0] MEM_SPARE_COLS = {16{4'd5}}
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     rep_start,
    input logic                                                     rep_cmd,
    input logic [      ((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] rep_memory,
    input logic                                                     rep_done,
    input logic [                                   SPARE_ROWS-1:0] inuse_row_en,
    input logic [                          SPARE_ROWS*ROW_BITS-1:0] inuse_row_addr,
    input logic [                                   SPARE_COLS-1:0] inuse_col_en,
    input logic [                          SPARE_COLS*COL_BITS-1:0] inuse_col_addr,
    input logic [                                              3:0] rep_rows_used,
    input logic [                                              3:0] rep_cols_used,
    input logic [                                              3:0] rep_unfused,
    input logic                                                     s_res_valid,
    input logic                                                     s_res_ready,
    input logic                                                     s_res_row,
    input logic [((ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS)-1:0] s_res_addr,
    input logic                                                     s_res_last,
    input logic [                                   SPARE_ROWS-1:0] ra_unusable_row,
    input logic [                                   SPARE_COLS-1:0] ra_unusable_col,
    input logic                                                     m_chain_shift,
    input logic                                                     m_chain_si,
    input logic                                                     m_chain_update,
    input logic                                                     s_chain_so,
    input logic                                                     s_ring_start,
    input logic [                                              1:0] s_ring_mode,
    input logic                                                     s_ring_set_fused,
    input logic                                                     s_ring_update,
    input logic                                                     s_ring_step,
    input logic                                                     s_ring_valid,
    input logic                                                     s_ring_bit,
    input logic [      ((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] s_ring_memory,
    input logic                                                     s_ring_entry_row,
    input logic [                                              2:0] s_ring_entry,
    input logic                                                     s_ring_enable,
    input logic                                                     s_ring_fused,
    input logic                                                     s_ring_last,
    input logic                                                     s_ring_in,
    input logic                                                     s_ring_done
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // ------------------------------------------------------------ geometry
  function automatic int spare_rows_of(input int unsigned memory);
    return int'(MEM_SPARE_ROWS[4*memory+:4]);
  endfunction

  function automatic int spare_cols_of(input int unsigned memory);
    return int'(MEM_SPARE_COLS[4*memory+:4]);
  endfunction

  function automatic int chain_bits();
    int total = 0;
    for (int memory = 0; memory < MEMORIES; memory++)
    total += spare_rows_of(memory) * (ROW_BITS + 1) + spare_cols_of(memory) * (COL_BITS + 1);
    return total;
  endfunction

  // the chain plus the serial-input register
  localparam int RING_BITS = chain_bits() + 1;

  function automatic logic [SPARE_ROWS-1:0] present_rows(input int unsigned memory);
    for (int entry = 0; entry < SPARE_ROWS; entry++)
    present_rows[entry] = entry < spare_rows_of(memory);
  endfunction

  function automatic logic [SPARE_COLS-1:0] present_cols(input int unsigned memory);
    for (int entry = 0; entry < SPARE_COLS; entry++)
    present_cols[entry] = entry < spare_cols_of(memory);
  endfunction

  // ------------------------------------------------------------ activity tracking
  logic               captured_q;
  logic        [31:0] captured_memory_q;
  logic               command_q;
  logic               write_q;
  logic               intake_q;
  logic               ring_q;
  logic               ring_update_q;
  logic               ring_read_q;
  logic        [ 1:0] s_ring_mode_q;
  logic               set_fused_q;
  logic               first_bit_q;
  logic               written_enable_q;
  logic        [31:0] memory_q;
  int unsigned        shifts_q;
  int unsigned        strobes_q;

  // bit written back at a ring position
  logic               written;
  always_comb begin
    case (s_ring_mode_q)
      RING_LOAD:  written = s_ring_in;
      RING_MERGE: written = s_ring_bit | s_ring_in;
      default:    written = s_ring_bit;
    endcase
  end

  wire shift_count_done = rep_done || s_ring_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      captured_q        <= 1'b0;
      captured_memory_q <= 0;
      command_q         <= 1'b0;
      write_q           <= 1'b0;
      intake_q          <= 1'b0;
      ring_q            <= 1'b0;
      ring_update_q     <= 1'b0;
      ring_read_q       <= 1'b0;
      s_ring_mode_q     <= RING_READ;
      set_fused_q       <= 1'b0;
      first_bit_q       <= 1'b0;
      written_enable_q  <= 1'b0;
      memory_q          <= 0;
      shifts_q          <= 0;
      strobes_q         <= 0;
    end else begin
      if (rep_start && rep_cmd == CMD_CAPTURE) begin
        captured_q        <= 1'b1;
        captured_memory_q <= 32'(rep_memory);
      end
      if (rep_start) begin
        command_q <= 1'b1;
        write_q   <= (rep_cmd == CMD_WRITE);
        intake_q  <= (rep_cmd == CMD_WRITE);
        memory_q  <= 32'(rep_memory);
        shifts_q  <= 0;
        strobes_q <= 0;
      end else if (s_ring_start) begin
        ring_q        <= 1'b1;
        ring_update_q <= s_ring_update;
        ring_read_q   <= (s_ring_mode == RING_READ);
        s_ring_mode_q <= s_ring_mode;
        set_fused_q   <= s_ring_set_fused;
        first_bit_q   <= 1'b1;
        shifts_q      <= 0;
        strobes_q     <= 0;
      end else begin
        if (m_chain_shift) shifts_q <= shifts_q + 1;
        if (m_chain_update) strobes_q <= strobes_q + 1;
      end
      if (s_ring_valid) first_bit_q <= 1'b0;
      if (s_ring_valid && s_ring_enable) written_enable_q <= written;
      if (s_res_valid && s_res_ready && s_res_last) intake_q <= 1'b0;
      if (rep_done) command_q <= 1'b0;
      if (s_ring_done) ring_q <= 1'b0;
    end
  end

  // ------------------------------------------------------------ commands
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rep_start |-> !command_q && !ring_q);

  a_memory_range :
  assert property (@(posedge clk) disable iff (!rst_n) rep_start |-> 32'(rep_memory) < MEMORIES);

  // A write takes the table of the last capture.
  a_write_captured :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_start && rep_cmd == CMD_WRITE |-> captured_q && captured_memory_q == 32'(rep_memory));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rep_done |=> !rep_done);

  a_done_after_command :
  assert property (@(posedge clk) disable iff (!rst_n) rep_done |-> command_q && !intake_q);

  a_write_strobe_first :
  assert property (@(posedge clk) disable iff (!rst_n) rep_done && write_q |-> $past(
      m_chain_update
  ) && strobes_q == 1);

  a_capture_no_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_done && !write_q |-> strobes_q == 0 && !m_chain_update);

  a_rotation_length :
  assert property (@(posedge clk) disable iff (!rst_n) shift_count_done |-> shifts_q == RING_BITS);

  // ------------------------------------------------------------ new lines
  a_ready_in_intake :
  assert property (@(posedge clk) disable iff (!rst_n) s_res_ready |-> intake_q);

  // The analyzer withdraws a result that no write took at its next start, so
  // the beat is held only while a write takes lines.
  a_line_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_q && s_res_valid && !s_res_ready |=> s_res_valid && $stable(
      s_res_row
  ) && $stable(
      s_res_addr
  ) && $stable(
      s_res_last
  ));

  // A line with no free usable entry left is dropped, so the analyzer and the
  // collector seeding must never let it happen.
  a_row_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_res_valid && s_res_ready && s_res_row
      |-> |(~inuse_row_en & ~ra_unusable_row & present_rows(
      memory_q
  )));

  a_col_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_res_valid && s_res_ready && !s_res_row
      |-> |(~inuse_col_en & ~ra_unusable_col & present_cols(
      memory_q
  )));

  a_unusable_held :
  assert property (@(posedge clk) disable iff (!rst_n) intake_q |-> $stable(
      ra_unusable_row
  ) && $stable(
      ra_unusable_col
  ));

  // ------------------------------------------------------------ chain port
  a_strobe_apart :
  assert property (@(posedge clk) disable iff (!rst_n) m_chain_update |-> !m_chain_shift);

  a_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !command_q && !ring_q |-> !m_chain_shift && !m_chain_update);

  // Capture and read rotations leave every chain bit as it was.
  a_read_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_chain_shift && ((command_q && !write_q) || (ring_q && ring_read_q))
      |=> m_chain_si == $past(
      s_chain_so
  ));

  a_table_held :
  assert property (@(posedge clk) disable iff (!rst_n) !command_q && !rep_start |=> $stable(
      inuse_row_en
  ) && $stable(
      inuse_row_addr
  ) && $stable(
      inuse_col_en
  ) && $stable(
      inuse_col_addr
  ));

  a_counts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(rep_unfused) <= int'(rep_rows_used) + int'(rep_cols_used)
          && int'(rep_rows_used) <= SPARE_ROWS && int'(rep_cols_used) <= SPARE_COLS);

  // ------------------------------------------------------------ ring port
  a_ring_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) s_ring_start |-> !command_q && !ring_q);

  a_ring_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_ring_start |-> !rep_start);

  a_ring_valid_stepped :
  assert property (@(posedge clk) disable iff (!rst_n) s_ring_valid |-> $past(
      s_ring_step
  ) && m_chain_shift && ring_q);

  a_ring_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ring_valid |-> 32'(s_ring_memory) < MEMORIES && int'(s_ring_entry) <
          (s_ring_entry_row ? spare_rows_of(
      32'(s_ring_memory)
  ) : spare_cols_of(
      32'(s_ring_memory)
  )));

  a_ring_realign :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ring_valid && s_ring_last |=> m_chain_shift && !s_ring_valid);

  a_ring_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ring_valid && s_ring_last && ring_update_q |=> ##1 m_chain_update ##1 s_ring_done);

  a_ring_no_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ring_valid && s_ring_last && !ring_update_q |=> ##1 !m_chain_update && s_ring_done);

  a_ring_mode_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ring_start |-> s_ring_mode inside {RING_READ, RING_LOAD, RING_MERGE});

  a_ring_first_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ring_valid && first_bit_q |-> s_ring_enable);

  a_ring_fused_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ring_valid && !s_ring_enable && set_fused_q |-> s_ring_fused == written_enable_q);

  // ------------------------------------------------------------ fused bits
  // Reference copy of every entry's fused bit, written from the enable as it
  // goes back into the chain in a set-fused rotation.
  localparam int SLOTS = SPARE_ROWS + SPARE_COLS;

  logic        [SLOTS-1:0] fused_model_q    [MEMORIES];
  logic        [SLOTS-1:0] fused_of_command;
  int unsigned             ring_slot;
  int unsigned             unfused_expected;

  assign ring_slot = s_ring_entry_row ? 32'(s_ring_entry) : SPARE_ROWS + 32'(s_ring_entry);
  assign fused_of_command = fused_model_q[memory_q];

  always_comb begin
    unfused_expected = 0;
    for (int entry = 0; entry < SPARE_ROWS; entry++)
    unfused_expected += 32'(inuse_row_en[entry] && !fused_of_command[entry]);
    for (int entry = 0; entry < SPARE_COLS; entry++)
    unfused_expected += 32'(inuse_col_en[entry] && !fused_of_command[SPARE_ROWS+entry]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int memory = 0; memory < MEMORIES; memory++) fused_model_q[memory] <= '0;
    end else if (s_ring_valid && s_ring_enable && set_fused_q) begin
      fused_model_q[s_ring_memory][ring_slot] <= written;
    end
  end

  // the fused bit shown with every chain bit is the entry's own
  a_ring_fused_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ring_valid |-> s_ring_fused == fused_model_q[s_ring_memory][ring_slot]);

  a_unfused_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_done |-> 32'(rep_unfused) == unfused_expected);

  a_ring_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) s_ring_done |=> !s_ring_done);

endmodule

bind hb_rep hb_rep_checker #(
    .SPARE_ROWS    (SPARE_ROWS),
    .SPARE_COLS    (SPARE_COLS),
    .MEMORIES      (MEMORIES),
    .ROW_BITS      (ROW_BITS),
    .COL_BITS      (COL_BITS),
    .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
    .MEM_SPARE_COLS(MEM_SPARE_COLS)
) u_hb_rep_checker (.*);

// =============================================================================
// hb_scr_chain_checker.sv : engine chain request, grant and rotations
// =============================================================================

module hb_scr_chain_checker #(
    parameter int                    MEMORIES       = 16,
    parameter int                    ROW_BITS       = 10,
    parameter int                    COL_BITS       = 10,
    parameter logic [MEMORIES*4-1:0] MEM_SPARE_ROWS = {MEMORIES{4'd5}},
    parameter logic [MEMORIES*4-1:0] MEM_SPARE_COLS = {MEMORIES{4'd5}}
) (
    input logic clk,
    input logic rst_n,

    input logic m_chain_shift,
    input logic m_chain_update,
    input logic m_chain_request,
    input logic s_chain_grant,
    input logic chain_lost,

    input logic capture_cmd_reg,
    input logic write_cmd_reg,
    input logic restore_cmd_reg,
    input logic init_cmd_reg
);

  // ------------------------------------------------------------ ring length
  function automatic int chain_bits();
    int total = 0;
    for (int memory = 0; memory < MEMORIES; memory++)
    total += int'(MEM_SPARE_ROWS[4*memory+:4]) * (ROW_BITS + 1)
           + int'(MEM_SPARE_COLS[4*memory+:4]) * (COL_BITS + 1);
    return total;
  endfunction

  localparam int RING_BITS = chain_bits() + 1;

  // ------------------------------------------------------------ tracking per request
  // Every flag restarts when the request is low, so each one describes the
  // repair or initialization that holds the chain now.
  int         position_q;
  int         command_shifts_q;
  logic       grant_dropped_q;
  logic       captured_q;
  logic       write_started_q;
  logic       written_q;
  logic       restore_started_q;
  logic       restored_q;
  logic       zeroed_q;
  logic       updated_q;
  logic [1:0] last_command_q;

  localparam logic [1:0] LAST_CAPTURE = 2'd0;
  localparam logic [1:0] LAST_WRITE = 2'd1;
  localparam logic [1:0] LAST_RESTORE = 2'd2;
  localparam logic [1:0] LAST_INIT = 2'd3;

  wire command = capture_cmd_reg || write_cmd_reg || restore_cmd_reg || init_cmd_reg;
  wire rotation_complete = m_chain_shift && command_shifts_q == RING_BITS - 1;

  always_ff @(posedge clk) begin
    if (!rst_n || !m_chain_request) begin
      position_q        <= 0;
      command_shifts_q  <= 0;
      grant_dropped_q   <= 1'b0;
      captured_q        <= 1'b0;
      write_started_q   <= 1'b0;
      written_q         <= 1'b0;
      restore_started_q <= 1'b0;
      restored_q        <= 1'b0;
      zeroed_q          <= 1'b0;
      updated_q         <= 1'b0;
      last_command_q    <= LAST_CAPTURE;
    end else begin
      if (m_chain_shift) position_q <= (position_q + 1) % RING_BITS;
      if (!s_chain_grant && position_q != 0) grant_dropped_q <= 1'b1;

      if (command) begin
        command_shifts_q <= 0;
        last_command_q <= write_cmd_reg ? LAST_WRITE : restore_cmd_reg ? LAST_RESTORE
                        : init_cmd_reg ? LAST_INIT : LAST_CAPTURE;
      end else if (m_chain_shift) begin
        command_shifts_q <= command_shifts_q + 1;
      end

      if (write_cmd_reg) write_started_q <= 1'b1;
      if (restore_cmd_reg) restore_started_q <= 1'b1;
      if (rotation_complete) begin
        case (last_command_q)
          LAST_CAPTURE: captured_q <= 1'b1;
          LAST_WRITE:   written_q <= 1'b1;
          LAST_RESTORE: restored_q <= 1'b1;
          default:      zeroed_q <= 1'b1;
        endcase
      end
      if (m_chain_update) updated_q <= 1'b1;
    end
  end

  // ------------------------------------------------------------ grant
  a_shift_with_grant :
  assert property (@(posedge clk) m_chain_shift |-> s_chain_grant && m_chain_request);

  a_update_with_grant :
  assert property (@(posedge clk) m_chain_update |-> s_chain_grant && m_chain_request);

  a_lost_after_grant_fell :
  assert property (@(posedge clk) disable iff (!rst_n) chain_lost |-> $past(!s_chain_grant));

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_chain_shift && !m_chain_update && !m_chain_request);

  // ------------------------------------------------------------ release
  // The request never falls with the ring out of step, unless the grant fell
  // first (the controller's reset, whose reload rewrites the ring).
  a_release_whole_rotations :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      m_chain_request
  ) |-> $past(
      position_q
  ) == 0 || $past(
      grant_dropped_q
  ) || $past(
      !s_chain_grant
  ));

  // After the write rotation has started the request is held to the update,
  // or to the end of a restore rotation.
  a_write_then_update_or_restore :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      m_chain_request
  ) && $past(
      write_started_q
  ) |-> $past(
      updated_q
  ) || $past(
      restored_q
  ) || $past(
      grant_dropped_q
  ) || $past(
      !s_chain_grant
  ));

  a_restore_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) restore_cmd_reg |-> written_q);

  a_no_update_after_restore :
  assert property (@(posedge clk) disable iff (!rst_n) m_chain_update |-> !restore_started_q);

  // ------------------------------------------------------------ order of rotations
  a_write_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n) write_cmd_reg |-> captured_q);

  a_update_after_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) m_chain_update |-> written_q || zeroed_q);

  a_one_update :
  assert property (@(posedge clk) disable iff (!rst_n) m_chain_update |-> !updated_q);

  a_command_between_rotations :
  assert property (@(posedge clk) disable iff (!rst_n)
      command |-> position_q == 0 && !m_chain_shift);

endmodule

bind hb_scr_alloc hb_scr_chain_checker #(
    .MEMORIES      (MEMORIES),
    .ROW_BITS      (ROW_BITS),
    .COL_BITS      (COL_BITS),
    .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
    .MEM_SPARE_COLS(MEM_SPARE_COLS)
) u_hb_scr_chain_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_chain_shift  (m_chain_shift),
    .m_chain_update (m_chain_update),
    .m_chain_request(m_chain_request),
    .s_chain_grant  (s_chain_grant),
    .chain_lost     (chain_lost),
    .capture_cmd_reg(capture_cmd_reg),
    .write_cmd_reg  (write_cmd_reg),
    .restore_cmd_reg(restore_cmd_reg),
    .init_cmd_reg   (init_cmd_reg)
);

// =============================================================================
// hb_fuse_checker.sv : fuse controller port assertions
// =============================================================================

module hb_fuse_checker #(
    parameter integer                  MEMORIES       = 16,
    parameter integer                  ROW_BITS       = 10,
    parameter integer                  COL_BITS       = 10,
    parameter integer                  FUSE_BITS      = 4096,
    parameter integer                  FUSE_BLOCKS    = 4,
    parameter         [MEMORIES*4-1:0] MEM_SPARE_ROWS = {16{4'd5}},
    parameter         [MEMORIES*4-1:0] MEM_SPARE_COLS = {16{4'd5}}
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic                         fuse_prog_start,
    input logic                         fuse_abort,
    input logic [                  4:0] fuse_read_cycles,
    input logic [                 15:0] fuse_pulse_cycles,
    input logic                         fuse_prog_done,
    input logic [                  2:0] fuse_status,
    input logic                         fuse_ready,
    input logic                         m_fuse_read,
    input logic [$clog2(FUSE_BITS)-6:0] m_fuse_addr,
    input logic                         s_fuse_wait,
    input logic                         m_fuse_prog,
    input logic [$clog2(FUSE_BITS)-1:0] m_fuse_prog_addr,
    input logic                         m_ring_start,
    input logic                         m_ring_step,
    input logic                         m_ring_valid,
    input logic                         m_ring_last,
    input logic                         m_ring_done,

    // program window, decoder state and read sample inside hb_fuse
    input logic                                                     window_valid,
    input logic [((FUSE_BLOCKS > 1) ? $clog2(FUSE_BLOCKS) : 1)-1:0] window_header,
    input logic [                                             12:0] data_start,
    input logic [                                             12:0] window_end,
    input logic                                                     decoder_advance,
    input logic                                                     decoder_starved,
    input logic                                                     read_sample
);

  localparam int SPARE_FIELD = 4;
  localparam int RELOAD_READ = 16;

  function automatic int chain_length();
    int total = 0;
    for (int m = 0; m < MEMORIES; m++) begin
      total += MEM_SPARE_ROWS[m*SPARE_FIELD+:SPARE_FIELD] * (1 + ROW_BITS) +
               MEM_SPARE_COLS[m*SPARE_FIELD+:SPARE_FIELD] * (1 + COL_BITS);
    end
    return total;
  endfunction

  localparam int CHAIN_BITS = chain_length();

  // ---------------------------------------------------------- program window
  logic [13:0] prog_position;
  logic        in_header;
  logic        in_data;
  logic        in_window;

  assign prog_position = {{(14 - $clog2(FUSE_BITS)) {1'b0}}, m_fuse_prog_addr};
  assign in_header = (prog_position[13:5] == {{(9 - $bits(window_header)) {1'b0}}, window_header});
  assign in_data = (prog_position >= {1'b0, data_start}) && (prog_position < {1'b0, window_end});
  assign in_window = window_valid && (in_header || in_data);

  // no program pulse outside the program window
  a_pulse_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) !m_fuse_prog || in_window);

  // the window is fixed while it is open
  a_window_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) !(window_valid && $past(
      window_valid
  )) || ($stable(
      window_header
  ) && $stable(
      data_start
  ) && $stable(
      window_end
  )));

  a_window_inside_array :
  assert property (@(posedge clk) disable iff (!rst_n)
      !window_valid || ((data_start <= window_end) &&
                            ({1'b0, window_end} <= 14'(FUSE_BITS)) &&
                            (data_start >= 13'(32 * FUSE_BLOCKS))));

  // ------------------------------------------------------------ pulse timing
  // An access ends in the first cycle with its own count expired and the
  // wait low. The counts saturate, because the wait has no bound.
  logic [15:0] pulse_width_reg;
  logic [15:0] pulse_count_reg;
  logic [15:0] pulse_width;
  logic        pulse_expired;
  logic        pulse_end;

  assign pulse_width = (m_fuse_prog && pulse_count_reg == 16'd0) ?
                       ((fuse_pulse_cycles == 16'd0) ? 16'd1 : fuse_pulse_cycles) :
                       pulse_width_reg;
  assign pulse_expired = ({1'b0, pulse_count_reg} + 17'd1 >= {1'b0, pulse_width});
  assign pulse_end = m_fuse_prog && pulse_expired && !s_fuse_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse_width_reg <= 16'd1;
      pulse_count_reg <= 16'd0;
    end else begin
      pulse_width_reg <= pulse_width;
      pulse_count_reg <= !m_fuse_prog ? 16'd0 :
                         (pulse_count_reg == 16'hFFFF) ? pulse_count_reg : pulse_count_reg + 16'd1;
    end
  end

  a_pulse_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (m_fuse_prog && !pulse_end) |=> m_fuse_prog);

  a_pulse_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      pulse_end |=> (!m_fuse_prog && !m_fuse_read));

  a_pulse_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (m_fuse_prog && $past(
      m_fuse_prog
  )) |-> $stable(
      m_fuse_prog_addr
  ));

  a_no_pulse_in_reload :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_ready || !m_fuse_prog);

  // ------------------------------------------------------------- read timing
  logic [4:0] read_width_reg;
  logic [4:0] read_count_reg;
  logic [4:0] read_width;
  logic [4:0] read_setting;
  logic       read_expired;
  logic       read_end;

  assign read_setting = !fuse_ready ? 5'(RELOAD_READ) :
                        (fuse_read_cycles == 5'd0 || fuse_read_cycles > 5'(RELOAD_READ)) ?
                        5'(RELOAD_READ) : fuse_read_cycles;
  assign read_width = (m_fuse_read && read_count_reg == 5'd0) ? read_setting : read_width_reg;
  assign read_expired = ({1'b0, read_count_reg} + 6'd1 >= {1'b0, read_width});
  assign read_end = m_fuse_read && read_expired && !s_fuse_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_width_reg <= 5'd1;
      read_count_reg <= 5'd0;
    end else begin
      read_width_reg <= read_width;
      read_count_reg <= !m_fuse_read ? 5'd0 :
                        (read_count_reg == 5'd31) ? read_count_reg : read_count_reg + 5'd1;
    end
  end

  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (m_fuse_read && !read_end) |=> m_fuse_read);

  a_read_width :
  assert property (@(posedge clk) disable iff (!rst_n) read_end |=> (!m_fuse_read && !m_fuse_prog));

  // the read data is taken in the last cycle of the read
  a_read_sample :
  assert property (@(posedge clk) disable iff (!rst_n) read_sample == read_end);

  a_read_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (m_fuse_read && $past(
      m_fuse_read
  )) |-> $stable(
      m_fuse_addr
  ));

  a_read_or_program :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_fuse_read && m_fuse_prog));

  // --------------------------------------------------------------- rotations
  // Without a wait since reset the reload rotations step in every cycle.
  logic        ring_open_reg;
  logic [15:0] ring_steps_reg;
  logic        wait_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_open_reg  <= 1'b0;
      ring_steps_reg <= 16'd0;
      wait_seen_reg  <= 1'b0;
    end else begin
      wait_seen_reg <= wait_seen_reg || s_fuse_wait;
      if (m_ring_start) begin
        ring_open_reg  <= 1'b1;
        ring_steps_reg <= 16'd0;
      end else begin
        if (m_ring_step) ring_steps_reg <= ring_steps_reg + 16'd1;
        if (m_ring_done) ring_open_reg <= 1'b0;
      end
    end
  end

  a_start_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) m_ring_start |-> !ring_open_reg);

  a_step_in_rotation :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ring_step |-> (ring_open_reg && !m_ring_start && ring_steps_reg < 16'(CHAIN_BITS)));

  a_reload_steps_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!fuse_ready && !wait_seen_reg && !s_fuse_wait && ring_open_reg && !m_ring_start &&
       ring_steps_reg < 16'(CHAIN_BITS)) |-> m_ring_step);

  a_last_bit_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_ring_valid && m_ring_last) |-> (ring_steps_reg == 16'(CHAIN_BITS)));

  // the reload decoder works on the bit hb_rep shows in its shift cycle
  a_decoder_in_shift :
  assert property (@(posedge clk) disable iff (!rst_n) decoder_advance |-> m_ring_valid && !fuse_ready);

  a_decoder_fed :
  assert property (@(posedge clk) disable iff (!rst_n) !(decoder_advance && decoder_starved));

  // ---------------------------------------------------------------- handshake
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_prog_done |=> !fuse_prog_done);

  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_ready |=> fuse_ready);

  a_status_code :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_status <= 3'd5);

  // ------------------------------------------------------------------ cover
  c_program :
  cover property (@(posedge clk) disable iff (!rst_n) fuse_ready && fuse_prog_start);

  c_abort_in_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) fuse_abort && m_fuse_prog);

endmodule

bind hb_fuse hb_fuse_checker #(
    .MEMORIES      (MEMORIES),
    .ROW_BITS      (ROW_BITS),
    .COL_BITS      (COL_BITS),
    .FUSE_BITS     (FUSE_BITS),
    .FUSE_BLOCKS   (FUSE_BLOCKS),
    .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
    .MEM_SPARE_COLS(MEM_SPARE_COLS)
) u_hb_fuse_checker (.*);

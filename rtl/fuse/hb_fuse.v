// =============================================================================
// hb_fuse.v : fuse array controller
// =============================================================================

module hb_fuse #(
    // verilator lint_off UNUSEDPARAM
    // The spare maxima are part of the common parameter set; the per-memory
    // vectors carry everything this unit needs.
    parameter integer                  SPARE_ROWS     = 5,
    parameter integer                  SPARE_COLS     = 5,
    // verilator lint_on UNUSEDPARAM
    parameter integer                  MEMORIES       = 16,
    parameter integer                  ROW_BITS       = 10,
    parameter integer                  COL_BITS       = 10,
    parameter integer                  FUSE_BITS      = 4096,
    parameter integer                  FUSE_BLOCKS    = 4,
    parameter         [MEMORIES*4-1:0] MEM_SPARE_ROWS = {16{4'd5}},
    parameter         [MEMORIES*4-1:0] MEM_SPARE_COLS = {16{4'd5}}
) (
    input wire clk,
    input wire rst_n,

    // control and status
    input  wire        fuse_prog_start,
    input  wire        fuse_abort,
    input  wire [ 4:0] fuse_read_cycles,
    input  wire [15:0] fuse_pulse_cycles,
    output wire        fuse_prog_done,
    output wire [ 2:0] fuse_status,
    output wire [ 3:0] fuse_headers_used,
    output wire [12:0] fuse_bits_used,
    output wire        fuse_ready,

    // fuse array
    output wire                         m_fuse_read,
    output wire [$clog2(FUSE_BITS)-6:0] m_fuse_addr,
    input  wire [                 31:0] s_fuse_rdata,
    input  wire                         s_fuse_wait,
    output wire                         m_fuse_prog,
    output wire [$clog2(FUSE_BITS)-1:0] m_fuse_prog_addr,

    // ring port to hb_rep
    output wire                                               m_ring_start,
    output wire [                                        1:0] m_ring_mode,
    output wire                                               m_ring_set_fused,
    output wire                                               m_ring_update,
    output wire                                               m_ring_step,
    input  wire                                               m_ring_valid,
    input  wire                                               m_ring_bit,
    input  wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] m_ring_memory,
    input  wire                                               m_ring_entry_row,
    input  wire [                                        2:0] m_ring_entry,
    input  wire                                               m_ring_enable,
    input  wire                                               m_ring_fused,
    // verilator lint_off UNUSEDSIGNAL
    // The rotation length is a build constant, so the last-bit flag is
    // only checked by the bound checker.
    input  wire                                               m_ring_last,
    // verilator lint_on UNUSEDSIGNAL
    output wire                                               m_ring_in,
    input  wire                                               m_ring_done
);

  // verilator lint_off UNUSEDPARAM
  // Shared codes, several unused here.
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // ---------------------------------------------------------------- sizes
  localparam integer SPARE_FIELD = 4;
  localparam integer FUSE_ADDR_BITS = $clog2(FUSE_BITS);
  localparam integer FUSE_WORD_BITS = FUSE_ADDR_BITS - 5;
  localparam integer POS_BITS = HB_HDR_FIELD + 1;
  localparam integer HEADER_BITS = (FUSE_BLOCKS > 1) ? $clog2(FUSE_BLOCKS) : 1;

  function integer chain_length(input integer memories);
    integer m;
    begin
      chain_length = 0;
      for (m = 0; m < memories; m = m + 1) begin
        chain_length = chain_length +
            MEM_SPARE_ROWS[m*SPARE_FIELD+:SPARE_FIELD] * (1 + ROW_BITS) +
            MEM_SPARE_COLS[m*SPARE_FIELD+:SPARE_FIELD] * (1 + COL_BITS);
      end
    end
  endfunction

  // With the wait low the reload takes FUSE_BLOCKS * (L + 92) cycles from
  // the first cycle with rst_n high to the first cycle with fuse_ready high,
  // whatever the fuse contents (L = CHAIN_BITS). This holds while hb_rep
  // answers with ring_done within the reload drain after the last chain bit.
  localparam integer CHAIN_BITS = chain_length(MEMORIES);
  localparam integer STEP_BITS = $clog2(CHAIN_BITS + 1);
  localparam [STEP_BITS-1:0] STEP_TOTAL = CHAIN_BITS[STEP_BITS-1:0];
  localparam [STEP_BITS-1:0] STEP_ONE = 1;
  localparam [4:0] RELOAD_CYCLES = HB_READ_RELOAD[4:0];

  // ------------------------------------------------------------- read port
  wire                      ready;
  wire                      read_busy;
  wire                      read_sample;
  wire                      read_done;
  wire [              31:0] read_data;
  wire                      read_req;
  wire [FUSE_WORD_BITS-1:0] read_addr;
  wire [               4:0] read_cycles;

  wire                      reload_read_req;
  wire [FUSE_WORD_BITS-1:0] reload_read_addr;
  wire                      program_read_req;
  wire [FUSE_WORD_BITS-1:0] program_read_addr;

  // ------------------------------------------------------------ directory
  wire                      scan_clear;
  wire                      scan_word;
  wire                      scan_publish;
  wire                      reload_scan_word;
  wire                      reload_publish;
  wire                      program_scan_word;
  wire                      program_publish;
  wire                      scan_free_found;
  wire [   HEADER_BITS-1:0] window_header;
  wire [      POS_BITS-1:0] data_start;
  wire                      stored_valid;
  wire                      stored_committed;
  wire [      POS_BITS-1:0] stored_offset;
  wire [      POS_BITS-1:0] stored_length;
  wire [      POS_BITS-1:0] stored_end;

  // --------------------------------------------------------------- window
  // verilator lint_off UNUSEDSIGNAL
  // Observed by the bound checker: the program window.
  wire                      window_valid;
  wire [      POS_BITS-1:0] window_end;
  // verilator lint_on UNUSEDSIGNAL
  wire                      window_load;
  wire [      POS_BITS-1:0] window_start;
  wire [      POS_BITS-1:0] window_stop;
  wire                      window_fetch;
  wire                      window_take_one;
  wire                      window_take_two;
  wire [FUSE_ADDR_BITS-1:0] window_position;
  wire                      window_inside;
  wire                      window_bit_first;
  wire                      window_bit_second;
  wire                      window_have_first;
  wire                      window_have_second;
  wire                      window_full;
  wire                      window_pending;
  wire                      window_stream_ready;
  wire                      window_req;
  wire [FUSE_WORD_BITS-1:0] window_addr;

  wire                      reload_load;
  wire [      POS_BITS-1:0] reload_start;
  wire [      POS_BITS-1:0] reload_stop;
  wire                      reload_fetch;
  wire                      program_load;
  wire                      program_load_end;
  wire [      POS_BITS-1:0] program_start;
  wire [      POS_BITS-1:0] program_stop;
  wire                      program_fetch;
  wire                      program_take;

  // ------------------------------------------------------ decoder, encoder
  wire                      decoder_restart;
  wire                      decoder_advance;
  wire                      decoder_bit;
  // verilator lint_off UNUSEDSIGNAL
  // Observed by the bound checker: the prefetch must keep the decoder fed.
  wire                      decoder_starved;
  // verilator lint_on UNUSEDSIGNAL
  wire                      decoder_take_one;
  wire                      decoder_take_two;

  wire                      encoder_restart;
  wire                      encoder_clear;
  wire                      encoder_summarize;
  wire                      measure;
  wire                      paced;
  wire                      token_shift;
  wire                      token_bit;
  wire                      token_any;
  wire                      encoder_busy;
  wire                      add_any;
  wire [      POS_BITS-1:0] block_length;

  // ------------------------------------------------------- rotation, pulse
  wire                      reload_rotate_go;
  wire [               1:0] reload_rotate_mode;
  wire                      reload_rotate_last;
  wire                      reload_rotate_stop;
  wire                      program_rotate_go;
  wire                      program_set_fused;
  wire                      pulse_start;
  wire                      pulse_ready;

  wire                      steps_zero;
  wire                      ring_finished;
  wire                      rotation_idle;
  wire                      rotation_end;
  wire                      steps_over;
  wire                      pace_ready;
  wire                      rotate_go;

  reg                       rotating_reg;
  reg                       ring_start_reg;
  reg  [               1:0] ring_mode_reg;
  reg                       ring_set_fused_reg;
  reg                       ring_update_reg;
  reg                       ring_step_reg;
  reg                       ring_done_seen_reg;
  reg  [     STEP_BITS-1:0] steps_left_reg;

  // ------------------------------------------------------------ read port
  assign read_req = reload_read_req || program_read_req || window_req;
  assign read_addr = window_req ? window_addr : ready ? program_read_addr : reload_read_addr;
  assign read_cycles = !ready ? RELOAD_CYCLES :
                       (fuse_read_cycles == 5'd0 || fuse_read_cycles > RELOAD_CYCLES) ?
                       RELOAD_CYCLES : fuse_read_cycles;

  hb_fuse_read #(
      .FUSE_WORD_BITS(FUSE_WORD_BITS)
  ) u_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (read_req),
      .req_addr   (read_addr),
      .req_cycles (read_cycles),
      .fuse_wait  (s_fuse_wait),
      .busy       (read_busy),
      .sample     (read_sample),
      .done       (read_done),
      .m_fuse_read(m_fuse_read),
      .m_fuse_addr(m_fuse_addr)
  );

  // ---------------------------------------------------------- pulse timer
  hb_fuse_pulse #(
      .FUSE_ADDR_BITS(FUSE_ADDR_BITS)
  ) u_pulse (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (pulse_start),
      .start_addr      (window_position),
      .pulse_cycles    (fuse_pulse_cycles),
      .fuse_wait       (s_fuse_wait),
      .ready           (pulse_ready),
      .m_fuse_prog     (m_fuse_prog),
      .m_fuse_prog_addr(m_fuse_prog_addr)
  );

  // -------------------------------------------------------- bit position
  assign window_load = reload_load || program_load;
  assign window_fetch = reload_fetch || program_fetch;
  assign window_take_one = decoder_take_one || program_take;
  assign window_take_two = decoder_take_two;
  assign window_start = ready ? program_start : reload_start;
  assign window_stop = ready ? program_stop : reload_stop;

  hb_fuse_window #(
      .FUSE_WORD_BITS(FUSE_WORD_BITS),
      .POS_BITS      (POS_BITS)
  ) u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .load             (window_load),
      .load_limit       (!ready || program_load_end),
      .load_position    (window_start),
      .load_end_position(window_stop),
      .fetch_enable     (window_fetch),
      .position         (window_position),
      .end_position     (window_end),
      .live             (window_inside),
      .bit_first        (window_bit_first),
      .bit_second       (window_bit_second),
      .have_first       (window_have_first),
      .have_second      (window_have_second),
      .take_one         (window_take_one),
      .take_two         (window_take_two),
      .full             (window_full),
      .pending          (window_pending),
      .stream_ready     (window_stream_ready),
      .rd_req           (window_req),
      .rd_addr          (window_addr),
      .rd_sample        (read_sample),
      .rd_data          (s_fuse_rdata),
      .word             (read_data)
  );

  // ------------------------------------------------------ directory scan
  assign scan_word    = reload_scan_word || program_scan_word;
  assign scan_publish = reload_publish || program_publish;

  hb_fuse_scan #(
      .FUSE_BITS  (FUSE_BITS),
      .FUSE_BLOCKS(FUSE_BLOCKS),
      .POS_BITS   (POS_BITS)
  ) u_scan (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (scan_clear),
      .publish          (scan_publish),
      .word_valid       (scan_word),
      .word_index       (m_fuse_addr),
      .word             (read_data),
      .headers_used     (fuse_headers_used),
      .free_found       (scan_free_found),
      .free_header      (window_header),
      .data_start       (data_start),
      .word_valid_header(stored_valid),
      .word_committed   (stored_committed),
      .word_offset      (stored_offset),
      .word_length      (stored_length),
      .word_end         (stored_end)
  );

  // -------------------------------------------------------- block decoder
  // The first bit of a memory's segment is the enable of its first entry.
  wire [SPARE_FIELD-1:0] rows_here = MEM_SPARE_ROWS[m_ring_memory*SPARE_FIELD+:SPARE_FIELD];
  wire segment_first = m_ring_enable && (m_ring_entry == 3'd0) &&
                       (m_ring_entry_row == (rows_here != {SPARE_FIELD{1'b0}}));

  hb_fuse_decoder #(
      .MEMORIES(MEMORIES)
  ) u_decoder (
      .clk            (clk),
      .restart        (decoder_restart),
      .advance        (decoder_advance),
      .enable_position(m_ring_enable),
      .segment_first  (segment_first),
      .chain_bit      (decoder_bit),
      .starved        (decoder_starved),
      .bit_first      (window_bit_first),
      .bit_second     (window_bit_second),
      .have_first     (window_have_first),
      .have_second    (window_have_second),
      .take_one       (decoder_take_one),
      .take_two       (decoder_take_two)
  );

  // -------------------------------------------------------- block encoder
  hb_fuse_encoder #(
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .POS_BITS      (POS_BITS),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_encoder (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart       (encoder_restart),
      .clear         (encoder_clear),
      .measure       (measure),
      .paced         (paced),
      .summarize     (encoder_summarize),
      .ring_valid    (m_ring_valid),
      .ring_bit      (m_ring_bit),
      .ring_memory   (m_ring_memory),
      .ring_entry_row(m_ring_entry_row),
      .ring_enable   (m_ring_enable),
      .segment_first (segment_first),
      .ring_fused    (m_ring_fused),
      .token_bit     (token_bit),
      .token_any     (token_any),
      .token_shift   (token_shift),
      .busy          (encoder_busy),
      .add_any       (add_any),
      .block_length  (block_length)
  );

  // ------------------------------------------------------------- reload
  hb_fuse_reload #(
      .FUSE_WORD_BITS(FUSE_WORD_BITS),
      .FUSE_BLOCKS   (FUSE_BLOCKS),
      .POS_BITS      (POS_BITS)
  ) u_reload (
      .clk             (clk),
      .rst_n           (rst_n),
      .ready           (ready),
      .read_req        (reload_read_req),
      .read_addr       (reload_read_addr),
      .read_busy       (read_busy),
      .read_done       (read_done),
      .scan_word       (reload_scan_word),
      .publish         (reload_publish),
      .stored_valid    (stored_valid),
      .stored_committed(stored_committed),
      .stored_offset   (stored_offset),
      .stored_end      (stored_end),
      .window_load     (reload_load),
      .window_start    (reload_start),
      .window_stop     (reload_stop),
      .window_fetch    (reload_fetch),
      .window_full     (window_full),
      .window_pending  (window_pending),
      .rotate_go       (reload_rotate_go),
      .rotate_mode     (reload_rotate_mode),
      .rotate_last     (reload_rotate_last),
      .rotate_stop     (reload_rotate_stop),
      .decoder_restart (decoder_restart),
      .decoder_advance (decoder_advance),
      .ring_valid      (m_ring_valid),
      .steps_over      (steps_over),
      .ring_finished   (ring_finished)
  );

  // ---------------------------------------------------------- programming
  hb_fuse_program #(
      .FUSE_BITS  (FUSE_BITS),
      .FUSE_BLOCKS(FUSE_BLOCKS),
      .POS_BITS   (POS_BITS)
  ) u_program (
      .clk              (clk),
      .rst_n            (rst_n),
      .ready            (ready),
      .fuse_prog_start  (fuse_prog_start),
      .fuse_abort       (fuse_abort),
      .fuse_prog_done   (fuse_prog_done),
      .fuse_status      (fuse_status),
      .read_req         (program_read_req),
      .read_addr        (program_read_addr),
      .read_last_addr   (m_fuse_addr),
      .read_busy        (read_busy),
      .read_done        (read_done),
      .scan_clear       (scan_clear),
      .scan_word        (program_scan_word),
      .publish          (program_publish),
      .free_found       (scan_free_found),
      .free_header      (window_header),
      .data_start       (data_start),
      .stored_valid     (stored_valid),
      .stored_committed (stored_committed),
      .stored_offset    (stored_offset),
      .stored_length    (stored_length),
      .window_valid     (window_valid),
      .window_load      (program_load),
      .window_load_end  (program_load_end),
      .window_start     (program_start),
      .window_stop      (program_stop),
      .window_fetch     (program_fetch),
      .window_take      (program_take),
      .window_index     (window_position[4:0]),
      .window_inside    (window_inside),
      .window_bit       (window_bit_first),
      .window_have      (window_have_first),
      .window_full      (window_full),
      .window_pending   (window_pending),
      .encoder_restart  (encoder_restart),
      .encoder_clear    (encoder_clear),
      .encoder_summarize(encoder_summarize),
      .measure          (measure),
      .paced            (paced),
      .token_shift      (token_shift),
      .token_bit        (token_bit),
      .token_any        (token_any),
      .encoder_busy     (encoder_busy),
      .add_any          (add_any),
      .block_length     (block_length),
      .rotate_go        (program_rotate_go),
      .rotate_set_fused (program_set_fused),
      .rotation_end     (rotation_end),
      .rotating         (rotating_reg),
      .pulse_start      (pulse_start),
      .pulse_ready      (pulse_ready)
  );

  // ---------------------------------------------------------- rotations
  // Paced rotations step only while no token or pulse is outstanding, and
  // reload rotations only while the window holds the bits of every step in
  // flight.
  assign steps_zero = (steps_left_reg == {STEP_BITS{1'b0}});
  assign ring_finished = ring_done_seen_reg || m_ring_done;
  assign rotation_idle = !ring_step_reg && !m_ring_valid && !token_any && !encoder_busy;
  assign rotation_end = rotating_reg && steps_zero && rotation_idle && ring_finished && pulse_ready;
  assign steps_over = rotating_reg && steps_zero && !ring_start_reg && !ring_step_reg;
  assign pace_ready = rotation_idle && pulse_ready && !pulse_start;
  assign rotate_go = reload_rotate_go || program_rotate_go;

  wire step_now = rotating_reg && !rotate_go && !steps_zero && (!paced || pace_ready) &&
                  (ready || window_stream_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      rotating_reg   <= 1'b0;
      ring_start_reg <= 1'b0;
      ring_step_reg  <= 1'b0;
    end else begin
      ring_start_reg <= rotate_go;
      ring_step_reg  <= step_now;
      if (rotate_go) begin
        rotating_reg <= 1'b1;
      end else if (rotation_end || reload_rotate_stop) begin
        rotating_reg <= 1'b0;
      end
    end
  end

  // rotation settings and step count, set by every start
  always @(posedge clk) begin
    if (rotate_go) begin
      ring_mode_reg      <= ready ? RING_READ : reload_rotate_mode;
      ring_set_fused_reg <= ready ? program_set_fused : reload_rotate_last;
      ring_update_reg    <= !ready && reload_rotate_last;
      ring_done_seen_reg <= 1'b0;
      steps_left_reg     <= STEP_TOTAL;
    end else begin
      ring_done_seen_reg <= ring_done_seen_reg || (rotating_reg && m_ring_done);
      if (step_now) begin
        steps_left_reg <= steps_left_reg - STEP_ONE;
      end
    end
  end

  // -------------------------------------------------------------- outputs
  assign fuse_bits_used   = data_start;
  assign fuse_ready       = ready;
  assign m_ring_start     = ring_start_reg;
  assign m_ring_mode      = ring_mode_reg;
  assign m_ring_set_fused = ring_set_fused_reg;
  assign m_ring_update    = ring_update_reg;
  assign m_ring_step      = ring_step_reg;
  assign m_ring_in        = decoder_bit;

endmodule

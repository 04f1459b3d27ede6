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

  // The reload takes FUSE_BLOCKS * (L + 92) cycles from the first cycle
  // with rst_n high to the first cycle with fuse_ready high, whatever the
  // fuse contents (L = CHAIN_BITS). This holds while hb_rep answers with
  // ring_done at most DRAIN_CYCLES - 1 cycles after the last chain bit.
  localparam integer CHAIN_BITS = chain_length(MEMORIES);
  localparam integer STEP_BITS = $clog2(CHAIN_BITS + 1);
  localparam integer WORD_LAST_INT = FUSE_BITS / 32 - 1;
  localparam integer HEADER_LAST_INT = FUSE_BLOCKS - 1;
  localparam integer FIELD_LAST_INT = HDR_BERGER_LSB - 1;
  localparam integer BERGER_LAST_INT = HDR_BERGER_LSB + 4;
  localparam [STEP_BITS-1:0] STEP_TOTAL = CHAIN_BITS[STEP_BITS-1:0];
  localparam [STEP_BITS-1:0] STEP_ONE = 1;
  localparam [FUSE_WORD_BITS-1:0] WORD_ONE = 1;
  localparam [FUSE_WORD_BITS-1:0] WORD_LAST = WORD_LAST_INT[FUSE_WORD_BITS-1:0];
  localparam [FUSE_WORD_BITS-1:0] HEADER_LAST = HEADER_LAST_INT[FUSE_WORD_BITS-1:0];
  localparam [POS_BITS-1:0] POS_ONE = 1;
  localparam [POS_BITS:0] ARRAY_END = FUSE_BITS[POS_BITS:0];
  localparam [4:0] RELOAD_CYCLES = HB_READ_RELOAD[4:0];
  localparam [4:0] FIELD_LAST = FIELD_LAST_INT[4:0];
  localparam [4:0] BERGER_LAST = BERGER_LAST_INT[4:0];
  localparam [4:0] COMMIT_BIT = HDR_COMMIT[4:0];

  // The reload waits this long after its last step so that a prefetch read
  // started in that cycle has ended, which keeps the reload length fixed.
  localparam integer DRAIN_CYCLES_INT = HB_READ_RELOAD + 2;
  localparam [4:0] DRAIN_CYCLES = DRAIN_CYCLES_INT[4:0];

  // --------------------------------------------------------------- states
  localparam [4:0] ST_DIRECTORY = 5'd0;
  localparam [4:0] ST_LOAD_HEADER = 5'd1;
  localparam [4:0] ST_LOAD_FETCH = 5'd2;
  localparam [4:0] ST_LOAD_ROTATE = 5'd3;
  localparam [4:0] ST_LOAD_DRAIN = 5'd4;
  localparam [4:0] ST_IDLE = 5'd5;
  localparam [4:0] ST_SCAN = 5'd6;
  localparam [4:0] ST_MEASURE = 5'd7;
  localparam [4:0] ST_LENGTH = 5'd8;
  localparam [4:0] ST_DECIDE = 5'd9;
  localparam [4:0] ST_HEADER = 5'd10;
  localparam [4:0] ST_DATA = 5'd11;
  localparam [4:0] ST_CHECK_HEADER = 5'd12;
  localparam [4:0] ST_CHECK_FETCH = 5'd13;
  localparam [4:0] ST_CHECK_DATA = 5'd14;
  localparam [4:0] ST_COMMIT = 5'd15;
  localparam [4:0] ST_COMMIT_WAIT = 5'd16;
  localparam [4:0] ST_FUSED = 5'd17;
  localparam [4:0] ST_FINISH = 5'd18;

  // ------------------------------------------------------------ registers
  reg  [               4:0] state_reg;
  reg  [               4:0] state_next;
  reg                       ready_reg;
  reg                       ready_next;
  reg                       done_reg;
  reg                       done_next;
  reg  [               2:0] status_reg;
  reg  [               2:0] status_next;
  reg  [               2:0] result_reg;
  reg  [               2:0] result_next;
  reg  [               3:0] headers_used_reg;
  reg  [               3:0] headers_used_next;
  reg                       abort_reg;
  reg                       abort_next;
  reg  [FUSE_WORD_BITS-1:0] word_reg;
  reg  [FUSE_WORD_BITS-1:0] word_next;
  reg                       issued_reg;
  reg                       issued_next;
  reg  [               4:0] count_reg;
  reg  [               4:0] count_next;
  reg  [               4:0] berger_reg;
  reg  [               4:0] berger_next;
  reg  [      POS_BITS-1:0] position_reg;
  reg  [      POS_BITS-1:0] position_next;
  reg                       mismatch_reg;
  reg                       mismatch_next;

  // Program window, fixed before the first pulse. Its first data bit is
  // data_start_reg, which is also the first free bit reported.
  reg  [      POS_BITS-1:0] data_start_reg;
  reg  [      POS_BITS-1:0] data_start_next;
  reg                       window_valid_reg;
  reg                       window_valid_next;
  reg  [   HEADER_BITS-1:0] window_header_reg;
  reg  [   HEADER_BITS-1:0] window_header_next;
  reg  [      POS_BITS-1:0] window_end_reg;
  reg  [      POS_BITS-1:0] window_end_next;

  // rotation
  reg                       rotating_reg;
  reg                       rotating_next;
  reg                       ring_start_reg;
  reg                       ring_start_next;
  reg  [               1:0] ring_mode_reg;
  reg  [               1:0] ring_mode_next;
  reg                       ring_set_fused_reg;
  reg                       ring_set_fused_next;
  reg                       ring_update_reg;
  reg                       ring_update_next;
  reg                       ring_step_reg;
  reg                       ring_step_next;
  reg                       ring_done_seen_reg;
  reg                       ring_done_seen_next;
  reg  [     STEP_BITS-1:0] steps_left_reg;
  reg  [     STEP_BITS-1:0] steps_left_next;

  // ---------------------------------------------------------- submodules
  wire                      read_busy;
  wire                      read_sample;
  wire                      read_done;
  wire [              31:0] read_data;
  reg                       read_req;
  reg  [FUSE_WORD_BITS-1:0] read_addr;
  wire [               4:0] read_cycles;

  wire                      pulse_ready;
  reg                       pulse_start;
  reg  [FUSE_ADDR_BITS-1:0] pulse_addr;
  reg                       pulse_want;

  wire                      window_bit_first;
  wire                      window_bit_second;
  wire                      window_have_first;
  wire                      window_have_second;
  wire                      window_full;
  wire                      window_pending;
  wire                      window_req;
  wire [FUSE_WORD_BITS-1:0] window_addr;
  reg                       window_load;
  reg  [FUSE_ADDR_BITS-1:0] window_load_start;
  reg  [      POS_BITS-1:0] window_load_length;
  reg                       window_take_one;
  reg                       window_take_two;
  wire                      window_fetch;

  wire                      decoder_bit;
  // verilator lint_off UNUSEDSIGNAL
  // Observed by the bound checker: the prefetch must keep the decoder fed.
  wire                      decoder_starved;
  // verilator lint_on UNUSEDSIGNAL
  wire                      decoder_take_one;
  wire                      decoder_take_two;
  wire                      decoder_advance;
  reg                       decoder_restart;

  reg                       encoder_restart;
  reg                       encoder_clear;
  reg                       encoder_summarize;
  reg                       token_shift;
  wire                      token_bit;
  wire                      token_any;
  wire                      encoder_busy;
  wire                      add_any;
  wire [      POS_BITS-1:0] block_length;

  reg                       scan_clear;
  wire                      scan_word;
  wire [               3:0] scan_headers_used;
  wire                      scan_free_found;
  wire [   HEADER_BITS-1:0] scan_free_header;
  wire [      POS_BITS-1:0] scan_data_start;

  wire                      stored_valid;
  wire                      stored_committed;
  wire [      POS_BITS-1:0] stored_offset;
  wire [      POS_BITS-1:0] stored_length;

  // ------------------------------------------------------------ read port
  assign read_cycles = !ready_reg ? RELOAD_CYCLES :
                       (fuse_read_cycles == 5'd0 || fuse_read_cycles > RELOAD_CYCLES) ?
                       RELOAD_CYCLES : fuse_read_cycles;

  hb_fuse_read #(
      .FUSE_WORD_BITS(FUSE_WORD_BITS)
  ) u_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (read_req || window_req),
      .req_addr   (window_req ? window_addr : read_addr),
      .req_cycles (read_cycles),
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
      .start_addr      (pulse_addr),
      .pulse_cycles    (fuse_pulse_cycles),
      .ready           (pulse_ready),
      .m_fuse_prog     (m_fuse_prog),
      .m_fuse_prog_addr(m_fuse_prog_addr)
  );

  // ----------------------------------------------------------- bit window
  assign window_fetch = (state_reg == ST_LOAD_FETCH) || (state_reg == ST_LOAD_ROTATE) ||
                        (state_reg == ST_CHECK_FETCH) || (state_reg == ST_CHECK_DATA);

  hb_fuse_window #(
      .FUSE_WORD_BITS(FUSE_WORD_BITS),
      .POS_BITS      (POS_BITS)
  ) u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (window_load),
      .load_start  (window_load_start),
      .load_length (window_load_length),
      .fetch_enable(window_fetch),
      .bit_first   (window_bit_first),
      .bit_second  (window_bit_second),
      .have_first  (window_have_first),
      .have_second (window_have_second),
      .take_one    (window_take_one),
      .take_two    (window_take_two),
      .full        (window_full),
      .pending     (window_pending),
      .rd_req      (window_req),
      .rd_addr     (window_addr),
      .rd_sample   (read_sample),
      .rd_data     (s_fuse_rdata),
      .word        (read_data)
  );

  // -------------------------------------------------------- block decoder
  assign decoder_advance = (state_reg == ST_LOAD_ROTATE) && ring_step_reg;

  hb_fuse_decoder #(
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_decoder (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (decoder_restart),
      .advance    (decoder_advance),
      .chain_bit  (decoder_bit),
      .starved    (decoder_starved),
      .bit_first  (window_bit_first),
      .bit_second (window_bit_second),
      .have_first (window_have_first),
      .have_second(window_have_second),
      .take_one   (decoder_take_one),
      .take_two   (decoder_take_two)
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
      .measure       (state_reg == ST_MEASURE),
      .paced         ((state_reg == ST_DATA) || (state_reg == ST_CHECK_DATA)),
      .summarize     (encoder_summarize),
      .ring_valid    (m_ring_valid),
      .ring_bit      (m_ring_bit),
      .ring_memory   (m_ring_memory),
      .ring_entry_row(m_ring_entry_row),
      .ring_entry    (m_ring_entry),
      .ring_enable   (m_ring_enable),
      .ring_fused    (m_ring_fused),
      .token_bit     (token_bit),
      .token_any     (token_any),
      .token_shift   (token_shift),
      .busy          (encoder_busy),
      .add_any       (add_any),
      .block_length  (block_length)
  );

  // ------------------------------------------------------ directory scan
  assign scan_word = read_done && ((state_reg == ST_DIRECTORY) || (state_reg == ST_SCAN));

  hb_fuse_scan #(
      .FUSE_BITS  (FUSE_BITS),
      .FUSE_BLOCKS(FUSE_BLOCKS),
      .POS_BITS   (POS_BITS)
  ) u_scan (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (scan_clear),
      .word_valid       (scan_word),
      .word_index       (word_reg),
      .word             (read_data),
      .headers_used     (scan_headers_used),
      .free_found       (scan_free_found),
      .free_header      (scan_free_header),
      .data_start       (scan_data_start),
      .word_valid_header(stored_valid),
      .word_committed   (stored_committed),
      .word_offset      (stored_offset),
      .word_length      (stored_length)
  );

  // ---------------------------------------------------------- new header
  wire [HDR_BERGER_LSB-1:0] header_fields = {
    block_length[HB_HDR_FIELD-1:0], data_start_reg[HB_HDR_FIELD-1:0]
  };
  // the Berger field starts at bit 24, so the low three index bits select it
  wire                      header_bit = (count_reg <= FIELD_LAST) ? header_fields[count_reg] :
                                         berger_reg[count_reg[2:0]];
  wire [FUSE_ADDR_BITS-1:0] header_base = {
    {(FUSE_WORD_BITS - HEADER_BITS) {1'b0}}, window_header_reg, 5'd0
  };

  // the read-back header is exact when it is valid, uncommitted and its
  // fields match, because the Berger bits follow from the fields
  wire                      header_match = stored_valid && !stored_committed &&
                                           (stored_offset == data_start_reg) &&
                                           (stored_length == block_length);

  // ------------------------------------------------------- window guard
  wire [POS_BITS-1:0] pulse_position = {{(POS_BITS - FUSE_ADDR_BITS) {1'b0}}, pulse_addr};
  wire pulse_in_header = (pulse_addr[FUSE_ADDR_BITS-1:5] == header_base[FUSE_ADDR_BITS-1:5]);
  wire pulse_in_data = (pulse_position >= data_start_reg) && (pulse_position < window_end_reg);
  wire pulse_allowed = window_valid_reg && (pulse_in_header || pulse_in_data);
  wire [POS_BITS:0] block_end = {1'b0, data_start_reg} + {1'b0, block_length};

  // ---------------------------------------------------------- rotations
  wire rotation_idle = !ring_step_reg && !m_ring_valid && !token_any && !encoder_busy;
  wire                      rotation_end = rotating_reg && (steps_left_reg == {STEP_BITS{1'b0}}) &&
                                           rotation_idle && (ring_done_seen_reg || m_ring_done) &&
                                           pulse_ready;
  wire paced = (state_reg == ST_DATA) || (state_reg == ST_CHECK_DATA);
  wire pace_ready = rotation_idle && pulse_ready && !pulse_start;
  reg rotate_go;
  reg [1:0] rotate_mode;
  reg rotate_set_fused;
  reg rotate_update;

  // ---------------------------------------------------------- controller
  always @* begin
    state_next         = state_reg;
    ready_next         = ready_reg;
    done_next          = 1'b0;
    status_next        = status_reg;
    result_next        = result_reg;
    headers_used_next  = headers_used_reg;
    abort_next         = abort_reg;
    word_next          = word_reg;
    issued_next        = issued_reg;
    count_next         = count_reg;
    berger_next        = berger_reg;
    position_next      = position_reg;
    mismatch_next      = mismatch_reg;
    data_start_next    = data_start_reg;
    window_valid_next  = window_valid_reg;
    window_header_next = window_header_reg;
    window_end_next    = window_end_reg;

    read_req           = 1'b0;
    read_addr          = word_reg;
    pulse_want         = 1'b0;
    pulse_addr         = position_reg[FUSE_ADDR_BITS-1:0];
    window_load        = 1'b0;
    window_load_start  = data_start_reg[FUSE_ADDR_BITS-1:0];
    window_load_length = block_length;
    window_take_one    = 1'b0;
    window_take_two    = 1'b0;
    decoder_restart    = 1'b0;
    encoder_restart    = 1'b0;
    encoder_clear      = 1'b0;
    encoder_summarize  = 1'b0;
    token_shift        = 1'b0;
    scan_clear         = 1'b0;
    rotate_go          = 1'b0;
    rotate_mode        = RING_READ;
    rotate_set_fused   = 1'b0;
    rotate_update      = 1'b0;

    if (fuse_abort && ready_reg && (state_reg != ST_IDLE)) begin
      abort_next = 1'b1;
    end

    case (state_reg)
      // reload: directory
      ST_DIRECTORY: begin
        read_req    = !issued_reg;
        issued_next = 1'b1;
        if (read_done) begin
          issued_next = 1'b0;
          word_next   = word_reg + WORD_ONE;
          if (word_reg == HEADER_LAST) begin
            word_next  = {FUSE_WORD_BITS{1'b0}};
            state_next = ST_LOAD_HEADER;
          end
        end
      end

      // reload: header of the slot, then its block
      ST_LOAD_HEADER: begin
        read_req          = !issued_reg;
        issued_next       = 1'b1;
        headers_used_next = scan_headers_used;
        data_start_next   = scan_data_start;
        if (read_done) begin
          issued_next = 1'b0;
          window_load = 1'b1;
          if (stored_valid && stored_committed) begin
            window_load_start  = stored_offset[FUSE_ADDR_BITS-1:0];
            window_load_length = stored_length;
          end else begin
            window_load_start  = {FUSE_ADDR_BITS{1'b0}};
            window_load_length = {POS_BITS{1'b0}};
          end
          state_next = ST_LOAD_FETCH;
        end
      end

      ST_LOAD_FETCH: begin
        if (window_full) begin
          rotate_go        = 1'b1;
          rotate_mode      = (word_reg == {FUSE_WORD_BITS{1'b0}}) ? RING_LOAD : RING_MERGE;
          rotate_set_fused = (word_reg == HEADER_LAST);
          rotate_update    = (word_reg == HEADER_LAST);
          decoder_restart  = 1'b1;
          state_next       = ST_LOAD_ROTATE;
        end
      end

      ST_LOAD_ROTATE: begin
        window_take_one = decoder_take_one;
        window_take_two = decoder_take_two;
        if (rotating_reg && !ring_start_reg && !ring_step_reg &&
            (steps_left_reg == {STEP_BITS{1'b0}})) begin
          count_next = 5'd0;
          state_next = ST_LOAD_DRAIN;
        end
      end

      ST_LOAD_DRAIN: begin
        if (count_reg != DRAIN_CYCLES) begin
          count_next = count_reg + 5'd1;
        end else if ((ring_done_seen_reg || m_ring_done) && !read_busy && !window_pending) begin
          if (word_reg == HEADER_LAST) begin
            ready_next = 1'b1;
            state_next = ST_IDLE;
          end else begin
            word_next  = word_reg + WORD_ONE;
            state_next = ST_LOAD_HEADER;
          end
        end
      end

      // programming: directory and data area
      ST_IDLE: begin
        if (fuse_prog_start) begin
          abort_next        = 1'b0;
          word_next         = {FUSE_WORD_BITS{1'b0}};
          issued_next       = 1'b0;
          window_valid_next = 1'b0;
          scan_clear        = 1'b1;
          state_next        = ST_SCAN;
        end
      end

      ST_SCAN: begin
        read_req    = !issued_reg;
        issued_next = 1'b1;
        if (read_done) begin
          issued_next = 1'b0;
          word_next   = word_reg + WORD_ONE;
          if (abort_reg || fuse_abort) begin
            result_next = FST_ABORTED;
            state_next  = ST_FINISH;
          end else if (word_reg == WORD_LAST) begin
            rotate_go       = 1'b1;
            encoder_restart = 1'b1;
            encoder_clear   = 1'b1;
            state_next      = ST_MEASURE;
          end
        end
      end

      // programming: entries to add and the block length
      ST_MEASURE: begin
        headers_used_next = scan_headers_used;
        data_start_next   = scan_data_start;
        if (rotation_end) begin
          encoder_summarize = 1'b1;
          state_next        = ST_LENGTH;
        end
      end

      ST_LENGTH: begin
        if (!encoder_busy) begin
          state_next = ST_DECIDE;
        end
      end

      ST_DECIDE: begin
        count_next  = 5'd0;
        berger_next = 5'd0;
        if (abort_reg) begin
          result_next = FST_ABORTED;
          state_next  = ST_FINISH;
        end else if (!add_any) begin
          result_next = FST_NOTHING;
          state_next  = ST_FINISH;
        end else if (!scan_free_found || (block_end > ARRAY_END)) begin
          result_next = FST_FULL;
          state_next  = ST_FINISH;
        end else begin
          window_valid_next  = 1'b1;
          window_header_next = scan_free_header;
          window_end_next    = block_end[POS_BITS-1:0];
          state_next         = ST_HEADER;
        end
      end

      // programming: header fields, then their zero count, one pulse per one
      ST_HEADER: begin
        pulse_addr = header_base | {{(FUSE_ADDR_BITS - 5) {1'b0}}, count_reg};
        if (abort_reg) begin
          result_next = FST_ABORTED;
          state_next  = ST_FINISH;
        end else if (!header_bit || pulse_ready) begin
          pulse_want = header_bit;
          count_next = count_reg + 5'd1;
          if (count_reg <= FIELD_LAST && !header_bit) begin
            berger_next = berger_reg + 5'd1;
          end
          if (count_reg == BERGER_LAST) begin
            rotate_go       = 1'b1;
            encoder_restart = 1'b1;
            position_next   = data_start_reg;
            state_next      = ST_DATA;
          end
        end
      end

      // programming: data in a paced rotation
      ST_DATA: begin
        if (token_any && (!token_bit || abort_reg || pulse_ready)) begin
          pulse_want    = token_bit && !abort_reg;
          token_shift   = 1'b1;
          position_next = position_reg + POS_ONE;
        end
        if (rotation_end) begin
          issued_next = 1'b0;
          result_next = FST_ABORTED;
          state_next  = abort_reg ? ST_FINISH : ST_CHECK_HEADER;
        end
      end

      // verify: header word
      ST_CHECK_HEADER: begin
        read_req    = !issued_reg;
        read_addr   = {{(FUSE_WORD_BITS - HEADER_BITS) {1'b0}}, window_header_reg};
        issued_next = 1'b1;
        if (read_done) begin
          issued_next = 1'b0;
          if (!header_match) begin
            result_next = FST_VERIFY;
            state_next  = ST_FINISH;
          end else if (abort_reg || fuse_abort) begin
            result_next = FST_ABORTED;
            state_next  = ST_FINISH;
          end else begin
            window_load = 1'b1;
            state_next  = ST_CHECK_FETCH;
          end
        end
      end

      // verify: data against a regenerated stream
      ST_CHECK_FETCH: begin
        if (window_full) begin
          rotate_go       = 1'b1;
          encoder_restart = 1'b1;
          position_next   = data_start_reg;
          mismatch_next   = 1'b0;
          state_next      = ST_CHECK_DATA;
        end
      end

      ST_CHECK_DATA: begin
        if (token_any && (abort_reg || window_have_first)) begin
          token_shift     = 1'b1;
          window_take_one = 1'b1;
          position_next   = position_reg + POS_ONE;
          if (!abort_reg && (token_bit != window_bit_first)) begin
            mismatch_next = 1'b1;
          end
        end
        if (rotation_end && !window_pending) begin
          if (abort_reg) begin
            result_next = FST_ABORTED;
            state_next  = ST_FINISH;
          end else if (mismatch_reg || (position_reg != window_end_reg)) begin
            result_next = FST_VERIFY;
            state_next  = ST_FINISH;
          end else begin
            state_next = ST_COMMIT;
          end
        end
      end

      // commit, then mark the entries fused
      ST_COMMIT: begin
        pulse_addr = header_base | {{(FUSE_ADDR_BITS - 5) {1'b0}}, COMMIT_BIT};
        if (abort_reg) begin
          result_next = FST_ABORTED;
          state_next  = ST_FINISH;
        end else if (pulse_ready && !read_busy) begin
          // a verify prefetch can still be reading here, and the array
          // never takes a read and a pulse together
          pulse_want = 1'b1;
          state_next = ST_COMMIT_WAIT;
        end
      end

      ST_COMMIT_WAIT: begin
        if (pulse_ready && !pulse_start) begin
          rotate_go        = 1'b1;
          rotate_set_fused = 1'b1;
          state_next       = ST_FUSED;
        end
      end

      ST_FUSED: begin
        if (rotation_end) begin
          result_next = FST_COMMITTED;
          state_next  = ST_FINISH;
        end
      end

      ST_FINISH: begin
        if (!read_busy && !read_done && pulse_ready && !rotating_reg) begin
          status_next       = result_reg;
          done_next         = 1'b1;
          window_valid_next = 1'b0;
          state_next        = ST_IDLE;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase

    pulse_start = pulse_want && pulse_allowed;
  end

  // -------------------------------------------------------- ring control
  always @* begin
    rotating_next       = rotating_reg;
    ring_start_next     = 1'b0;
    ring_mode_next      = ring_mode_reg;
    ring_set_fused_next = ring_set_fused_reg;
    ring_update_next    = ring_update_reg;
    ring_step_next      = 1'b0;
    ring_done_seen_next = ring_done_seen_reg || (rotating_reg && m_ring_done);
    steps_left_next     = steps_left_reg;

    if (rotate_go) begin
      rotating_next       = 1'b1;
      ring_start_next     = 1'b1;
      ring_mode_next      = rotate_mode;
      ring_set_fused_next = rotate_set_fused;
      ring_update_next    = rotate_update;
      ring_done_seen_next = 1'b0;
      steps_left_next     = STEP_TOTAL;
    end else if (rotating_reg) begin
      if (steps_left_reg != {STEP_BITS{1'b0}} && (!paced || pace_ready)) begin
        ring_step_next  = 1'b1;
        steps_left_next = steps_left_reg - STEP_ONE;
      end
      if (rotation_end || ((state_reg == ST_LOAD_DRAIN) && (state_next != ST_LOAD_DRAIN))) begin
        rotating_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg          <= ST_DIRECTORY;
      ready_reg          <= 1'b0;
      done_reg           <= 1'b0;
      status_reg         <= FST_IDLE;
      result_reg         <= FST_IDLE;
      headers_used_reg   <= 4'd0;
      abort_reg          <= 1'b0;
      word_reg           <= {FUSE_WORD_BITS{1'b0}};
      issued_reg         <= 1'b0;
      count_reg          <= 5'd0;
      mismatch_reg       <= 1'b0;
      data_start_reg     <= {POS_BITS{1'b0}};
      window_valid_reg   <= 1'b0;
      rotating_reg       <= 1'b0;
      ring_start_reg     <= 1'b0;
      ring_mode_reg      <= RING_READ;
      ring_set_fused_reg <= 1'b0;
      ring_update_reg    <= 1'b0;
      ring_step_reg      <= 1'b0;
      ring_done_seen_reg <= 1'b0;
      steps_left_reg     <= {STEP_BITS{1'b0}};
    end else begin
      state_reg          <= state_next;
      ready_reg          <= ready_next;
      done_reg           <= done_next;
      status_reg         <= status_next;
      result_reg         <= result_next;
      headers_used_reg   <= headers_used_next;
      abort_reg          <= abort_next;
      word_reg           <= word_next;
      issued_reg         <= issued_next;
      count_reg          <= count_next;
      mismatch_reg       <= mismatch_next;
      data_start_reg     <= data_start_next;
      window_valid_reg   <= window_valid_next;
      rotating_reg       <= rotating_next;
      ring_start_reg     <= ring_start_next;
      ring_mode_reg      <= ring_mode_next;
      ring_set_fused_reg <= ring_set_fused_next;
      ring_update_reg    <= ring_update_next;
      ring_step_reg      <= ring_step_next;
      ring_done_seen_reg <= ring_done_seen_next;
      steps_left_reg     <= steps_left_next;
    end
  end

  // datapath, written before use
  always @(posedge clk) begin
    position_reg      <= position_next;
    berger_reg        <= berger_next;
    window_header_reg <= window_header_next;
    window_end_reg    <= window_end_next;
  end

  // -------------------------------------------------------------- outputs
  assign fuse_prog_done    = done_reg;
  assign fuse_status       = status_reg;
  assign fuse_headers_used = headers_used_reg;
  assign fuse_bits_used    = data_start_reg;
  assign fuse_ready        = ready_reg;
  assign m_ring_start      = ring_start_reg;
  assign m_ring_mode       = ring_mode_reg;
  assign m_ring_set_fused  = ring_set_fused_reg;
  assign m_ring_update     = ring_update_reg;
  assign m_ring_step       = ring_step_reg;
  assign m_ring_in         = decoder_bit;

endmodule

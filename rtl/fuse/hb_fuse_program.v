// =============================================================================
// hb_fuse_program.v : fuse block programming and verify sequencer
// =============================================================================

module hb_fuse_program #(
    parameter integer FUSE_BITS   = 4096,
    parameter integer FUSE_BLOCKS = 4,
    parameter integer POS_BITS    = 13
) (
    input wire clk,
    input wire rst_n,

    // control and status
    input  wire       ready,
    input  wire       fuse_prog_start,
    input  wire       fuse_abort,
    output wire       fuse_prog_done,
    output wire [2:0] fuse_status,

    // read port
    output wire                         read_req,
    output wire [$clog2(FUSE_BITS)-6:0] read_addr,
    input  wire [$clog2(FUSE_BITS)-6:0] read_last_addr,
    input  wire                         read_busy,
    input  wire                         read_done,

    // directory
    output wire                                                     scan_clear,
    output wire                                                     scan_word,
    output wire                                                     publish,
    input  wire                                                     free_found,
    input  wire [((FUSE_BLOCKS > 1) ? $clog2(FUSE_BLOCKS) : 1)-1:0] free_header,
    input  wire [                                     POS_BITS-1:0] data_start,
    input  wire                                                     stored_valid,
    input  wire                                                     stored_committed,
    input  wire [                                     POS_BITS-1:0] stored_offset,
    input  wire [                                     POS_BITS-1:0] stored_length,

    // window
    output wire                window_valid,
    output wire                window_load,
    output wire                window_load_end,
    output wire [POS_BITS-1:0] window_start,
    output wire [POS_BITS-1:0] window_stop,
    output wire                window_fetch,
    output wire                window_take,
    input  wire [         4:0] window_index,
    input  wire                window_inside,
    input  wire                window_bit,
    input  wire                window_have,
    input  wire                window_full,
    input  wire                window_pending,

    // encoder
    output wire                encoder_restart,
    output wire                encoder_clear,
    output wire                encoder_summarize,
    output wire                measure,
    output wire                paced,
    output wire                token_shift,
    input  wire                token_bit,
    input  wire                token_any,
    input  wire                encoder_busy,
    input  wire                add_any,
    input  wire [POS_BITS-1:0] block_length,

    // rotation
    output wire rotate_go,
    output wire rotate_set_fused,
    input  wire rotation_end,
    input  wire rotating,

    // pulse timer
    output wire pulse_start,
    input  wire pulse_ready
);

  // verilator lint_off UNUSEDPARAM
  // Shared codes, only the status codes and header fields are used.
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer FUSE_WORD_BITS = $clog2(FUSE_BITS) - 5;
  localparam integer HEADER_BITS = (FUSE_BLOCKS > 1) ? $clog2(FUSE_BLOCKS) : 1;
  localparam integer WORD_LAST_INT = FUSE_BITS / 32 - 1;
  localparam integer FIELD_LAST_INT = HDR_BERGER_LSB - 1;
  localparam integer BERGER_LAST_INT = HDR_BERGER_LSB + 4;
  localparam [FUSE_WORD_BITS-1:0] WORD_LAST = WORD_LAST_INT[FUSE_WORD_BITS-1:0];
  localparam [FUSE_WORD_BITS-1:0] WORD_ONE = 1;
  localparam [POS_BITS:0] ARRAY_END = FUSE_BITS[POS_BITS:0];
  localparam [4:0] FIELD_LAST = FIELD_LAST_INT[4:0];
  localparam [4:0] BERGER_LAST = BERGER_LAST_INT[4:0];
  localparam [4:0] COMMIT_BIT = HDR_COMMIT[4:0];

  // --------------------------------------------------------------- states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SCAN = 4'd1;
  localparam [3:0] ST_MEASURE = 4'd2;
  localparam [3:0] ST_LENGTH = 4'd3;
  localparam [3:0] ST_DECIDE = 4'd4;
  localparam [3:0] ST_HEADER = 4'd5;
  localparam [3:0] ST_DATA = 4'd6;
  localparam [3:0] ST_CHECK_HEADER = 4'd7;
  localparam [3:0] ST_CHECK_FETCH = 4'd8;
  localparam [3:0] ST_CHECK_DATA = 4'd9;
  localparam [3:0] ST_COMMIT = 4'd10;
  localparam [3:0] ST_COMMIT_WAIT = 4'd11;
  localparam [3:0] ST_FUSED = 4'd12;
  localparam [3:0] ST_FINISH = 4'd13;

  // ------------------------------------------------------------ registers
  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg       done_reg;
  reg       done_next;
  reg [2:0] status_reg;
  reg [2:0] status_next;
  reg       abort_reg;
  reg       abort_next;
  reg       window_valid_reg;
  reg       window_valid_next;
  reg [2:0] result_reg;
  reg [2:0] result_next;
  reg       first_reg;
  reg       first_next;
  reg [4:0] berger_reg;
  reg [4:0] berger_next;
  reg       mismatch_reg;
  reg       mismatch_next;

  // ------------------------------------------------------------- requests
  reg       read_req_comb;
  reg       scan_clear_comb;
  reg       publish_comb;
  reg       load_comb;
  reg       load_end_comb;
  reg [1:0] load_select;
  reg       take_comb;
  reg       restart_comb;
  reg       clear_comb;
  reg       summarize_comb;
  reg       shift_comb;
  reg       rotate_comb;
  reg       set_fused_comb;
  reg       pulse_want;

  localparam [1:0] LOAD_HEADER = 2'd0;
  localparam [1:0] LOAD_DATA = 2'd1;
  localparam [1:0] LOAD_COMMIT = 2'd2;

  // ---------------------------------------------------------- new header
  wire [HEADER_BITS-1:0] header = free_header;
  wire [4:0] header_index = window_index;
  wire [HDR_BERGER_LSB-1:0] header_fields = {
    block_length[HB_HDR_FIELD-1:0], data_start[HB_HDR_FIELD-1:0]
  };
  // the Berger field starts at bit 24, so the low three index bits select it
  wire header_bit = (header_index <= FIELD_LAST) ? header_fields[header_index] :
                    berger_reg[header_index[2:0]];
  wire [POS_BITS-1:0] header_base = {{(POS_BITS - HEADER_BITS - 5) {1'b0}}, header, 5'd0};

  // the read-back header is exact when it is valid, uncommitted and its
  // fields match, because the Berger bits follow from the fields
  wire header_match = stored_valid && !stored_committed && (stored_offset == data_start) &&
                      (stored_length == block_length);

  wire [POS_BITS:0] block_end = {1'b0, data_start} + {1'b0, block_length};
  wire read_idle = !read_busy && !read_done;

  // ---------------------------------------------------------- controller
  always @* begin
    state_next        = state_reg;
    done_next         = 1'b0;
    status_next       = status_reg;
    abort_next        = abort_reg;
    window_valid_next = window_valid_reg;
    result_next       = result_reg;
    first_next        = first_reg;
    berger_next       = berger_reg;
    mismatch_next     = mismatch_reg;

    read_req_comb     = 1'b0;
    scan_clear_comb   = 1'b0;
    publish_comb      = 1'b0;
    load_comb         = 1'b0;
    load_end_comb     = 1'b0;
    load_select       = LOAD_DATA;
    take_comb         = 1'b0;
    restart_comb      = 1'b0;
    clear_comb        = 1'b0;
    summarize_comb    = 1'b0;
    shift_comb        = 1'b0;
    rotate_comb       = 1'b0;
    set_fused_comb    = 1'b0;
    pulse_want        = 1'b0;

    if (fuse_abort && (state_reg != ST_IDLE)) begin
      abort_next = 1'b1;
    end

    case (state_reg)
      // directory and data area, from word 0 up
      ST_IDLE: begin
        if (fuse_prog_start && ready) begin
          abort_next        = 1'b0;
          first_next        = 1'b1;
          window_valid_next = 1'b0;
          scan_clear_comb   = 1'b1;
          state_next        = ST_SCAN;
        end
      end

      ST_SCAN: begin
        read_req_comb = read_idle;
        if (read_idle) begin
          first_next = 1'b0;
        end
        if (read_done) begin
          if (abort_reg || fuse_abort) begin
            result_next = FST_ABORTED;
            state_next  = ST_FINISH;
          end else if (read_last_addr == WORD_LAST) begin
            rotate_comb  = 1'b1;
            restart_comb = 1'b1;
            clear_comb   = 1'b1;
            state_next   = ST_MEASURE;
          end
        end
      end

      // entries to add and the block length
      ST_MEASURE: begin
        publish_comb = 1'b1;
        if (rotation_end) begin
          summarize_comb = 1'b1;
          state_next     = ST_LENGTH;
        end
      end

      ST_LENGTH: begin
        if (!encoder_busy) begin
          state_next = ST_DECIDE;
        end
      end

      ST_DECIDE: begin
        berger_next = 5'd0;
        if (abort_reg) begin
          result_next = FST_ABORTED;
          state_next  = ST_FINISH;
        end else if (!add_any) begin
          result_next = FST_NOTHING;
          state_next  = ST_FINISH;
        end else if (!free_found || (block_end > ARRAY_END)) begin
          result_next = FST_FULL;
          state_next  = ST_FINISH;
        end else begin
          window_valid_next = 1'b1;
          load_comb         = 1'b1;
          load_end_comb     = 1'b1;
          load_select       = LOAD_HEADER;
          state_next        = ST_HEADER;
        end
      end

      // header fields, then their zero count, one pulse per one
      ST_HEADER: begin
        if (abort_reg) begin
          result_next = FST_ABORTED;
          state_next  = ST_FINISH;
        end else if (!header_bit || pulse_ready) begin
          pulse_want = header_bit;
          take_comb  = 1'b1;
          if (header_index <= FIELD_LAST && !header_bit) begin
            berger_next = berger_reg + 5'd1;
          end
          if (header_index == BERGER_LAST) begin
            rotate_comb  = 1'b1;
            restart_comb = 1'b1;
            load_comb    = 1'b1;
            state_next   = ST_DATA;
          end
        end
      end

      // data in a paced rotation
      ST_DATA: begin
        if (token_any && (!token_bit || abort_reg || pulse_ready)) begin
          pulse_want = token_bit && !abort_reg;
          shift_comb = 1'b1;
          take_comb  = 1'b1;
        end
        if (rotation_end) begin
          result_next = FST_ABORTED;
          state_next  = abort_reg ? ST_FINISH : ST_CHECK_HEADER;
        end
      end

      // verify: header word
      ST_CHECK_HEADER: begin
        read_req_comb = read_idle;
        if (read_done) begin
          if (!header_match) begin
            result_next = FST_VERIFY;
            state_next  = ST_FINISH;
          end else if (abort_reg || fuse_abort) begin
            result_next = FST_ABORTED;
            state_next  = ST_FINISH;
          end else begin
            load_comb  = 1'b1;
            state_next = ST_CHECK_FETCH;
          end
        end
      end

      // verify: data against a regenerated stream
      ST_CHECK_FETCH: begin
        if (window_full) begin
          rotate_comb   = 1'b1;
          restart_comb  = 1'b1;
          mismatch_next = 1'b0;
          state_next    = ST_CHECK_DATA;
        end
      end

      // A stream longer than the block reads past the window end, and one
      // that is shorter leaves the position inside it. A prefetch that is
      // still reading when the rotation ends is waited for after it, so the
      // end is also taken from the idle rotation.
      ST_CHECK_DATA: begin
        if (token_any && (abort_reg || window_have)) begin
          shift_comb = 1'b1;
          take_comb  = 1'b1;
          if (!abort_reg && (!window_inside || (token_bit != window_bit))) begin
            mismatch_next = 1'b1;
          end
        end
        if ((rotation_end || !rotating) && !window_pending) begin
          if (abort_reg) begin
            result_next = FST_ABORTED;
            state_next  = ST_FINISH;
          end else if (mismatch_reg || window_inside) begin
            result_next = FST_VERIFY;
            state_next  = ST_FINISH;
          end else begin
            load_comb   = 1'b1;
            load_select = LOAD_COMMIT;
            state_next  = ST_COMMIT;
          end
        end
      end

      // commit, then mark the entries fused
      ST_COMMIT: begin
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
        if (pulse_ready) begin
          rotate_comb    = 1'b1;
          set_fused_comb = 1'b1;
          state_next     = ST_FUSED;
        end
      end

      ST_FUSED: begin
        if (rotation_end) begin
          result_next = FST_COMMITTED;
          state_next  = ST_FINISH;
        end
      end

      ST_FINISH: begin
        if (read_idle && pulse_ready && !rotating) begin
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
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_IDLE;
      done_reg         <= 1'b0;
      status_reg       <= FST_IDLE;
      abort_reg        <= 1'b0;
      window_valid_reg <= 1'b0;
    end else begin
      state_reg        <= state_next;
      done_reg         <= done_next;
      status_reg       <= status_next;
      abort_reg        <= abort_next;
      window_valid_reg <= window_valid_next;
    end
  end

  // result, scan and header flags, set before use
  always @(posedge clk) begin
    result_reg   <= result_next;
    first_reg    <= first_next;
    berger_reg   <= berger_next;
    mismatch_reg <= mismatch_next;
  end

  // -------------------------------------------------------------- outputs
  // Pulses are issued at the window position, which runs from the header
  // word's first bit or from the data start and never passes the data end,
  // so a pulse is only let through while the position is inside the window.
  assign pulse_start = pulse_want && window_valid_reg && window_inside;

  assign fuse_prog_done = done_reg;
  assign fuse_status = status_reg;
  assign read_req = read_req_comb;
  assign read_addr         = (state_reg == ST_CHECK_HEADER) ?
                             {{(FUSE_WORD_BITS - HEADER_BITS) {1'b0}}, header} :
                             first_reg ? {FUSE_WORD_BITS{1'b0}} : read_last_addr + WORD_ONE;
  assign scan_clear = scan_clear_comb;
  assign scan_word = read_done && (state_reg == ST_SCAN);
  assign publish = publish_comb;

  assign window_valid = window_valid_reg;
  assign window_load = load_comb;
  assign window_load_end = load_end_comb;
  assign window_start      = (load_select == LOAD_DATA) ? data_start :
                             header_base | ((load_select == LOAD_COMMIT) ?
                                            {{(POS_BITS - 5) {1'b0}}, COMMIT_BIT} :
                                            {POS_BITS{1'b0}});
  assign window_stop = block_end[POS_BITS-1:0];
  assign window_fetch = (state_reg == ST_CHECK_FETCH) || (state_reg == ST_CHECK_DATA);
  assign window_take = take_comb;

  assign encoder_restart = restart_comb;
  assign encoder_clear = clear_comb;
  assign encoder_summarize = summarize_comb;
  assign measure = (state_reg == ST_MEASURE);
  assign paced = (state_reg == ST_DATA) || (state_reg == ST_CHECK_DATA);
  assign token_shift = shift_comb;
  assign rotate_go = rotate_comb;
  assign rotate_set_fused = set_fused_comb;

endmodule

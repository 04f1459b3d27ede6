// =============================================================================
// hb_csr_seq.v : group sequencer and session counters
// =============================================================================

module hb_csr_seq #(
    parameter integer MEMORIES = 16
) (
    input wire clk,
    input wire rst_n,

    // session control
    input  wire                                               session_start,
    input  wire                                               abort_request,
    input  wire                                               test_only,
    input  wire                                               fuse_prog,
    input  wire [                               MEMORIES-1:0] mem_mask,
    output wire                                               busy,
    output wire                                               status_done,
    output wire                                               status_error,
    output wire [                                        2:0] status_phase,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] status_memory,
    output wire                                               done_event,
    output wire                                               error_event,
    output wire [                                       15:0] latency,
    output wire [                                       31:0] stalls,
    output wire [                            MEMORIES*14-1:0] results,
    output wire [                                       23:0] fails,

    // hb_bist
    output wire                                               bist_start,
    output wire                                               bist_array,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] bist_memory,
    output wire                                               bist_abort,
    input  wire                                               bist_done,
    input  wire                                               bist_last_issue,

    // hb_cmp
    output wire cmp_log_clear,
    output wire cmp_flush,
    input  wire cmp_idle,
    input  wire cmp_fail_word,
    input  wire cmp_stall_cycle,

    // hb_fc
    output wire                                               fc_seed_start,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] fc_memory,
    input  wire                                               fc_seed_done,
    input  wire                                               fc_collect_done,
    input  wire                                               fc_aborted,
    input  wire [                                        2:0] fc_reason,

    // hb_ra
    output wire ra_start,
    output wire ra_abort,
    input  wire ra_done,
    input  wire ra_repairable,
    input  wire ra_has_new,

    // hb_rep
    output wire                                               rep_start,
    output wire                                               rep_cmd,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] rep_memory,
    input  wire                                               rep_done,
    // At most five entries of a kind, so the top bit of a count is zero.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [                                        3:0] rep_rows_used,
    input  wire [                                        3:0] rep_cols_used,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [                                        3:0] rep_unfused,

    // hb_fuse
    output wire       fuse_prog_start,
    output wire       fuse_abort,
    input  wire       fuse_prog_done,
    input  wire [2:0] fuse_status
);

  // Shared codes, only some used here.
  // verilator lint_off UNUSEDPARAM
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer CODE_BITS = 4;
  localparam integer LINES_BITS = 3;
  localparam integer UNFUSED_BITS = 4;
  localparam integer ENTRY_BITS = CODE_BITS + 2 * LINES_BITS + UNFUSED_BITS;
  localparam integer FAILS_BITS = 24;
  localparam integer LATENCY_BITS = 16;
  localparam integer STALLS_BITS = 32;
  localparam integer SETTLE_BITS = 2;
  localparam [LATENCY_BITS-1:0] LATENCY_START = 16'd2;

  // The compare stage reports idle from its own registers, so a word that
  // left hb_bist in its last cycle may not show yet. Hold off the idle check
  // for a few cycles after bist_done.
  localparam [SETTLE_BITS-1:0] SETTLE_CYCLES = 2'd3;

  localparam integer LAST_INDEX = MEMORIES - 1;
  localparam [MEM_BITS-1:0] LAST_MEMORY = LAST_INDEX[MEM_BITS-1:0];

  // ---------------------------------------------------------------- states
  localparam integer STATE_BITS = 4;
  localparam [STATE_BITS-1:0] S_IDLE = 4'd0;
  localparam [STATE_BITS-1:0] S_SCAN = 4'd1;
  localparam [STATE_BITS-1:0] S_CAPTURE = 4'd2;
  localparam [STATE_BITS-1:0] S_LOG_CLEAR = 4'd3;
  localparam [STATE_BITS-1:0] S_SPARE = 4'd4;
  localparam [STATE_BITS-1:0] S_DRAIN = 4'd5;
  localparam [STATE_BITS-1:0] S_SEED = 4'd6;
  localparam [STATE_BITS-1:0] S_ARRAY = 4'd7;
  localparam [STATE_BITS-1:0] S_FLUSH = 4'd8;
  localparam [STATE_BITS-1:0] S_ANALYZE = 4'd9;
  localparam [STATE_BITS-1:0] S_WRITE = 4'd10;
  localparam [STATE_BITS-1:0] S_FINISH = 4'd11;
  localparam [STATE_BITS-1:0] S_FUSE = 4'd12;
  localparam [STATE_BITS-1:0] S_END = 4'd13;

  // ---------------------------------------------------------- STATUS.PHASE
  localparam [2:0] STEP_IDLE = 3'd0;
  localparam [2:0] STEP_CAPTURE = 3'd1;
  localparam [2:0] STEP_SPARE = 3'd2;
  localparam [2:0] STEP_SEED = 3'd3;
  localparam [2:0] STEP_ARRAY = 3'd4;
  localparam [2:0] STEP_ANALYZE = 3'd5;
  localparam [2:0] STEP_WRITE = 3'd6;
  localparam [2:0] STEP_FUSE = 3'd7;

  // ------------------------------------------------------------ result codes
  // STATE and REASON are kept as one code. Bit 3 marks UNREPAIRABLE with the
  // reason in bits 2:0, otherwise bits 2:0 hold the state and the reason is
  // zero. Code 0 is NOT_RUN.
  localparam [CODE_BITS-1:0] CODE_NOT_RUN = {1'b0, RES_NOT_RUN};
  localparam [CODE_BITS-1:0] CODE_PASS = {1'b0, RES_PASS};
  localparam [CODE_BITS-1:0] CODE_REPAIRED = {1'b0, RES_REPAIRED};
  localparam [CODE_BITS-1:0] CODE_ABORTED = {1'b0, RES_ABORTED};
  localparam [CODE_BITS-1:0] CODE_FAILED = {1'b0, RES_FAILED};
  localparam [CODE_BITS-1:0] CODE_NO_SOLUTION = {1'b1, WHY_NO_SOLUTION};

  // ------------------------------------------------------------ registers
  reg [STATE_BITS-1:0] state_reg;
  reg [MEM_BITS-1:0] memory_reg;
  reg [2:0] phase_reg;
  reg abort_pending_reg;
  reg abort_sent_reg;
  reg bist_seen_reg;
  reg fc_seen_reg;
  reg [SETTLE_BITS-1:0] settle_reg;
  reg [CODE_BITS-1:0] code_reg;
  reg error_any_reg;
  reg done_reg;
  reg error_reg;
  reg done_event_reg;

  reg bist_start_reg;
  reg bist_array_reg;
  reg bist_abort_reg;
  reg log_clear_reg;
  reg flush_reg;
  reg seed_start_reg;
  reg ra_start_reg;
  reg ra_abort_reg;
  reg rep_start_reg;
  reg rep_cmd_reg;
  reg fuse_start_reg;
  reg fuse_abort_reg;

  reg timing_reg;
  reg [LATENCY_BITS-1:0] latency_reg;
  reg [STALLS_BITS-1:0] stalls_reg;
  reg [FAILS_BITS-1:0] count_reg;
  reg fails_shown_reg;
  reg memory_failed_reg;
  reg [MEMORIES*CODE_BITS-1:0] codes_reg;
  reg [MEMORIES*(ENTRY_BITS-CODE_BITS)-1:0] lines_reg;

  reg [STATE_BITS-1:0] state_next;
  reg [MEM_BITS-1:0] memory_next;
  reg [2:0] phase_next;
  reg abort_pending_next;
  reg abort_sent_next;
  reg bist_seen_next;
  reg fc_seen_next;
  reg [SETTLE_BITS-1:0] settle_next;
  reg [CODE_BITS-1:0] code_next;
  reg error_any_next;
  reg done_next;
  reg error_next;
  reg done_event_next;
  reg result_write;

  reg bist_start_next;
  reg bist_array_next;
  reg bist_abort_next;
  reg log_clear_next;
  reg flush_next;
  reg seed_start_next;
  reg ra_start_next;
  reg ra_abort_next;
  reg rep_start_next;
  reg rep_cmd_next;
  reg fuse_start_next;
  reg fuse_abort_next;

  // ---------------------------------------------------------- helpers
  wire memory_enabled = mem_mask[memory_reg];
  wire memory_last = (memory_reg == LAST_MEMORY);
  wire bist_over = bist_seen_reg | bist_done;

  // An array phase without operations ends with no last word, so the
  // collector never finishes it. bist_done comes without bist_last_issue
  // only then, because an abort leaves S_ARRAY before it.
  wire bist_empty = bist_done & ~bist_last_issue;
  wire fc_over = fc_seen_reg | fc_collect_done | bist_empty;
  wire settled = (settle_reg == {SETTLE_BITS{1'b0}});
  wire want_fuse = fuse_prog & ~test_only;
  wire fuse_bad = (fuse_status == FST_VERIFY) | (fuse_status == FST_FULL);

  // A word counted in the last drain cycle still fails the memory.
  wire any_fail = memory_failed_reg | cmp_fail_word;
  wire [CODE_BITS-1:0] test_code = any_fail ? CODE_FAILED : CODE_PASS;

  // Every memory outside test-only mode has been captured when it finishes.
  wire [ENTRY_BITS-CODE_BITS-1:0] lines_word = test_only ?
      {(ENTRY_BITS - CODE_BITS) {1'b0}} :
      {rep_unfused, rep_cols_used[LINES_BITS-1:0], rep_rows_used[LINES_BITS-1:0]};

  // ------------------------------------------------------------ sequencer
  always @* begin
    state_next         = state_reg;
    memory_next        = memory_reg;
    phase_next         = phase_reg;
    abort_pending_next = abort_pending_reg;
    abort_sent_next    = abort_sent_reg;
    bist_seen_next     = bist_seen_reg | bist_done;
    fc_seen_next       = fc_seen_reg;
    settle_next        = settled ? settle_reg : settle_reg - 1'b1;
    code_next          = code_reg;
    error_any_next     = error_any_reg;
    done_next          = done_reg;
    error_next         = error_reg;
    done_event_next    = 1'b0;
    result_write       = 1'b0;

    bist_start_next    = 1'b0;
    bist_array_next    = bist_array_reg;
    bist_abort_next    = 1'b0;
    log_clear_next     = 1'b0;
    flush_next         = 1'b0;
    seed_start_next    = 1'b0;
    ra_start_next      = 1'b0;
    ra_abort_next      = 1'b0;
    rep_start_next     = 1'b0;
    rep_cmd_next       = rep_cmd_reg;
    fuse_start_next    = 1'b0;
    fuse_abort_next    = 1'b0;

    // An abort is taken up to the session's last busy cycle.
    if (abort_request && (state_reg != S_IDLE) && (state_reg != S_END)) begin
      abort_pending_next = 1'b1;
    end

    case (state_reg)
      S_IDLE: begin
        phase_next = STEP_IDLE;
        if (session_start) begin
          state_next         = S_SCAN;
          memory_next        = {MEM_BITS{1'b0}};
          abort_pending_next = 1'b0;
          error_any_next     = 1'b0;
          done_next          = 1'b0;
          error_next         = 1'b0;
        end
      end

      // next enabled memory
      S_SCAN: begin
        abort_sent_next = 1'b0;
        code_next       = CODE_NOT_RUN;
        if (abort_pending_reg) begin
          state_next = S_END;
        end else if (memory_enabled) begin
          if (test_only) begin
            state_next      = S_ARRAY;
            phase_next      = STEP_ARRAY;
            bist_start_next = 1'b1;
            bist_array_next = 1'b1;
            bist_seen_next  = 1'b0;
            fc_seen_next    = 1'b0;
          end else begin
            state_next     = S_CAPTURE;
            phase_next     = STEP_CAPTURE;
            rep_start_next = 1'b1;
            rep_cmd_next   = CMD_CAPTURE;
          end
        end else if (memory_last) begin
          if (want_fuse) begin
            state_next      = S_FUSE;
            phase_next      = STEP_FUSE;
            fuse_start_next = 1'b1;
          end else begin
            state_next = S_END;
          end
        end else begin
          memory_next = memory_reg + 1'b1;
        end
      end

      // capture rotation, always completes
      S_CAPTURE: begin
        if (rep_done) begin
          if (abort_pending_next) begin
            state_next = S_FINISH;
            code_next  = CODE_ABORTED;
          end else begin
            state_next     = S_LOG_CLEAR;
            phase_next     = STEP_SPARE;
            log_clear_next = 1'b1;
          end
        end
      end

      S_LOG_CLEAR: begin
        state_next      = S_SPARE;
        bist_start_next = 1'b1;
        bist_array_next = 1'b0;
        bist_seen_next  = 1'b0;
      end

      // spare phases
      S_SPARE: begin
        if (abort_pending_reg) begin
          state_next      = S_FLUSH;
          code_next       = CODE_ABORTED;
          bist_abort_next = ~bist_done;
          flush_next      = 1'b1;
          settle_next     = SETTLE_CYCLES;
        end else if (bist_done) begin
          state_next  = S_DRAIN;
          settle_next = SETTLE_CYCLES;
        end
      end

      // last words of a phase
      S_DRAIN: begin
        if (abort_pending_reg) begin
          state_next  = S_FLUSH;
          code_next   = CODE_ABORTED;
          flush_next  = 1'b1;
          settle_next = SETTLE_CYCLES;
        end else if (settled && cmp_idle) begin
          if (test_only) begin
            state_next = S_FINISH;
            code_next  = test_code;
          end else begin
            state_next      = S_SEED;
            phase_next      = STEP_SEED;
            seed_start_next = 1'b1;
          end
        end
      end

      // seeding cannot be cut short
      S_SEED: begin
        if (fc_seed_done) begin
          if (abort_pending_next) begin
            state_next = S_FINISH;
            code_next  = CODE_ABORTED;
          end else if (fc_aborted) begin
            state_next = S_FINISH;
            code_next  = {1'b1, fc_reason};
          end else begin
            state_next      = S_ARRAY;
            phase_next      = STEP_ARRAY;
            bist_start_next = 1'b1;
            bist_array_next = 1'b1;
            bist_seen_next  = 1'b0;
            fc_seen_next    = 1'b0;
          end
        end
      end

      // array phase with collection
      S_ARRAY: begin
        fc_seen_next = fc_over;
        if (abort_pending_reg) begin
          state_next      = S_FLUSH;
          code_next       = CODE_ABORTED;
          bist_abort_next = ~bist_over;
          flush_next      = 1'b1;
          settle_next     = SETTLE_CYCLES;
        end else if (test_only) begin
          if (bist_done) begin
            state_next  = S_DRAIN;
            settle_next = SETTLE_CYCLES;
          end
        end else if (fc_collect_done && fc_aborted) begin
          state_next      = S_FLUSH;
          code_next       = {1'b1, fc_reason};
          bist_abort_next = ~bist_over;
          flush_next      = 1'b1;
          settle_next     = SETTLE_CYCLES;
        end else if (fc_over && bist_over) begin
          state_next    = S_ANALYZE;
          phase_next    = STEP_ANALYZE;
          ra_start_next = 1'b1;
        end
      end

      // discard words in flight; the outcome is already set
      S_FLUSH: begin
        flush_next = 1'b1;
        if (!bist_over) begin
          settle_next = SETTLE_CYCLES;
        end else if (settled && cmp_idle) begin
          state_next = S_FINISH;
          flush_next = 1'b0;
        end
      end

      S_ANALYZE: begin
        if (ra_done) begin
          if (abort_pending_next) begin
            state_next = S_FINISH;
            code_next  = CODE_ABORTED;
          end else if (!ra_repairable) begin
            state_next = S_FINISH;
            code_next  = CODE_NO_SOLUTION;
          end else if (ra_has_new) begin
            state_next     = S_WRITE;
            phase_next     = STEP_WRITE;
            rep_start_next = 1'b1;
            rep_cmd_next   = CMD_WRITE;
          end else begin
            state_next = S_FINISH;
            code_next  = CODE_PASS;
          end
        end else if (abort_pending_reg && !abort_sent_reg) begin
          ra_abort_next   = 1'b1;
          abort_sent_next = 1'b1;
        end
      end

      // The write rotation is the commit point, so an abort waits for it.
      S_WRITE: begin
        if (rep_done) begin
          state_next = S_FINISH;
          code_next  = CODE_REPAIRED;
        end
      end

      S_FINISH: begin
        result_write = 1'b1;
        if (code_reg[CODE_BITS-1] || (code_reg == CODE_ABORTED)) begin
          error_any_next = 1'b1;
        end
        if (abort_pending_next) begin
          state_next = S_END;
        end else if (!memory_last) begin
          state_next  = S_SCAN;
          memory_next = memory_reg + 1'b1;
        end else if (want_fuse) begin
          state_next      = S_FUSE;
          phase_next      = STEP_FUSE;
          fuse_start_next = 1'b1;
        end else begin
          state_next = S_END;
        end
      end

      S_FUSE: begin
        if (fuse_prog_done) begin
          state_next = S_END;
        end else if (abort_pending_reg && !abort_sent_reg) begin
          fuse_abort_next = 1'b1;
          abort_sent_next = 1'b1;
        end
      end

      // last busy cycle
      S_END: begin
        state_next      = S_IDLE;
        phase_next      = STEP_IDLE;
        done_next       = 1'b1;
        // Programming runs whenever it is wanted and no abort is pending.
        error_next      = error_any_reg | abort_pending_reg | (want_fuse & fuse_bad);
        done_event_next = 1'b1;
      end

      default: begin
        state_next = S_IDLE;
        phase_next = STEP_IDLE;
      end
    endcase
  end

  // ---------------------------------------------------------- control state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= S_IDLE;
      memory_reg        <= {MEM_BITS{1'b0}};
      phase_reg         <= STEP_IDLE;
      abort_pending_reg <= 1'b0;
      done_reg          <= 1'b0;
      error_reg         <= 1'b0;
      done_event_reg    <= 1'b0;
      bist_start_reg    <= 1'b0;
      bist_abort_reg    <= 1'b0;
      log_clear_reg     <= 1'b0;
      flush_reg         <= 1'b0;
      seed_start_reg    <= 1'b0;
      ra_start_reg      <= 1'b0;
      ra_abort_reg      <= 1'b0;
      rep_start_reg     <= 1'b0;
      fuse_start_reg    <= 1'b0;
      fuse_abort_reg    <= 1'b0;
    end else begin
      state_reg         <= state_next;
      memory_reg        <= memory_next;
      phase_reg         <= phase_next;
      abort_pending_reg <= abort_pending_next;
      done_reg          <= done_next;
      error_reg         <= error_next;
      done_event_reg    <= done_event_next;
      bist_start_reg    <= bist_start_next;
      bist_abort_reg    <= bist_abort_next;
      log_clear_reg     <= log_clear_next;
      flush_reg         <= flush_next;
      seed_start_reg    <= seed_start_next;
      ra_start_reg      <= ra_start_next;
      ra_abort_reg      <= ra_abort_next;
      rep_start_reg     <= rep_start_next;
      fuse_start_reg    <= fuse_start_next;
      fuse_abort_reg    <= fuse_abort_next;
    end
  end

  // ------------------------------------------------------ per-memory flags
  // Each of these is written when its session, memory or phase begins and is
  // read only after that, so it carries no reset.
  always @(posedge clk) begin
    abort_sent_reg <= abort_sent_next;
    bist_seen_reg  <= bist_seen_next;
    fc_seen_reg    <= fc_seen_next;
    settle_reg     <= settle_next;
    code_reg       <= code_next;
    error_any_reg  <= error_any_next;
    bist_array_reg <= bist_array_next;
    rep_cmd_reg    <= rep_cmd_next;
  end

  // ------------------------------------------------------- session counters
  // The failing-word count of test-only mode and the analysis latency count
  // share one counter, because a test-only session has no analysis. FAILS
  // shows it only after a test-only START. Reset and START clear the
  // counters and the results, and a count step is added rather than muxed in.
  wire session_clear = (state_reg == S_IDLE) && session_start;
  wire counts_clear = ~rst_n | session_clear;
  wire fail_count = busy & test_only & cmp_fail_word;
  wire count_full = test_only ? (&count_reg) : (&count_reg[LATENCY_BITS-1:0]);
  wire count_step = (test_only ? fail_count : timing_reg) & ~count_full;
  wire stall_step = cmp_stall_cycle & ~(&stalls_reg);

  // bist_last_issue comes one cycle after the last transfer, so the latency
  // count starts at two.
  wire latency_start = bist_last_issue & ~test_only;
  wire latency_take = (state_reg == S_ANALYZE) && ra_done && !abort_pending_next && timing_reg;

  always @(posedge clk) begin
    if (counts_clear) begin
      stalls_reg      <= {STALLS_BITS{1'b0}};
      count_reg       <= {FAILS_BITS{1'b0}};
      fails_shown_reg <= rst_n & test_only;
    end else begin
      stalls_reg <= stalls_reg + {{(STALLS_BITS - 1) {1'b0}}, stall_step};
      if (latency_start) begin
        count_reg <= {{(FAILS_BITS - LATENCY_BITS) {1'b0}}, LATENCY_START};
      end else begin
        count_reg <= count_reg + {{(FAILS_BITS - 1) {1'b0}}, count_step};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      timing_reg <= 1'b0;
    end else begin
      if (latency_start) begin
        timing_reg <= 1'b1;
      end
      if (((state_reg == S_ANALYZE) && ra_done) || (state_reg == S_FINISH)) begin
        timing_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      latency_reg <= {LATENCY_BITS{1'b0}};
    end else if (latency_take) begin
      latency_reg <= count_reg[LATENCY_BITS-1:0];
    end
  end

  // The session count saturates, so the memory's own verdict is a flag.
  always @(posedge clk) begin
    if (state_reg == S_SCAN) begin
      memory_failed_reg <= 1'b0;
    end else if (fail_count) begin
      memory_failed_reg <= 1'b1;
    end
  end

  // ---------------------------------------------------- per-memory results
  // Only the code is reset and cleared by START. The line counts read as zero
  // while the code is NOT_RUN, so they keep whatever they held.

  genvar g;
  generate
    for (g = 0; g < MEMORIES; g = g + 1) begin : g_memory
      localparam [MEM_BITS-1:0] INDEX = g;
      localparam integer LINES = ENTRY_BITS - CODE_BITS;
      wire result_store = result_write && (memory_reg == INDEX);

      always @(posedge clk) begin
        if (counts_clear) begin
          codes_reg[g*CODE_BITS+:CODE_BITS] <= CODE_NOT_RUN;
        end else if (result_store) begin
          codes_reg[g*CODE_BITS+:CODE_BITS] <= code_reg;
        end
      end

      always @(posedge clk) begin
        if (result_store) begin
          lines_reg[g*LINES+:LINES] <= lines_word;
        end
      end

      assign results[g*ENTRY_BITS+:ENTRY_BITS] = {
        lines_reg[g*LINES+:LINES], codes_reg[g*CODE_BITS+:CODE_BITS]
      };
    end
  endgenerate

  // ------------------------------------------------------------ outputs
  assign busy            = (state_reg != S_IDLE);
  assign status_done     = done_reg;
  assign status_error    = error_reg;
  assign status_phase    = phase_reg;
  assign status_memory   = memory_reg;
  assign done_event      = done_event_reg;
  assign error_event     = done_event_reg & error_reg;
  assign latency         = latency_reg;
  assign stalls          = stalls_reg;
  assign fails           = fails_shown_reg ? count_reg : {FAILS_BITS{1'b0}};

  assign bist_start      = bist_start_reg;
  assign bist_array      = bist_array_reg;
  assign bist_memory     = memory_reg;
  assign bist_abort      = bist_abort_reg;
  assign cmp_log_clear   = log_clear_reg;
  assign cmp_flush       = flush_reg;
  assign fc_seed_start   = seed_start_reg;
  assign fc_memory       = memory_reg;
  assign ra_start        = ra_start_reg;
  assign ra_abort        = ra_abort_reg;
  assign rep_start       = rep_start_reg;
  assign rep_cmd         = rep_cmd_reg;
  assign rep_memory      = memory_reg;
  assign fuse_prog_start = fuse_start_reg;
  assign fuse_abort      = fuse_abort_reg;

endmodule

// =============================================================================
// hb_csr_formal.sv : formal harness of the analysis start
// =============================================================================

module hb_csr_formal (
    input wire clk,
    input wire rst_n,
    input wire session_start,
    input wire abort_request,
    input wire test_only,
    input wire fuse_prog,
    input wire [1:0] mem_mask,
    input wire bist_done,
    input wire bist_last_issue,
    input wire cmp_idle,
    input wire cmp_fail_word,
    input wire cmp_stall_cycle,
    input wire fc_seed_done,
    input wire fc_collect_done,
    input wire fc_aborted,
    input wire [2:0] fc_reason,
    input wire ra_done,
    input wire ra_repairable,
    input wire ra_has_new,
    input wire rep_done,
    input wire [3:0] rep_rows_used,
    input wire [3:0] rep_cols_used,
    input wire [3:0] rep_unfused,
    input wire fuse_prog_done,
    input wire [2:0] fuse_status
);

  `include "hb_formal_budget.svh"

  // ---------------------------------------------------------------- unit
  wire        busy;
  wire        status_done;
  wire        status_error;
  wire [ 2:0] status_phase;
  wire        status_memory;
  wire        done_event;
  wire        error_event;
  wire [15:0] latency;
  wire [31:0] stalls;
  wire [39:0] results;
  wire [47:0] fails;
  wire        bist_start;
  wire        bist_array;
  wire        bist_memory;
  wire        bist_abort;
  wire        cmp_log_clear;
  wire        cmp_flush;
  wire        fc_seed_start;
  wire        fc_memory;
  wire        ra_start;
  wire        ra_abort;
  wire        rep_start;
  wire        rep_cmd;
  wire        rep_memory;
  wire        fuse_prog_start;
  wire        fuse_abort;

  hb_csr_seq #(
      .MEMORIES(F_MEMORIES)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .session_start  (session_start),
      .abort_request  (abort_request),
      .test_only      (test_only),
      .fuse_prog      (fuse_prog),
      .mem_mask       (mem_mask),
      .busy           (busy),
      .status_done    (status_done),
      .status_error   (status_error),
      .status_phase   (status_phase),
      .status_memory  (status_memory),
      .done_event     (done_event),
      .error_event    (error_event),
      .latency        (latency),
      .stalls         (stalls),
      .results        (results),
      .fails          (fails),
      .bist_start     (bist_start),
      .bist_array     (bist_array),
      .bist_memory    (bist_memory),
      .bist_abort     (bist_abort),
      .bist_done      (bist_done),
      .bist_last_issue(bist_last_issue),
      .cmp_log_clear  (cmp_log_clear),
      .cmp_flush      (cmp_flush),
      .cmp_idle       (cmp_idle),
      .cmp_fail_word  (cmp_fail_word),
      .cmp_stall_cycle(cmp_stall_cycle),
      .fc_seed_start  (fc_seed_start),
      .fc_memory      (fc_memory),
      .fc_seed_done   (fc_seed_done),
      .fc_collect_done(fc_collect_done),
      .fc_aborted     (fc_aborted),
      .fc_reason      (fc_reason),
      .ra_start       (ra_start),
      .ra_abort       (ra_abort),
      .ra_done        (ra_done),
      .ra_repairable  (ra_repairable),
      .ra_has_new     (ra_has_new),
      .rep_start      (rep_start),
      .rep_cmd        (rep_cmd),
      .rep_memory     (rep_memory),
      .rep_done       (rep_done),
      .rep_rows_used  (rep_rows_used),
      .rep_cols_used  (rep_cols_used),
      .rep_unfused    (rep_unfused),
      .fuse_prog_start(fuse_prog_start),
      .fuse_abort     (fuse_abort),
      .fuse_prog_done (fuse_prog_done),
      .fuse_status    (fuse_status)
  );

  // ================================================================ environment
  // reset in the first cycle, free afterwards
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @* begin
    if (first_reg) assume (!rst_n);
  end

  // The latency is specified for a repair session that is not aborted.
  always @* begin
    assume (!test_only);
  end

  // ================================================================ array phase
  // From the array-phase bist_start to ra_start or to an aborted collection.
  // The analysis must start SPAN_CSR cycles (one) after both the BIST and the
  // collection have reported done.
  reg array_reg;
  reg bist_seen_reg;
  reg fc_seen_reg;
  reg both_seen_reg;

  wire fc_end = fc_collect_done && !fc_aborted;
  wire bist_over = bist_start ? bist_done : (bist_seen_reg || bist_done);
  wire fc_over = bist_start ? fc_end : (fc_seen_reg || fc_end);

  always @(posedge clk) begin
    if (!rst_n) begin
      array_reg     <= 1'b0;
      bist_seen_reg <= 1'b0;
      fc_seen_reg   <= 1'b0;
      both_seen_reg <= 1'b0;
    end else begin
      array_reg <= (array_reg || (bist_start && bist_array)) && !ra_start &&
          !(fc_collect_done && fc_aborted);
      bist_seen_reg <= bist_over;
      fc_seen_reg   <= fc_over;
      both_seen_reg <= (array_reg || (bist_start && bist_array)) && !ra_start &&
          !(fc_collect_done && fc_aborted) && bist_over && fc_over;
    end
  end

  always @* begin
    if (array_reg || (bist_start && bist_array)) assume (!abort_request);
  end

  a_start_after_done : assert property (@(posedge clk) !rst_n || !both_seen_reg || ra_start);

  // the property above checks the next cycle only
  if (SPAN_CSR != 1) begin : g_span_fixed
    $error("SPAN_CSR must be 1 for this harness");
  end

endmodule

// =============================================================================
// hb_csr.v : registers, interrupt and group sequencer
// =============================================================================

module hb_csr #(
    parameter integer MEMORIES = 16
) (
    input wire clk,
    input wire rst_n,

    // APB slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    // hb_bist
    output wire                                               bist_start,
    output wire                                               bist_array,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] bist_memory,
    output wire                                               bist_order,
    output wire [                                        1:0] bist_background,
    output wire [                                  16*16-1:0] bist_mcode,
    output wire                                               bist_abort,
    input  wire                                               bist_done,
    input  wire                                               bist_last_issue,

    // hb_cmp
    output wire cmp_test_only,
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
    input  wire [                                        3:0] rep_rows_used,
    input  wire [                                        3:0] rep_cols_used,
    input  wire [                                        3:0] rep_unfused,

    // hb_fuse
    output wire        fuse_prog_start,
    output wire        fuse_abort,
    output wire [ 4:0] fuse_read_cycles,
    output wire [15:0] fuse_pulse_cycles,
    input  wire        fuse_prog_done,
    input  wire [ 2:0] fuse_status,
    input  wire [ 3:0] fuse_headers_used,
    input  wire [12:0] fuse_bits_used,
    input  wire        fuse_ready
);

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;

  wire                   session_start;
  wire                   abort_request;
  wire                   test_only;
  wire                   fuse_prog;
  wire [   MEMORIES-1:0] mem_mask;
  wire                   busy;
  wire                   status_done;
  wire                   status_error;
  wire [            2:0] status_phase;
  wire [   MEM_BITS-1:0] status_memory;
  wire                   done_event;
  wire                   error_event;
  wire [           15:0] latency;
  wire [           31:0] stalls;
  wire [MEMORIES*14-1:0] results;
  wire [           23:0] fails;

  assign cmp_test_only = test_only;

  hb_csr_regs #(
      .MEMORIES(MEMORIES)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .session_start    (session_start),
      .abort_request    (abort_request),
      .test_only        (test_only),
      .fuse_prog        (fuse_prog),
      .mem_mask         (mem_mask),
      .bist_order       (bist_order),
      .bist_background  (bist_background),
      .bist_mcode       (bist_mcode),
      .fuse_read_cycles (fuse_read_cycles),
      .fuse_pulse_cycles(fuse_pulse_cycles),
      .busy             (busy),
      .status_done      (status_done),
      .status_error     (status_error),
      .status_phase     (status_phase),
      .status_memory    (status_memory),
      .done_event       (done_event),
      .error_event      (error_event),
      .latency          (latency),
      .stalls           (stalls),
      .results          (results),
      .fails            (fails),
      .fuse_ready       (fuse_ready),
      .fuse_status      (fuse_status),
      .fuse_headers_used(fuse_headers_used),
      .fuse_bits_used   (fuse_bits_used)
  );

  hb_csr_seq #(
      .MEMORIES(MEMORIES)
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

endmodule

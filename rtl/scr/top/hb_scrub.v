// =============================================================================
// hb_scrub.v : scrub and soft-repair engine
// =============================================================================

module hb_scrub #(
    parameter integer                   SPARE_ROWS     = 5,
    parameter integer                   SPARE_COLS     = 5,
    parameter integer                   MEMORIES       = 16,
    parameter integer                   ROW_BITS       = 10,
    parameter integer                   COL_BITS       = 10,
    parameter integer                   WORD_BITS      = 128,
    parameter         [MEMORIES*16-1:0] MEM_ROWS       = {16{16'd1024}},
    parameter         [ MEMORIES*4-1:0] MEM_MUX_LOG2   = {16{4'd3}},
    parameter         [ MEMORIES*8-1:0] MEM_WIDTH      = {16{8'd128}},
    parameter         [   MEMORIES-1:0] MEM_INTERLEAVE = {16{1'b0}},
    parameter         [ MEMORIES*4-1:0] MEM_SPARE_ROWS = {16{4'd5}},
    parameter         [ MEMORIES*4-1:0] MEM_SPARE_COLS = {16{4'd5}},
    parameter integer                   EVENT_DEPTH    = 4,
    parameter integer                   LOG_DEPTH      = 8
) (
    input  wire clk,
    input  wire rst_n,
    output wire irq,

    // register port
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

    // functional ports
    input  wire [             MEMORIES-1:0] s_fn_ce,
    input  wire [             MEMORIES-1:0] s_fn_we,
    input  wire [MEMORIES*(ROW_BITS+4)-1:0] s_fn_addr,
    input  wire [   MEMORIES*WORD_BITS-1:0] s_fn_wdata,
    output wire [             MEMORIES-1:0] s_fn_ready,
    output wire [   MEMORIES*WORD_BITS-1:0] s_fn_rdata,

    // macro ports
    output wire [             MEMORIES-1:0] m_mem_ce,
    output wire [             MEMORIES-1:0] m_mem_we,
    output wire [MEMORIES*(ROW_BITS+4)-1:0] m_mem_addr,
    output wire [   MEMORIES*WORD_BITS-1:0] m_mem_wdata,
    output wire [             MEMORIES-1:0] m_mem_spare_row,
    output wire [             MEMORIES-1:0] m_mem_spare_col,
    input  wire [   MEMORIES*WORD_BITS-1:0] s_mem_rdata,

    // corrected-error events
    input wire                                               s_event_valid,
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] s_event_memory,
    input wire [                               ROW_BITS+3:0] s_event_addr,

    // repair chain
    output wire m_chain_shift,
    output wire m_chain_si,
    output wire m_chain_update,
    input  wire s_chain_so,
    output wire m_chain_request,
    input  wire s_chain_grant
);

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer ADDR_BITS = ROW_BITS + 4;
  localparam integer LINE_BITS = (ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS;
  localparam integer BAD_BITS = MEMORIES * (SPARE_ROWS + SPARE_COLS);

  // ------------------------------------------------------------ configuration
  wire                           scrub_enable;
  wire                           repair_enable;
  wire                           init_start;
  wire                           clear;
  wire [                   15:0] rate;
  wire [                   15:0] steal_cycles;
  wire [           MEMORIES-1:0] mem_enable;
  wire                           log_pop;

  // ------------------------------------------------------------ access channel
  wire                           mig_req_valid;
  wire [           MEM_BITS-1:0] mig_req_memory;
  wire                           mig_req_write;
  wire [          ADDR_BITS-1:0] mig_req_addr;
  wire [          WORD_BITS-1:0] mig_req_wdata;
  wire                           mig_req_spare_row;
  wire                           mig_req_spare_col;
  wire [                    2:0] mig_req_tag;
  wire                           mig_req_taken;

  wire                           fix_req_valid;
  wire [           MEM_BITS-1:0] fix_req_memory;
  wire                           fix_req_write;
  wire [          ADDR_BITS-1:0] fix_req_addr;
  wire [          WORD_BITS-1:0] fix_req_wdata;
  wire                           fix_req_spare_row;
  wire                           fix_req_spare_col;
  wire [                    2:0] fix_req_tag;
  wire                           fix_req_taken;

  wire                           walk_req_valid;
  wire [           MEM_BITS-1:0] walk_req_memory;
  wire                           walk_req_write;
  wire [          ADDR_BITS-1:0] walk_req_addr;
  wire [          WORD_BITS-1:0] walk_req_wdata;
  wire                           walk_req_spare_row;
  wire                           walk_req_spare_col;
  wire [                    2:0] walk_req_tag;
  wire                           walk_req_taken;

  wire                           eng_valid;
  wire [           MEM_BITS-1:0] eng_memory;
  wire                           eng_write;
  wire [          ADDR_BITS-1:0] eng_addr;
  wire [          WORD_BITS-1:0] eng_wdata;
  wire                           eng_spare_row;
  wire                           eng_spare_col;

  wire                           acc_taken;
  wire                           acc_write;
  wire [           MEM_BITS-1:0] acc_memory;
  wire [          ADDR_BITS-1:0] acc_addr;
  wire [                    2:0] acc_tag;
  wire                           acc_spare_row;
  wire                           acc_spare_col;

  wire [           MEMORIES-1:0] fn_take;
  wire [           MEMORIES-1:0] fn_write_taken;
  wire [           MEMORIES-1:0] steal;
  wire [           MEMORIES-1:0] hold;

  // ------------------------------------------------------------ read results
  // Fix and migration track their own reads, so some fields of the results
  // have no reader.
  // verilator lint_off UNUSEDSIGNAL
  wire                           raw_valid;
  wire [                    2:0] raw_tag;
  wire [           MEM_BITS-1:0] raw_memory;
  wire [          ADDR_BITS-1:0] raw_addr;
  wire                           raw_spare_row;
  wire                           raw_spare_col;
  wire [          WORD_BITS-1:0] raw_word;

  wire                           ecc_valid;
  wire [                    2:0] ecc_tag;
  wire [           MEM_BITS-1:0] ecc_memory;
  wire [          ADDR_BITS-1:0] ecc_addr;
  wire                           ecc_spare_row;
  wire                           ecc_spare_col;
  wire [          WORD_BITS-1:0] ecc_word;
  wire [          WORD_BITS-1:0] ecc_fixed;
  wire [                    1:0] ecc_class;
  wire [                    6:0] ecc_bit;
  wire [           COL_BITS-1:0] ecc_column;
  // verilator lint_on UNUSEDSIGNAL

  // ------------------------------------------------------------ snoop
  wire                           scr_snoop_valid;
  wire [          ADDR_BITS-1:0] scr_snoop_addr;
  wire                           rep_snoop_valid;
  wire [          ADDR_BITS-1:0] rep_snoop_addr;
  wire [          WORD_BITS-1:0] rep_snoop_wdata;

  // ------------------------------------------------------------ walk and events
  wire                           head_valid;
  wire [           MEM_BITS-1:0] head_memory;
  wire [          ADDR_BITS-1:0] head_addr;
  wire                           second_valid;
  wire [           MEM_BITS-1:0] second_memory;
  wire [          ADDR_BITS-1:0] second_addr;
  wire                           event_pop;
  wire                           event_drop;
  wire [           MEM_BITS-1:0] scrub_memory;
  wire [           MEM_BITS-1:0] walk_memory;
  wire [          ADDR_BITS-1:0] walk_addr;
  wire                           pass_done;

  // ------------------------------------------------------------ fix
  wire                           scrub_quiet;
  wire                           fix_full;
  wire                           hard_valid;
  wire [           MEM_BITS-1:0] hard_memory;
  wire [           ROW_BITS-1:0] hard_row;
  wire [                    3:0] hard_mux;
  wire [                    6:0] hard_bit;
  wire [           COL_BITS-1:0] hard_column;
  wire                           hard_hist_row;
  wire                           hard_hist_col;
  wire                           fix_log_valid;
  wire [                   31:0] fix_log_data;
  wire [                    1:0] fix_cancel;
  wire                           fix_drop;

  // ------------------------------------------------------------ repair
  wire                           sw_valid;
  wire [                    3:0] sw_memory;
  wire                           sw_column;
  wire [                    9:0] sw_line;
  wire                           sw_accept;

  wire                           mig_test_start;
  wire                           mig_copy_start;
  wire                           mig_window_start;
  wire                           mig_check_start;
  wire                           mig_abort;
  wire                           mig_column;
  wire [                    2:0] mig_entry;
  wire [          LINE_BITS-1:0] mig_line;
  wire [          ADDR_BITS-1:0] mig_target_addr;
  wire [                    6:0] mig_target_bit;
  wire                           mig_test_done;
  wire                           mig_test_fail;
  wire                           mig_copy_done;
  wire                           mig_copy_abort;
  wire [          ADDR_BITS-1:0] mig_copy_abort_addr;
  wire                           mig_window_drained;
  wire                           mig_check_done;
  wire [                    1:0] mig_check_class;
  wire                           mig_hold;

  wire [         SPARE_ROWS-1:0] seg_row_en;
  wire [SPARE_ROWS*ROW_BITS-1:0] seg_row_addr;
  wire [         SPARE_COLS-1:0] seg_col_en;
  wire [SPARE_COLS*COL_BITS-1:0] seg_col_addr;

  wire                           repair_busy;
  wire [                    3:0] repair_phase;
  wire [           MEM_BITS-1:0] repair_memory;
  wire [                    3:0] result_code;
  wire [                    3:0] result_memory;
  wire                           result_column;
  wire [                    2:0] result_entry;
  wire [                    9:0] result_line;
  wire                           result_check_fail;
  wire [           BAD_BITS-1:0] bad_spares;
  wire                           chain_request;
  wire                           chain_grant;
  wire                           init_busy;
  wire                           irq_init_done;
  wire                           alloc_log_valid;
  wire [                   31:0] alloc_log_data;

  // ------------------------------------------------------------ log
  wire [                    7:0] log_count;
  wire [                   31:0] log_head;
  wire [                   15:0] soft_count;
  wire [                   15:0] hard_count;
  wire [                   15:0] uncorr_count;
  wire [                   15:0] repair_count;
  wire [                   15:0] cancel_count;
  wire [                   15:0] fix_drop_count;
  wire [                   15:0] event_drop_count;
  wire [                   15:0] log_drop_count;
  wire [                   15:0] pass_count;
  wire                           irq_uncorr;
  wire                           irq_hard;
  wire                           irq_repaired;
  wire                           irq_repair_fail;
  wire                           irq_drop;
  wire                           irq_spare_bad;

  // ============================================================ ports
  genvar memory;
  generate
    for (memory = 0; memory < MEMORIES; memory = memory + 1) begin : g_port
      assign hold[memory] = mig_hold && (repair_memory == memory[MEM_BITS-1:0]);

      hb_scr_port #(
          .MEMORIES (MEMORIES),
          .MEMORY   (memory),
          .ROW_BITS (ROW_BITS),
          .WORD_BITS(WORD_BITS),
          .WIDTH    ({24'd0, MEM_WIDTH[memory*8+:8]})
      ) u_port (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_fn_ce        (s_fn_ce[memory]),
          .s_fn_we        (s_fn_we[memory]),
          .s_fn_addr      (s_fn_addr[memory*ADDR_BITS+:ADDR_BITS]),
          .s_fn_wdata     (s_fn_wdata[memory*WORD_BITS+:WORD_BITS]),
          .s_fn_ready     (s_fn_ready[memory]),
          .s_fn_rdata     (s_fn_rdata[memory*WORD_BITS+:WORD_BITS]),
          .eng_valid      (eng_valid),
          .eng_memory     (eng_memory),
          .eng_write      (eng_write),
          .eng_addr       (eng_addr),
          .eng_wdata      (eng_wdata),
          .eng_spare_row  (eng_spare_row),
          .eng_spare_col  (eng_spare_col),
          .hold           (hold[memory]),
          .steal          (steal[memory]),
          .fn_take        (fn_take[memory]),
          .fn_write_taken (fn_write_taken[memory]),
          .m_mem_ce       (m_mem_ce[memory]),
          .m_mem_we       (m_mem_we[memory]),
          .m_mem_addr     (m_mem_addr[memory*ADDR_BITS+:ADDR_BITS]),
          .m_mem_wdata    (m_mem_wdata[memory*WORD_BITS+:WORD_BITS]),
          .m_mem_spare_row(m_mem_spare_row[memory]),
          .m_mem_spare_col(m_mem_spare_col[memory]),
          .s_mem_rdata    (s_mem_rdata[memory*WORD_BITS+:WORD_BITS])
      );
    end
  endgenerate

  hb_scr_snoop #(
      .MEMORIES (MEMORIES),
      .ROW_BITS (ROW_BITS),
      .WORD_BITS(WORD_BITS),
      .MEM_WIDTH(MEM_WIDTH)
  ) u_snoop (
      .fn_write_taken (fn_write_taken),
      .s_fn_addr      (s_fn_addr),
      .s_fn_wdata     (s_fn_wdata),
      .scrub_memory   (scrub_memory),
      .repair_memory  (repair_memory),
      .scr_snoop_valid(scr_snoop_valid),
      .scr_snoop_addr (scr_snoop_addr),
      .rep_snoop_valid(rep_snoop_valid),
      .rep_snoop_addr (rep_snoop_addr),
      .rep_snoop_wdata(rep_snoop_wdata)
  );

  // ============================================================ issue
  hb_scr_issue #(
      .MEMORIES (MEMORIES),
      .ROW_BITS (ROW_BITS),
      .WORD_BITS(WORD_BITS)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .steal_cycles      (steal_cycles),
      .mig_req_valid     (mig_req_valid),
      .mig_req_memory    (mig_req_memory),
      .mig_req_write     (mig_req_write),
      .mig_req_addr      (mig_req_addr),
      .mig_req_wdata     (mig_req_wdata),
      .mig_req_spare_row (mig_req_spare_row),
      .mig_req_spare_col (mig_req_spare_col),
      .mig_req_tag       (mig_req_tag),
      .mig_req_taken     (mig_req_taken),
      .fix_req_valid     (fix_req_valid),
      .fix_req_memory    (fix_req_memory),
      .fix_req_write     (fix_req_write),
      .fix_req_addr      (fix_req_addr),
      .fix_req_wdata     (fix_req_wdata),
      .fix_req_spare_row (fix_req_spare_row),
      .fix_req_spare_col (fix_req_spare_col),
      .fix_req_tag       (fix_req_tag),
      .fix_req_taken     (fix_req_taken),
      .walk_req_valid    (walk_req_valid),
      .walk_req_memory   (walk_req_memory),
      .walk_req_write    (walk_req_write),
      .walk_req_addr     (walk_req_addr),
      .walk_req_wdata    (walk_req_wdata),
      .walk_req_spare_row(walk_req_spare_row),
      .walk_req_spare_col(walk_req_spare_col),
      .walk_req_tag      (walk_req_tag),
      .walk_req_taken    (walk_req_taken),
      .fn_take           (fn_take),
      .eng_valid         (eng_valid),
      .eng_memory        (eng_memory),
      .eng_write         (eng_write),
      .eng_addr          (eng_addr),
      .eng_wdata         (eng_wdata),
      .eng_spare_row     (eng_spare_row),
      .eng_spare_col     (eng_spare_col),
      .acc_taken         (acc_taken),
      .acc_write         (acc_write),
      .acc_memory        (acc_memory),
      .acc_addr          (acc_addr),
      .acc_tag           (acc_tag),
      .acc_spare_row     (acc_spare_row),
      .acc_spare_col     (acc_spare_col),
      .steal             (steal)
  );

  // ============================================================ ecc
  hb_scr_ecc #(
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .WORD_BITS     (WORD_BITS),
      .MEM_MUX_LOG2  (MEM_MUX_LOG2),
      .MEM_WIDTH     (MEM_WIDTH),
      .MEM_INTERLEAVE(MEM_INTERLEAVE)
  ) u_ecc (
      .clk          (clk),
      .rst_n        (rst_n),
      .acc_taken    (acc_taken),
      .acc_write    (acc_write),
      .acc_memory   (acc_memory),
      .acc_addr     (acc_addr),
      .acc_tag      (acc_tag),
      .acc_spare_row(acc_spare_row),
      .acc_spare_col(acc_spare_col),
      .s_mem_rdata  (s_mem_rdata),
      .raw_valid    (raw_valid),
      .raw_tag      (raw_tag),
      .raw_memory   (raw_memory),
      .raw_addr     (raw_addr),
      .raw_spare_row(raw_spare_row),
      .raw_spare_col(raw_spare_col),
      .raw_word     (raw_word),
      .ecc_valid    (ecc_valid),
      .ecc_tag      (ecc_tag),
      .ecc_memory   (ecc_memory),
      .ecc_addr     (ecc_addr),
      .ecc_spare_row(ecc_spare_row),
      .ecc_spare_col(ecc_spare_col),
      .ecc_word     (ecc_word),
      .ecc_fixed    (ecc_fixed),
      .ecc_class    (ecc_class),
      .ecc_bit      (ecc_bit),
      .ecc_column   (ecc_column)
  );

  // ============================================================ walk
  hb_scr_event #(
      .MEMORIES    (MEMORIES),
      .ROW_BITS    (ROW_BITS),
      .EVENT_DEPTH (EVENT_DEPTH),
      .MEM_ROWS    (MEM_ROWS),
      .MEM_MUX_LOG2(MEM_MUX_LOG2)
  ) u_event (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_event_valid (s_event_valid),
      .s_event_memory(s_event_memory),
      .s_event_addr  (s_event_addr),
      .head_valid    (head_valid),
      .head_memory   (head_memory),
      .head_addr     (head_addr),
      .second_valid  (second_valid),
      .second_memory (second_memory),
      .second_addr   (second_addr),
      .pop           (event_pop),
      .event_drop    (event_drop)
  );

  hb_scr_walk #(
      .MEMORIES    (MEMORIES),
      .ROW_BITS    (ROW_BITS),
      .WORD_BITS   (WORD_BITS),
      .MEM_ROWS    (MEM_ROWS),
      .MEM_MUX_LOG2(MEM_MUX_LOG2)
  ) u_walk (
      .clk               (clk),
      .rst_n             (rst_n),
      .scrub_enable      (scrub_enable),
      .mem_enable        (mem_enable),
      .rate              (rate),
      .head_valid        (head_valid),
      .head_memory       (head_memory),
      .head_addr         (head_addr),
      .second_valid      (second_valid),
      .second_memory     (second_memory),
      .second_addr       (second_addr),
      .event_pop         (event_pop),
      .scrub_quiet       (scrub_quiet),
      .fix_full          (fix_full),
      .walk_req_valid    (walk_req_valid),
      .walk_req_memory   (walk_req_memory),
      .walk_req_write    (walk_req_write),
      .walk_req_addr     (walk_req_addr),
      .walk_req_wdata    (walk_req_wdata),
      .walk_req_spare_row(walk_req_spare_row),
      .walk_req_spare_col(walk_req_spare_col),
      .walk_req_tag      (walk_req_tag),
      .walk_req_taken    (walk_req_taken),
      .scrub_memory      (scrub_memory),
      .walk_memory       (walk_memory),
      .walk_addr         (walk_addr),
      .pass_done         (pass_done)
  );

  // ============================================================ fix
  hb_scr_fix #(
      .MEMORIES (MEMORIES),
      .ROW_BITS (ROW_BITS),
      .COL_BITS (COL_BITS),
      .WORD_BITS(WORD_BITS)
  ) u_fix (
      .clk              (clk),
      .rst_n            (rst_n),
      .acc_taken        (acc_taken),
      .acc_write        (acc_write),
      .acc_addr         (acc_addr),
      .acc_tag          (acc_tag),
      .ecc_valid        (ecc_valid),
      .ecc_tag          (ecc_tag),
      .ecc_memory       (ecc_memory),
      .ecc_addr         (ecc_addr),
      .ecc_fixed        (ecc_fixed),
      .ecc_class        (ecc_class),
      .ecc_bit          (ecc_bit),
      .ecc_column       (ecc_column),
      .scr_snoop_valid  (scr_snoop_valid),
      .scr_snoop_addr   (scr_snoop_addr),
      .scrub_memory     (scrub_memory),
      .fix_req_valid    (fix_req_valid),
      .fix_req_memory   (fix_req_memory),
      .fix_req_write    (fix_req_write),
      .fix_req_addr     (fix_req_addr),
      .fix_req_wdata    (fix_req_wdata),
      .fix_req_spare_row(fix_req_spare_row),
      .fix_req_spare_col(fix_req_spare_col),
      .fix_req_tag      (fix_req_tag),
      .fix_req_taken    (fix_req_taken),
      .scrub_quiet      (scrub_quiet),
      .fix_full         (fix_full),
      .hard_valid       (hard_valid),
      .hard_memory      (hard_memory),
      .hard_row         (hard_row),
      .hard_mux         (hard_mux),
      .hard_bit         (hard_bit),
      .hard_column      (hard_column),
      .hard_hist_row    (hard_hist_row),
      .hard_hist_col    (hard_hist_col),
      .fix_log_valid    (fix_log_valid),
      .fix_log_data     (fix_log_data),
      .fix_cancel       (fix_cancel),
      .fix_drop         (fix_drop)
  );

  // ============================================================ repair
  hb_scr_alloc #(
      .SPARE_ROWS    (SPARE_ROWS),
      .SPARE_COLS    (SPARE_COLS),
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .MEM_ROWS      (MEM_ROWS),
      .MEM_MUX_LOG2  (MEM_MUX_LOG2),
      .MEM_WIDTH     (MEM_WIDTH),
      .MEM_INTERLEAVE(MEM_INTERLEAVE),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_alloc (
      .clk                (clk),
      .rst_n              (rst_n),
      .repair_enable      (repair_enable),
      .init_start         (init_start),
      .sw_valid           (sw_valid),
      .sw_memory          (sw_memory),
      .sw_column          (sw_column),
      .sw_line            (sw_line),
      .sw_accept          (sw_accept),
      .hard_valid         (hard_valid),
      .hard_memory        (hard_memory),
      .hard_row           (hard_row),
      .hard_mux           (hard_mux),
      .hard_bit           (hard_bit),
      .hard_column        (hard_column),
      .hard_hist_row      (hard_hist_row),
      .hard_hist_col      (hard_hist_col),
      .mig_test_start     (mig_test_start),
      .mig_copy_start     (mig_copy_start),
      .mig_window_start   (mig_window_start),
      .mig_check_start    (mig_check_start),
      .mig_abort          (mig_abort),
      .mig_column         (mig_column),
      .mig_entry          (mig_entry),
      .mig_line           (mig_line),
      .mig_target_addr    (mig_target_addr),
      .mig_target_bit     (mig_target_bit),
      .seg_row_en         (seg_row_en),
      .seg_row_addr       (seg_row_addr),
      .seg_col_en         (seg_col_en),
      .seg_col_addr       (seg_col_addr),
      .mig_test_done      (mig_test_done),
      .mig_test_fail      (mig_test_fail),
      .mig_copy_done      (mig_copy_done),
      .mig_copy_abort     (mig_copy_abort),
      .mig_copy_abort_addr(mig_copy_abort_addr),
      .mig_window_drained (mig_window_drained),
      .mig_check_done     (mig_check_done),
      .mig_check_class    (mig_check_class),
      .repair_busy        (repair_busy),
      .repair_phase       (repair_phase),
      .repair_memory      (repair_memory),
      .result_code        (result_code),
      .result_memory      (result_memory),
      .result_column      (result_column),
      .result_entry       (result_entry),
      .result_line        (result_line),
      .result_check_fail  (result_check_fail),
      .bad_spares         (bad_spares),
      .chain_request      (chain_request),
      .chain_grant        (chain_grant),
      .init_busy          (init_busy),
      .irq_init_done      (irq_init_done),
      .alloc_log_valid    (alloc_log_valid),
      .alloc_log_data     (alloc_log_data),
      .m_chain_shift      (m_chain_shift),
      .m_chain_si         (m_chain_si),
      .m_chain_update     (m_chain_update),
      .s_chain_so         (s_chain_so),
      .m_chain_request    (m_chain_request),
      .s_chain_grant      (s_chain_grant)
  );

  hb_scr_mig #(
      .SPARE_ROWS    (SPARE_ROWS),
      .SPARE_COLS    (SPARE_COLS),
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .WORD_BITS     (WORD_BITS),
      .MEM_ROWS      (MEM_ROWS),
      .MEM_MUX_LOG2  (MEM_MUX_LOG2),
      .MEM_WIDTH     (MEM_WIDTH),
      .MEM_INTERLEAVE(MEM_INTERLEAVE),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_mig (
      .clk                (clk),
      .rst_n              (rst_n),
      .mig_test_start     (mig_test_start),
      .mig_copy_start     (mig_copy_start),
      .mig_window_start   (mig_window_start),
      .mig_check_start    (mig_check_start),
      .mig_abort          (mig_abort),
      .mig_column         (mig_column),
      .mig_entry          (mig_entry),
      .mig_line           (mig_line),
      .mig_target_addr    (mig_target_addr),
      .mig_target_bit     (mig_target_bit),
      .repair_memory      (repair_memory),
      .seg_row_en         (seg_row_en),
      .seg_row_addr       (seg_row_addr),
      .seg_col_en         (seg_col_en),
      .seg_col_addr       (seg_col_addr),
      .mig_test_done      (mig_test_done),
      .mig_test_fail      (mig_test_fail),
      .mig_copy_done      (mig_copy_done),
      .mig_copy_abort     (mig_copy_abort),
      .mig_copy_abort_addr(mig_copy_abort_addr),
      .mig_window_drained (mig_window_drained),
      .mig_check_done     (mig_check_done),
      .mig_check_class    (mig_check_class),
      .mig_hold           (mig_hold),
      .rep_snoop_valid    (rep_snoop_valid),
      .rep_snoop_addr     (rep_snoop_addr),
      .rep_snoop_wdata    (rep_snoop_wdata),
      .acc_taken          (acc_taken),
      .acc_write          (acc_write),
      .acc_memory         (acc_memory),
      .acc_addr           (acc_addr),
      .acc_tag            (acc_tag),
      .raw_valid          (raw_valid),
      .raw_tag            (raw_tag),
      .raw_word           (raw_word),
      .ecc_valid          (ecc_valid),
      .ecc_tag            (ecc_tag),
      .ecc_fixed          (ecc_fixed),
      .ecc_class          (ecc_class),
      .mig_req_valid      (mig_req_valid),
      .mig_req_memory     (mig_req_memory),
      .mig_req_write      (mig_req_write),
      .mig_req_addr       (mig_req_addr),
      .mig_req_wdata      (mig_req_wdata),
      .mig_req_spare_row  (mig_req_spare_row),
      .mig_req_spare_col  (mig_req_spare_col),
      .mig_req_tag        (mig_req_tag),
      .mig_req_taken      (mig_req_taken)
  );

  // ============================================================ registers and log
  hb_scr_log #(
      .LOG_DEPTH(LOG_DEPTH)
  ) u_log (
      .clk             (clk),
      .rst_n           (rst_n),
      .fix_log_valid   (fix_log_valid),
      .fix_log_data    (fix_log_data),
      .alloc_log_valid (alloc_log_valid),
      .alloc_log_data  (alloc_log_data),
      .log_pop         (log_pop),
      .clear           (clear),
      .log_count       (log_count),
      .log_head        (log_head),
      .fix_cancel      (fix_cancel),
      .fix_drop        (fix_drop),
      .event_drop      (event_drop),
      .pass_done       (pass_done),
      .soft_count      (soft_count),
      .hard_count      (hard_count),
      .uncorr_count    (uncorr_count),
      .repair_count    (repair_count),
      .cancel_count    (cancel_count),
      .fix_drop_count  (fix_drop_count),
      .event_drop_count(event_drop_count),
      .log_drop_count  (log_drop_count),
      .pass_count      (pass_count),
      .irq_uncorr      (irq_uncorr),
      .irq_hard        (irq_hard),
      .irq_repaired    (irq_repaired),
      .irq_repair_fail (irq_repair_fail),
      .irq_drop        (irq_drop),
      .irq_spare_bad   (irq_spare_bad)
  );

  hb_scr_csr #(
      .MEMORIES  (MEMORIES),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .ROW_BITS  (ROW_BITS)
  ) u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .scrub_enable     (scrub_enable),
      .repair_enable    (repair_enable),
      .init_start       (init_start),
      .clear            (clear),
      .rate             (rate),
      .steal            (steal_cycles),
      .mem_enable       (mem_enable),
      .log_pop          (log_pop),
      .sw_valid         (sw_valid),
      .sw_memory        (sw_memory),
      .sw_column        (sw_column),
      .sw_line          (sw_line),
      .sw_accept        (sw_accept),
      .walk_memory      (walk_memory),
      .walk_addr        (walk_addr),
      .repair_busy      (repair_busy),
      .repair_phase     (repair_phase),
      .repair_memory    (repair_memory),
      .result_code      (result_code),
      .result_memory    (result_memory),
      .result_column    (result_column),
      .result_entry     (result_entry),
      .result_line      (result_line),
      .result_check_fail(result_check_fail),
      .bad_spares       (bad_spares),
      .chain_request    (chain_request),
      .chain_grant      (chain_grant),
      .init_busy        (init_busy),
      .log_count        (log_count),
      .log_head         (log_head),
      .soft_count       (soft_count),
      .hard_count       (hard_count),
      .uncorr_count     (uncorr_count),
      .repair_count     (repair_count),
      .cancel_count     (cancel_count),
      .fix_drop_count   (fix_drop_count),
      .event_drop_count (event_drop_count),
      .log_drop_count   (log_drop_count),
      .pass_count       (pass_count),
      .irq_uncorr       (irq_uncorr),
      .irq_hard         (irq_hard),
      .irq_repaired     (irq_repaired),
      .irq_repair_fail  (irq_repair_fail),
      .irq_drop         (irq_drop),
      .irq_pass         (pass_done),
      .irq_init_done    (irq_init_done),
      .irq_spare_bad    (irq_spare_bad)
  );

endmodule

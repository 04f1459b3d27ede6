// =============================================================================
// hb_bisr.v : built-in self-repair controller top level
// =============================================================================

module hb_bisr #(
    parameter integer SPARE_ROWS = 5,
    parameter integer SPARE_COLS = 5,
    parameter integer MEMORIES = 16,
    parameter integer ROW_BITS = 10,
    parameter integer COL_BITS = 10,
    parameter integer WORD_BITS = 128,
    parameter integer FUSE_BITS = 4096,
    parameter integer FUSE_BLOCKS = 4,
    parameter         [MEMORIES*16-1:0] MEM_ROWS       = 256'h0100_00C0_0080_0040_0100_00C0_0080_0040_0100_00C0_0080_0040_0400_0100_0200_0400,
    parameter [MEMORIES*4-1:0] MEM_MUX_LOG2 = 64'h4321_4321_4321_1234,
    parameter [MEMORIES*8-1:0] MEM_WIDTH = 128'h0818_1008_1810_0818_1008_1810_2080_4840,
    parameter [MEMORIES-1:0] MEM_INTERLEAVE = 16'hAAA5,
    parameter [MEMORIES*4-1:0] MEM_SPARE_ROWS = 64'h4545_4545_4545_0455,
    parameter [MEMORIES*4-1:0] MEM_SPARE_COLS = 64'h5345_3453_4534_5355
) (
    input  wire clk,
    input  wire rst_n,
    output wire ready,
    output wire irq,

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

    // memory port
    output wire [          MEMORIES-1:0] m_mem_ce,
    output wire                          m_mem_we,
    output wire [          ROW_BITS+3:0] m_mem_addr,
    output wire [         WORD_BITS-1:0] m_mem_wdata,
    output wire                          m_mem_spare_row,
    output wire                          m_mem_spare_col,
    input  wire [MEMORIES*WORD_BITS-1:0] s_mem_rdata,

    // repair chain
    output wire m_chain_shift,
    output wire m_chain_si,
    input  wire s_chain_so,
    output wire m_chain_update,

    // fuse array
    output wire                         m_fuse_read,
    output wire [$clog2(FUSE_BITS)-6:0] m_fuse_addr,
    input  wire [                 31:0] s_fuse_rdata,
    input  wire                         s_fuse_wait,
    output wire                         m_fuse_prog,
    output wire [$clog2(FUSE_BITS)-1:0] m_fuse_prog_addr
);

  // ---------------------------------------------------------------- widths
  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer SLOTS = SPARE_ROWS + SPARE_COLS;
  localparam integer SLOT_BITS = $clog2(SLOTS);
  localparam integer COUNT_BITS = $clog2(SPARE_COLS + 2);
  localparam integer LINE_BITS = (ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS;

  // ---------------------------------------------------------------- hb_csr control
  wire                             bist_start;
  wire                             bist_array;
  wire [             MEM_BITS-1:0] bist_memory;
  wire                             bist_order;
  wire [                      1:0] bist_background;
  wire [                16*16-1:0] bist_mcode;
  wire                             bist_abort;
  wire                             bist_done;
  wire                             bist_last_issue;
  wire                             cmp_test_only;
  wire                             cmp_log_clear;
  wire                             cmp_flush;
  wire                             cmp_idle;
  wire                             cmp_fail_word;
  wire                             cmp_stall_cycle;
  wire                             fc_seed_start;
  wire [             MEM_BITS-1:0] fc_memory;
  wire                             fc_seed_done;
  wire                             fc_collect_done;
  wire                             fc_aborted;
  wire [                      2:0] fc_reason;
  wire                             ra_start;
  wire                             ra_abort;
  wire                             ra_done;
  wire                             ra_repairable;
  wire                             ra_has_new;
  wire                             rep_start;
  wire                             rep_cmd;
  wire [             MEM_BITS-1:0] rep_memory;
  wire                             rep_done;
  wire [                      3:0] rep_rows_used;
  wire [                      3:0] rep_cols_used;
  wire [                      3:0] rep_unfused;
  wire                             fuse_prog_start;
  wire                             fuse_abort;
  wire [                      4:0] fuse_read_cycles;
  wire [                     15:0] fuse_pulse_cycles;
  wire                             fuse_prog_done;
  wire [                      2:0] fuse_status;
  wire [                      3:0] fuse_headers_used;
  wire [                     12:0] fuse_bits_used;
  wire                             fuse_ready;

  // ---------------------------------------------------------------- operation stream
  wire                             op_valid;
  wire                             op_stall;
  wire                             op_write;
  wire                             op_invert;
  wire [             ROW_BITS-1:0] op_row;
  wire [                      3:0] op_mux;
  wire                             op_spare_row;
  wire                             op_spare_col;
  wire [                      1:0] op_phase;
  wire [                      1:0] op_background;
  wire [             MEM_BITS-1:0] op_memory;
  wire                             op_last;

  // ---------------------------------------------------------------- fault words
  wire                             fw_valid;
  wire                             fw_ready;
  wire [             ROW_BITS-1:0] fw_row;
  wire [           COUNT_BITS-1:0] fw_count;
  wire [  SPARE_COLS*COL_BITS-1:0] fw_cols;
  wire                             fw_last;
  wire [       SLOTS*ROW_BITS-1:0] cov_row;
  wire [                SLOTS-1:0] cov_valid;

  // ---------------------------------------------------------------- spare log
  wire [           SPARE_ROWS-1:0] log_row_fail;
  wire [           SPARE_ROWS-1:0] log_row_multi;
  wire [  SPARE_ROWS*COL_BITS-1:0] log_row_line;
  wire [           SPARE_COLS-1:0] log_col_fail;
  wire [           SPARE_COLS-1:0] log_col_multi;
  wire [  SPARE_COLS*ROW_BITS-1:0] log_col_line;
  wire [SPARE_ROWS*SPARE_COLS-1:0] log_cross;

  // ---------------------------------------------------------------- captured segment
  wire [           SPARE_ROWS-1:0] inuse_row_en;
  wire [  SPARE_ROWS*ROW_BITS-1:0] inuse_row_addr;
  wire [           SPARE_COLS-1:0] inuse_col_en;
  wire [  SPARE_COLS*COL_BITS-1:0] inuse_col_addr;

  // ---------------------------------------------------------------- collector state
  wire [              SLOTS*4-1:0] slot_kind;
  wire [       SLOTS*ROW_BITS-1:0] slot_row;
  wire [       SLOTS*COL_BITS-1:0] slot_col;
  wire [                SLOTS-1:0] rspill_valid;
  wire [       SLOTS*COL_BITS-1:0] rspill_col;
  wire [                SLOTS-1:0] rspill_ptr_valid;
  wire [      SLOTS*SLOT_BITS-1:0] rspill_ptr;
  wire [                SLOTS-1:0] cspill_valid;
  wire [       SLOTS*ROW_BITS-1:0] cspill_row;
  wire [                SLOTS-1:0] cspill_ptr_valid;
  wire [      SLOTS*SLOT_BITS-1:0] cspill_ptr;

  // ---------------------------------------------------------------- analysis result
  wire [           SPARE_ROWS-1:0] ra_unusable_row;
  wire [           SPARE_COLS-1:0] ra_unusable_col;
  wire                             res_valid;
  wire                             res_ready;
  wire                             res_row;
  wire [            LINE_BITS-1:0] res_addr;
  wire                             res_last;

  // ---------------------------------------------------------------- ring port
  wire                             ring_start;
  wire [                      1:0] ring_mode;
  wire                             ring_set_fused;
  wire                             ring_update;
  wire                             ring_step;
  wire                             ring_valid;
  wire                             ring_bit;
  wire [             MEM_BITS-1:0] ring_memory;
  wire                             ring_entry_row;
  wire [                      2:0] ring_entry;
  wire                             ring_enable;
  wire                             ring_fused;
  wire                             ring_last;
  wire                             ring_in;
  wire                             ring_done;

  assign ready = fuse_ready;

  // ---------------------------------------------------------------- units
  hb_csr #(
      .MEMORIES(MEMORIES)
  ) u_csr (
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
      .bist_start       (bist_start),
      .bist_array       (bist_array),
      .bist_memory      (bist_memory),
      .bist_order       (bist_order),
      .bist_background  (bist_background),
      .bist_mcode       (bist_mcode),
      .bist_abort       (bist_abort),
      .bist_done        (bist_done),
      .bist_last_issue  (bist_last_issue),
      .cmp_test_only    (cmp_test_only),
      .cmp_log_clear    (cmp_log_clear),
      .cmp_flush        (cmp_flush),
      .cmp_idle         (cmp_idle),
      .cmp_fail_word    (cmp_fail_word),
      .cmp_stall_cycle  (cmp_stall_cycle),
      .fc_seed_start    (fc_seed_start),
      .fc_memory        (fc_memory),
      .fc_seed_done     (fc_seed_done),
      .fc_collect_done  (fc_collect_done),
      .fc_aborted       (fc_aborted),
      .fc_reason        (fc_reason),
      .ra_start         (ra_start),
      .ra_abort         (ra_abort),
      .ra_done          (ra_done),
      .ra_repairable    (ra_repairable),
      .ra_has_new       (ra_has_new),
      .rep_start        (rep_start),
      .rep_cmd          (rep_cmd),
      .rep_memory       (rep_memory),
      .rep_done         (rep_done),
      .rep_rows_used    (rep_rows_used),
      .rep_cols_used    (rep_cols_used),
      .rep_unfused      (rep_unfused),
      .fuse_prog_start  (fuse_prog_start),
      .fuse_abort       (fuse_abort),
      .fuse_read_cycles (fuse_read_cycles),
      .fuse_pulse_cycles(fuse_pulse_cycles),
      .fuse_prog_done   (fuse_prog_done),
      .fuse_status      (fuse_status),
      .fuse_headers_used(fuse_headers_used),
      .fuse_bits_used   (fuse_bits_used),
      .fuse_ready       (fuse_ready)
  );

  hb_bist #(
      .SPARE_ROWS    (SPARE_ROWS),
      .SPARE_COLS    (SPARE_COLS),
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .MEM_ROWS      (MEM_ROWS),
      .MEM_MUX_LOG2  (MEM_MUX_LOG2),
      .MEM_WIDTH     (MEM_WIDTH),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_bist (
      .clk            (clk),
      .rst_n          (rst_n),
      .bist_start     (bist_start),
      .bist_array     (bist_array),
      .bist_memory    (bist_memory),
      .bist_order     (bist_order),
      .bist_background(bist_background),
      .bist_mcode     (bist_mcode),
      .bist_abort     (bist_abort),
      .bist_done      (bist_done),
      .bist_last_issue(bist_last_issue),
      .m_op_valid     (op_valid),
      .m_op_stall     (op_stall),
      .m_op_write     (op_write),
      .m_op_invert    (op_invert),
      .m_op_row       (op_row),
      .m_op_mux       (op_mux),
      .m_op_spare_row (op_spare_row),
      .m_op_spare_col (op_spare_col),
      .m_op_phase     (op_phase),
      .m_op_background(op_background),
      .m_op_memory    (op_memory),
      .m_op_last      (op_last)
  );

  hb_cmp #(
      .SPARE_ROWS    (SPARE_ROWS),
      .SPARE_COLS    (SPARE_COLS),
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .WORD_BITS     (WORD_BITS),
      .MEM_MUX_LOG2  (MEM_MUX_LOG2),
      .MEM_WIDTH     (MEM_WIDTH),
      .MEM_INTERLEAVE(MEM_INTERLEAVE),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_cmp (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_op_valid     (op_valid),
      .s_op_stall     (op_stall),
      .s_op_write     (op_write),
      .s_op_invert    (op_invert),
      .s_op_row       (op_row),
      .s_op_mux       (op_mux),
      .s_op_spare_row (op_spare_row),
      .s_op_spare_col (op_spare_col),
      .s_op_phase     (op_phase),
      .s_op_background(op_background),
      .s_op_memory    (op_memory),
      .s_op_last      (op_last),
      .m_mem_ce       (m_mem_ce),
      .m_mem_we       (m_mem_we),
      .m_mem_addr     (m_mem_addr),
      .m_mem_wdata    (m_mem_wdata),
      .m_mem_spare_row(m_mem_spare_row),
      .m_mem_spare_col(m_mem_spare_col),
      .s_mem_rdata    (s_mem_rdata),
      .m_fw_valid     (fw_valid),
      .m_fw_ready     (fw_ready),
      .m_fw_row       (fw_row),
      .m_fw_count     (fw_count),
      .m_fw_cols      (fw_cols),
      .m_fw_last      (fw_last),
      .cov_row        (cov_row),
      .cov_valid      (cov_valid),
      .cmp_test_only  (cmp_test_only),
      .cmp_log_clear  (cmp_log_clear),
      .cmp_flush      (cmp_flush),
      .cmp_idle       (cmp_idle),
      .cmp_fail_word  (cmp_fail_word),
      .cmp_stall_cycle(cmp_stall_cycle),
      .log_row_fail   (log_row_fail),
      .log_row_multi  (log_row_multi),
      .log_row_line   (log_row_line),
      .log_col_fail   (log_col_fail),
      .log_col_multi  (log_col_multi),
      .log_col_line   (log_col_line),
      .log_cross      (log_cross)
  );

  hb_fc #(
      .SPARE_ROWS    (SPARE_ROWS),
      .SPARE_COLS    (SPARE_COLS),
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_fc (
      .clk             (clk),
      .rst_n           (rst_n),
      .fc_seed_start   (fc_seed_start),
      .fc_memory       (fc_memory),
      .fc_seed_done    (fc_seed_done),
      .fc_collect_done (fc_collect_done),
      .fc_aborted      (fc_aborted),
      .fc_reason       (fc_reason),
      .inuse_row_en    (inuse_row_en),
      .inuse_row_addr  (inuse_row_addr),
      .inuse_col_en    (inuse_col_en),
      .inuse_col_addr  (inuse_col_addr),
      .log_row_fail    (log_row_fail),
      .log_row_multi   (log_row_multi),
      .log_row_line    (log_row_line),
      .log_col_fail    (log_col_fail),
      .log_col_multi   (log_col_multi),
      .log_col_line    (log_col_line),
      .log_cross       (log_cross),
      .s_fw_valid      (fw_valid),
      .s_fw_ready      (fw_ready),
      .s_fw_row        (fw_row),
      .s_fw_count      (fw_count),
      .s_fw_cols       (fw_cols),
      .s_fw_last       (fw_last),
      .cov_row         (cov_row),
      .cov_valid       (cov_valid),
      .slot_kind       (slot_kind),
      .slot_row        (slot_row),
      .slot_col        (slot_col),
      .rspill_valid    (rspill_valid),
      .rspill_col      (rspill_col),
      .rspill_ptr_valid(rspill_ptr_valid),
      .rspill_ptr      (rspill_ptr),
      .cspill_valid    (cspill_valid),
      .cspill_row      (cspill_row),
      .cspill_ptr_valid(cspill_ptr_valid),
      .cspill_ptr      (cspill_ptr)
  );

  hb_ra #(
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .MEMORIES  (MEMORIES),
      .ROW_BITS  (ROW_BITS),
      .COL_BITS  (COL_BITS)
  ) u_ra (
      .clk             (clk),
      .rst_n           (rst_n),
      .ra_start        (ra_start),
      .ra_abort        (ra_abort),
      .ra_done         (ra_done),
      .ra_repairable   (ra_repairable),
      .ra_has_new      (ra_has_new),
      .ra_unusable_row (ra_unusable_row),
      .ra_unusable_col (ra_unusable_col),
      .slot_kind       (slot_kind),
      .slot_row        (slot_row),
      .slot_col        (slot_col),
      .rspill_valid    (rspill_valid),
      .rspill_col      (rspill_col),
      .rspill_ptr_valid(rspill_ptr_valid),
      .rspill_ptr      (rspill_ptr),
      .cspill_valid    (cspill_valid),
      .cspill_row      (cspill_row),
      .cspill_ptr_valid(cspill_ptr_valid),
      .cspill_ptr      (cspill_ptr),
      .m_res_valid     (res_valid),
      .m_res_ready     (res_ready),
      .m_res_row       (res_row),
      .m_res_addr      (res_addr),
      .m_res_last      (res_last)
  );

  hb_rep #(
      .SPARE_ROWS    (SPARE_ROWS),
      .SPARE_COLS    (SPARE_COLS),
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_rep (
      .clk             (clk),
      .rst_n           (rst_n),
      .rep_start       (rep_start),
      .rep_cmd         (rep_cmd),
      .rep_memory      (rep_memory),
      .rep_done        (rep_done),
      .inuse_row_en    (inuse_row_en),
      .inuse_row_addr  (inuse_row_addr),
      .inuse_col_en    (inuse_col_en),
      .inuse_col_addr  (inuse_col_addr),
      .rep_rows_used   (rep_rows_used),
      .rep_cols_used   (rep_cols_used),
      .rep_unfused     (rep_unfused),
      .s_res_valid     (res_valid),
      .s_res_ready     (res_ready),
      .s_res_row       (res_row),
      .s_res_addr      (res_addr),
      .s_res_last      (res_last),
      .ra_unusable_row (ra_unusable_row),
      .ra_unusable_col (ra_unusable_col),
      .m_chain_shift   (m_chain_shift),
      .m_chain_si      (m_chain_si),
      .m_chain_update  (m_chain_update),
      .s_chain_so      (s_chain_so),
      .s_ring_start    (ring_start),
      .s_ring_mode     (ring_mode),
      .s_ring_set_fused(ring_set_fused),
      .s_ring_update   (ring_update),
      .s_ring_step     (ring_step),
      .s_ring_valid    (ring_valid),
      .s_ring_bit      (ring_bit),
      .s_ring_memory   (ring_memory),
      .s_ring_entry_row(ring_entry_row),
      .s_ring_entry    (ring_entry),
      .s_ring_enable   (ring_enable),
      .s_ring_fused    (ring_fused),
      .s_ring_last     (ring_last),
      .s_ring_in       (ring_in),
      .s_ring_done     (ring_done)
  );

  hb_fuse #(
      .SPARE_ROWS    (SPARE_ROWS),
      .SPARE_COLS    (SPARE_COLS),
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .FUSE_BITS     (FUSE_BITS),
      .FUSE_BLOCKS   (FUSE_BLOCKS),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_fuse (
      .clk              (clk),
      .rst_n            (rst_n),
      .fuse_prog_start  (fuse_prog_start),
      .fuse_abort       (fuse_abort),
      .fuse_read_cycles (fuse_read_cycles),
      .fuse_pulse_cycles(fuse_pulse_cycles),
      .fuse_prog_done   (fuse_prog_done),
      .fuse_status      (fuse_status),
      .fuse_headers_used(fuse_headers_used),
      .fuse_bits_used   (fuse_bits_used),
      .fuse_ready       (fuse_ready),
      .m_fuse_read      (m_fuse_read),
      .m_fuse_addr      (m_fuse_addr),
      .s_fuse_rdata     (s_fuse_rdata),
      .s_fuse_wait      (s_fuse_wait),
      .m_fuse_prog      (m_fuse_prog),
      .m_fuse_prog_addr (m_fuse_prog_addr),
      .m_ring_start     (ring_start),
      .m_ring_mode      (ring_mode),
      .m_ring_set_fused (ring_set_fused),
      .m_ring_update    (ring_update),
      .m_ring_step      (ring_step),
      .m_ring_valid     (ring_valid),
      .m_ring_bit       (ring_bit),
      .m_ring_memory    (ring_memory),
      .m_ring_entry_row (ring_entry_row),
      .m_ring_entry     (ring_entry),
      .m_ring_enable    (ring_enable),
      .m_ring_fused     (ring_fused),
      .m_ring_last      (ring_last),
      .m_ring_in        (ring_in),
      .m_ring_done      (ring_done)
  );

endmodule

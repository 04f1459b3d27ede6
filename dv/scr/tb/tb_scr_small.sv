// =============================================================================
// tb_scr_small.sv : testbench top of the small engine build
// =============================================================================

module tb_scr_small;
  localparam string BUILD = "small";
  localparam int MEMORIES = 4;
  localparam int ROW_BITS = 9;
  localparam int COL_BITS = 9;
  localparam int WORD_BITS = 64;
  localparam bit [MEMORIES*16-1:0] MEM_ROWS = 64'h0040_0080_0100_0200;
  localparam bit [MEMORIES*4-1:0] MEM_MUX_LOG2 = 16'h4123;
  localparam bit [MEMORIES*8-1:0] MEM_WIDTH = 32'h0810_2840;
  localparam bit [MEMORIES-1:0] MEM_INTERLEAVE = 4'h5;
  localparam bit [MEMORIES*4-1:0] MEM_SPARE_ROWS = 16'h0323;
  localparam bit [MEMORIES*4-1:0] MEM_SPARE_COLS = 16'h3133;

  `include "hb_scr_tb_body.svh"

  hb_scrub_small u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .irq            (irq),
      .s_apb_psel     (tb_if.psel),
      .s_apb_penable  (tb_if.penable),
      .s_apb_pwrite   (tb_if.pwrite),
      .s_apb_paddr    (tb_if.paddr),
      .s_apb_pwdata   (tb_if.pwdata),
      .s_apb_pstrb    (tb_if.pstrb),
      .s_apb_pprot    (tb_if.pprot),
      .s_apb_prdata   (tb_if.prdata),
      .s_apb_pready   (tb_if.pready),
      .s_apb_pslverr  (tb_if.pslverr),
      .s_fn_ce        (s_fn_ce),
      .s_fn_we        (s_fn_we),
      .s_fn_addr      (s_fn_addr),
      .s_fn_wdata     (s_fn_wdata),
      .s_fn_ready     (s_fn_ready),
      .s_fn_rdata     (s_fn_rdata),
      .m_mem_ce       (m_mem_ce),
      .m_mem_we       (m_mem_we),
      .m_mem_addr     (m_mem_addr),
      .m_mem_wdata    (m_mem_wdata),
      .m_mem_spare_row(m_mem_spare_row),
      .m_mem_spare_col(m_mem_spare_col),
      .s_mem_rdata    (s_mem_rdata),
      .s_event_valid  (s_event_valid),
      .s_event_memory (s_event_memory),
      .s_event_addr   (s_event_addr),
      .m_chain_shift  (m_chain_shift),
      .m_chain_si     (m_chain_si),
      .m_chain_update (m_chain_update),
      .s_chain_so     (s_chain_so),
      .m_chain_request(m_chain_request),
      .s_chain_grant  (s_chain_grant)
  );
endmodule

// =============================================================================
// tb_small.sv : testbench top of the small build
// =============================================================================

module tb_small;
  localparam bit BUILD_LARGE = 1'b0;
  localparam bit FUSE_WAIT   = 1'b0;
  localparam int MEMORIES    = 4;
  localparam int ROW_BITS    = 9;
  localparam int COL_BITS    = 9;
  localparam int WORD_BITS   = 64;
  localparam int FUSE_BITS   = 1024;

  `include "hb_tb_body.svh"

  hb_bisr_small u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ready           (ready),
      .irq             (irq),
      .s_apb_psel      (tb_if.psel),
      .s_apb_penable   (tb_if.penable),
      .s_apb_pwrite    (tb_if.pwrite),
      .s_apb_paddr     (tb_if.paddr),
      .s_apb_pwdata    (tb_if.pwdata),
      .s_apb_pstrb     (tb_if.pstrb),
      .s_apb_pprot     (tb_if.pprot),
      .s_apb_prdata    (tb_if.prdata),
      .s_apb_pready    (tb_if.pready),
      .s_apb_pslverr   (tb_if.pslverr),
      .m_mem_ce        (m_mem_ce),
      .m_mem_we        (m_mem_we),
      .m_mem_addr      (m_mem_addr),
      .m_mem_wdata     (m_mem_wdata),
      .m_mem_spare_row (m_mem_spare_row),
      .m_mem_spare_col (m_mem_spare_col),
      .s_mem_rdata     (s_mem_rdata),
      .m_chain_shift   (m_chain_shift),
      .m_chain_si      (m_chain_si),
      .s_chain_so      (s_chain_so),
      .m_chain_update  (m_chain_update),
      .m_fuse_read     (m_fuse_read),
      .m_fuse_addr     (m_fuse_addr),
      .s_fuse_rdata    (s_fuse_rdata),
      .m_fuse_prog     (m_fuse_prog),
      .m_fuse_prog_addr(m_fuse_prog_addr)
  );
endmodule

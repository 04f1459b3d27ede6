// =============================================================================
// hb_tan_test.v : test tree with four small controllers
// =============================================================================

module hb_tan_test #(
    parameter [127:0] WIN_BASE = {32'd4608, 32'd3072, 32'd1024, 32'd0},
    parameter [127:0] WIN_SIZE = {32'd1024, 32'd1536, 32'd2048, 32'd1024}
) (
    clk,
    rst_n,
    irq,
    ready,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    m_fuse_read,
    m_fuse_addr,
    s_fuse_rdata,
    m_fuse_prog,
    m_fuse_prog_addr,
    ctrl_rst_n,
    m_mem_ce,
    m_mem_we,
    m_mem_addr,
    m_mem_wdata,
    m_mem_spare_row,
    m_mem_spare_col,
    s_mem_rdata,
    m_chain_shift,
    m_chain_si,
    s_chain_so,
    m_chain_update
);

  // ---------------------------------------------------------------- build
  localparam integer LEAVES = 4;
  localparam integer FUSE_BOX_BITS = 8192;
  localparam integer BOX_ADDR_BITS = $clog2(FUSE_BOX_BITS);
  localparam integer FUSE_ADDR_BITS = 10;
  localparam integer CTRL_FUSE_BITS = 1 << FUSE_ADDR_BITS;
  localparam integer WORD_ADDR = FUSE_ADDR_BITS - 5;

  // geometry of hb_bisr_small
  localparam integer MEMORIES = 4;
  localparam integer ROW_BITS = 9;
  localparam integer WORD_BITS = 64;

  // ---------------------------------------------------------------- ports
  input wire clk;
  input wire rst_n;
  output wire irq;
  output wire ready;

  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [19:0] s_apb_paddr;
  input wire [31:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  input wire [2:0] s_apb_pprot;
  output wire [31:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  output wire m_fuse_read;
  output wire [BOX_ADDR_BITS-6:0] m_fuse_addr;
  input wire [31:0] s_fuse_rdata;
  output wire m_fuse_prog;
  output wire [BOX_ADDR_BITS-1:0] m_fuse_prog_addr;

  input wire [LEAVES-1:0] ctrl_rst_n;

  output wire [LEAVES*MEMORIES-1:0] m_mem_ce;
  output wire [LEAVES-1:0] m_mem_we;
  output wire [LEAVES*(ROW_BITS+4)-1:0] m_mem_addr;
  output wire [LEAVES*WORD_BITS-1:0] m_mem_wdata;
  output wire [LEAVES-1:0] m_mem_spare_row;
  output wire [LEAVES-1:0] m_mem_spare_col;
  input wire [LEAVES*MEMORIES*WORD_BITS-1:0] s_mem_rdata;

  output wire [LEAVES-1:0] m_chain_shift;
  output wire [LEAVES-1:0] m_chain_si;
  input wire [LEAVES-1:0] s_chain_so;
  output wire [LEAVES-1:0] m_chain_update;

  // ---------------------------------------------------------------- network
  wire [               LEAVES-1:0] ctrl_irq;
  wire [               LEAVES-1:0] ctrl_ready;
  wire [               LEAVES-1:0] apb_psel;
  wire [               LEAVES-1:0] apb_penable;
  wire [               LEAVES-1:0] apb_pwrite;
  wire [            LEAVES*12-1:0] apb_paddr;
  wire [            LEAVES*32-1:0] apb_pwdata;
  wire [             LEAVES*4-1:0] apb_pstrb;
  wire [             LEAVES*3-1:0] apb_pprot;
  wire [            LEAVES*32-1:0] apb_prdata;
  wire [               LEAVES-1:0] apb_pready;
  wire [               LEAVES-1:0] apb_pslverr;
  wire [               LEAVES-1:0] fuse_read;
  wire [     LEAVES*WORD_ADDR-1:0] fuse_addr;
  wire [            LEAVES*32-1:0] fuse_rdata;
  wire [               LEAVES-1:0] fuse_prog;
  wire [LEAVES*FUSE_ADDR_BITS-1:0] fuse_prog_addr;
  wire [               LEAVES-1:0] fuse_wait;

  // Every window must hold its controller's whole fuse array, or a block
  // cut at the window edge would burn a header at every later insertion.
  hb_tan_stress #(
      .FUSE_ADDR_BITS (FUSE_ADDR_BITS),
      .MIN_WINDOW_BITS(CTRL_FUSE_BITS),
      .WIN_BASE       (WIN_BASE),
      .WIN_SIZE       (WIN_SIZE)
  ) u_network (
      .clk                  (clk),
      .rst_n                (rst_n),
      .irq                  (irq),
      .ready                (ready),
      .s_apb_psel           (s_apb_psel),
      .s_apb_penable        (s_apb_penable),
      .s_apb_pwrite         (s_apb_pwrite),
      .s_apb_paddr          (s_apb_paddr),
      .s_apb_pwdata         (s_apb_pwdata),
      .s_apb_pstrb          (s_apb_pstrb),
      .s_apb_pprot          (s_apb_pprot),
      .s_apb_prdata         (s_apb_prdata),
      .s_apb_pready         (s_apb_pready),
      .s_apb_pslverr        (s_apb_pslverr),
      .m_fuse_read          (m_fuse_read),
      .m_fuse_addr          (m_fuse_addr),
      .s_fuse_rdata         (s_fuse_rdata),
      .m_fuse_prog          (m_fuse_prog),
      .m_fuse_prog_addr     (m_fuse_prog_addr),
      .ctrl_rst_n           (ctrl_rst_n),
      .ctrl_irq             (ctrl_irq),
      .ctrl_ready           (ctrl_ready),
      .m_apb_psel           (apb_psel),
      .m_apb_penable        (apb_penable),
      .m_apb_pwrite         (apb_pwrite),
      .m_apb_paddr          (apb_paddr),
      .m_apb_pwdata         (apb_pwdata),
      .m_apb_pstrb          (apb_pstrb),
      .m_apb_pprot          (apb_pprot),
      .m_apb_prdata         (apb_prdata),
      .m_apb_pready         (apb_pready),
      .m_apb_pslverr        (apb_pslverr),
      .s_ctrl_fuse_read     (fuse_read),
      .s_ctrl_fuse_addr     (fuse_addr),
      .s_ctrl_fuse_rdata    (fuse_rdata),
      .s_ctrl_fuse_prog     (fuse_prog),
      .s_ctrl_fuse_prog_addr(fuse_prog_addr),
      .s_ctrl_fuse_wait     (fuse_wait)
  );

  // ---------------------------------------------------------------- controllers
  genvar k;
  generate
    for (k = 0; k < LEAVES; k = k + 1) begin : g_controller
      hb_bisr_net u_bisr (
          .clk             (clk),
          .rst_n           (ctrl_rst_n[k]),
          .ready           (ctrl_ready[k]),
          .irq             (ctrl_irq[k]),
          .s_apb_psel      (apb_psel[k]),
          .s_apb_penable   (apb_penable[k]),
          .s_apb_pwrite    (apb_pwrite[k]),
          .s_apb_paddr     (apb_paddr[k*12+:12]),
          .s_apb_pwdata    (apb_pwdata[k*32+:32]),
          .s_apb_pstrb     (apb_pstrb[k*4+:4]),
          .s_apb_pprot     (apb_pprot[k*3+:3]),
          .s_apb_prdata    (apb_prdata[k*32+:32]),
          .s_apb_pready    (apb_pready[k]),
          .s_apb_pslverr   (apb_pslverr[k]),
          .m_mem_ce        (m_mem_ce[k*MEMORIES+:MEMORIES]),
          .m_mem_we        (m_mem_we[k]),
          .m_mem_addr      (m_mem_addr[k*(ROW_BITS+4)+:ROW_BITS+4]),
          .m_mem_wdata     (m_mem_wdata[k*WORD_BITS+:WORD_BITS]),
          .m_mem_spare_row (m_mem_spare_row[k]),
          .m_mem_spare_col (m_mem_spare_col[k]),
          .s_mem_rdata     (s_mem_rdata[k*MEMORIES*WORD_BITS+:MEMORIES*WORD_BITS]),
          .m_chain_shift   (m_chain_shift[k]),
          .m_chain_si      (m_chain_si[k]),
          .s_chain_so      (s_chain_so[k]),
          .m_chain_update  (m_chain_update[k]),
          .m_fuse_read     (fuse_read[k]),
          .m_fuse_addr     (fuse_addr[k*WORD_ADDR+:WORD_ADDR]),
          .s_fuse_rdata    (fuse_rdata[k*32+:32]),
          .m_fuse_prog     (fuse_prog[k]),
          .m_fuse_prog_addr(fuse_prog_addr[k*FUSE_ADDR_BITS+:FUSE_ADDR_BITS]),
          .s_fuse_wait     (fuse_wait[k])
      );
    end
  endgenerate

endmodule

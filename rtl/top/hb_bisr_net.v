// =============================================================================
// hb_bisr_net.v : small build behind an access network leaf
// =============================================================================

module hb_bisr_net (
    clk,
    rst_n,
    ready,
    irq,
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
    m_chain_update,
    m_fuse_read,
    m_fuse_addr,
    s_fuse_rdata,
    s_fuse_wait,
    m_fuse_prog,
    m_fuse_prog_addr
);

  // ---------------------------------------------------------------- build
  localparam integer SPARE_ROWS = 3;
  localparam integer SPARE_COLS = 3;
  localparam integer MEMORIES = 4;
  localparam integer ROW_BITS = 9;
  localparam integer COL_BITS = 9;
  localparam integer WORD_BITS = 64;
  localparam integer FUSE_BITS = 1024;
  localparam integer FUSE_BLOCKS = 4;
  localparam integer FUSE_ADDR_BITS = $clog2(FUSE_BITS);

  // ---------------------------------------------------------------- default group
  localparam [MEMORIES*16-1:0] MEM_ROWS = 64'h0040_0080_0100_0200;
  localparam [MEMORIES*4-1:0] MEM_MUX_LOG2 = 16'h4123;
  localparam [MEMORIES*8-1:0] MEM_WIDTH = 32'h0810_2840;
  localparam [MEMORIES-1:0] MEM_INTERLEAVE = 4'h5;
  localparam [MEMORIES*4-1:0] MEM_SPARE_ROWS = 16'h0323;
  localparam [MEMORIES*4-1:0] MEM_SPARE_COLS = 16'h3133;

  // ---------------------------------------------------------------- ports
  input wire clk;
  input wire rst_n;
  output wire ready;
  output wire irq;

  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [11:0] s_apb_paddr;
  input wire [31:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  input wire [2:0] s_apb_pprot;
  output wire [31:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  output wire [MEMORIES-1:0] m_mem_ce;
  output wire m_mem_we;
  output wire [ROW_BITS+3:0] m_mem_addr;
  output wire [WORD_BITS-1:0] m_mem_wdata;
  output wire m_mem_spare_row;
  output wire m_mem_spare_col;
  input wire [MEMORIES*WORD_BITS-1:0] s_mem_rdata;

  output wire m_chain_shift;
  output wire m_chain_si;
  input wire s_chain_so;
  output wire m_chain_update;

  output wire m_fuse_read;
  output wire [FUSE_ADDR_BITS-6:0] m_fuse_addr;
  input wire [31:0] s_fuse_rdata;
  input wire s_fuse_wait;
  output wire m_fuse_prog;
  output wire [FUSE_ADDR_BITS-1:0] m_fuse_prog_addr;

  hb_bisr #(
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .MEMORIES(MEMORIES),
      .ROW_BITS(ROW_BITS),
      .COL_BITS(COL_BITS),
      .WORD_BITS(WORD_BITS),
      .FUSE_BITS(FUSE_BITS),
      .FUSE_BLOCKS(FUSE_BLOCKS),
      .MEM_ROWS(MEM_ROWS),
      .MEM_MUX_LOG2(MEM_MUX_LOG2),
      .MEM_WIDTH(MEM_WIDTH),
      .MEM_INTERLEAVE(MEM_INTERLEAVE),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_bisr (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .irq(irq),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_mem_ce(m_mem_ce),
      .m_mem_we(m_mem_we),
      .m_mem_addr(m_mem_addr),
      .m_mem_wdata(m_mem_wdata),
      .m_mem_spare_row(m_mem_spare_row),
      .m_mem_spare_col(m_mem_spare_col),
      .s_mem_rdata(s_mem_rdata),
      .m_chain_shift(m_chain_shift),
      .m_chain_si(m_chain_si),
      .s_chain_so(s_chain_so),
      .m_chain_update(m_chain_update),
      .m_fuse_read(m_fuse_read),
      .m_fuse_addr(m_fuse_addr),
      .s_fuse_rdata(s_fuse_rdata),
      .s_fuse_wait(s_fuse_wait),
      .m_fuse_prog(m_fuse_prog),
      .m_fuse_prog_addr(m_fuse_prog_addr)
  );

endmodule

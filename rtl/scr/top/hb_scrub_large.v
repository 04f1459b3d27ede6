// =============================================================================
// hb_scrub_large.v : large build wrapper
// =============================================================================

module hb_scrub_large (
    clk,
    rst_n,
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
    s_fn_ce,
    s_fn_we,
    s_fn_addr,
    s_fn_wdata,
    s_fn_ready,
    s_fn_rdata,
    m_mem_ce,
    m_mem_we,
    m_mem_addr,
    m_mem_wdata,
    m_mem_spare_row,
    m_mem_spare_col,
    s_mem_rdata,
    s_event_valid,
    s_event_memory,
    s_event_addr,
    m_chain_shift,
    m_chain_si,
    m_chain_update,
    s_chain_so,
    m_chain_request,
    s_chain_grant
);

  // ---------------------------------------------------------------- build
  localparam integer SPARE_ROWS = 5;
  localparam integer SPARE_COLS = 5;
  localparam integer MEMORIES = 16;
  localparam integer ROW_BITS = 10;
  localparam integer COL_BITS = 10;
  localparam integer WORD_BITS = 128;
  localparam integer EVENT_DEPTH = 4;
  localparam integer LOG_DEPTH = 8;
  localparam integer MEM_BITS = $clog2(MEMORIES);
  localparam integer ADDR_BITS = ROW_BITS + 4;

  // ---------------------------------------------------------------- default group
  localparam [MEMORIES*16-1:0] MEM_ROWS = 256'h0100_00C0_0080_0040_0100_00C0_0080_0040_0100_00C0_0080_0040_0400_0100_0200_0400;
  localparam [MEMORIES*4-1:0] MEM_MUX_LOG2 = 64'h4321_4321_4321_1234;
  localparam [MEMORIES*8-1:0] MEM_WIDTH = 128'h0818_1008_1810_0818_1008_1810_2080_4840;
  localparam [MEMORIES-1:0] MEM_INTERLEAVE = 16'hAAA5;
  localparam [MEMORIES*4-1:0] MEM_SPARE_ROWS = 64'h4545_4545_4545_0455;
  localparam [MEMORIES*4-1:0] MEM_SPARE_COLS = 64'h5345_3453_4534_5355;

  // ---------------------------------------------------------------- ports
  input wire clk;
  input wire rst_n;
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

  input wire [MEMORIES-1:0] s_fn_ce;
  input wire [MEMORIES-1:0] s_fn_we;
  input wire [MEMORIES*ADDR_BITS-1:0] s_fn_addr;
  input wire [MEMORIES*WORD_BITS-1:0] s_fn_wdata;
  output wire [MEMORIES-1:0] s_fn_ready;
  output wire [MEMORIES*WORD_BITS-1:0] s_fn_rdata;

  output wire [MEMORIES-1:0] m_mem_ce;
  output wire [MEMORIES-1:0] m_mem_we;
  output wire [MEMORIES*ADDR_BITS-1:0] m_mem_addr;
  output wire [MEMORIES*WORD_BITS-1:0] m_mem_wdata;
  output wire [MEMORIES-1:0] m_mem_spare_row;
  output wire [MEMORIES-1:0] m_mem_spare_col;
  input wire [MEMORIES*WORD_BITS-1:0] s_mem_rdata;

  input wire s_event_valid;
  input wire [MEM_BITS-1:0] s_event_memory;
  input wire [ADDR_BITS-1:0] s_event_addr;

  output wire m_chain_shift;
  output wire m_chain_si;
  output wire m_chain_update;
  input wire s_chain_so;
  output wire m_chain_request;
  input wire s_chain_grant;

  hb_scrub #(
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .MEMORIES(MEMORIES),
      .ROW_BITS(ROW_BITS),
      .COL_BITS(COL_BITS),
      .WORD_BITS(WORD_BITS),
      .MEM_ROWS(MEM_ROWS),
      .MEM_MUX_LOG2(MEM_MUX_LOG2),
      .MEM_WIDTH(MEM_WIDTH),
      .MEM_INTERLEAVE(MEM_INTERLEAVE),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS),
      .EVENT_DEPTH(EVENT_DEPTH),
      .LOG_DEPTH(LOG_DEPTH)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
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
      .s_fn_ce(s_fn_ce),
      .s_fn_we(s_fn_we),
      .s_fn_addr(s_fn_addr),
      .s_fn_wdata(s_fn_wdata),
      .s_fn_ready(s_fn_ready),
      .s_fn_rdata(s_fn_rdata),
      .m_mem_ce(m_mem_ce),
      .m_mem_we(m_mem_we),
      .m_mem_addr(m_mem_addr),
      .m_mem_wdata(m_mem_wdata),
      .m_mem_spare_row(m_mem_spare_row),
      .m_mem_spare_col(m_mem_spare_col),
      .s_mem_rdata(s_mem_rdata),
      .s_event_valid(s_event_valid),
      .s_event_memory(s_event_memory),
      .s_event_addr(s_event_addr),
      .m_chain_shift(m_chain_shift),
      .m_chain_si(m_chain_si),
      .m_chain_update(m_chain_update),
      .s_chain_so(s_chain_so),
      .m_chain_request(m_chain_request),
      .s_chain_grant(s_chain_grant)
  );

endmodule

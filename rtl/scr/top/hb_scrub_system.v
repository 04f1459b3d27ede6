// =============================================================================
// hb_scrub_system.v : controller and engine sharing four macros
// =============================================================================

module hb_scrub_system (
    clk,
    ctrl_rst_n,
    scr_rst_n,
    ready,
    ctrl_irq,
    scr_irq,
    reload_required,
    s_ctrl_apb_psel,
    s_ctrl_apb_penable,
    s_ctrl_apb_pwrite,
    s_ctrl_apb_paddr,
    s_ctrl_apb_pwdata,
    s_ctrl_apb_pstrb,
    s_ctrl_apb_pprot,
    s_ctrl_apb_prdata,
    s_ctrl_apb_pready,
    s_ctrl_apb_pslverr,
    s_scr_apb_psel,
    s_scr_apb_penable,
    s_scr_apb_pwrite,
    s_scr_apb_paddr,
    s_scr_apb_pwdata,
    s_scr_apb_pstrb,
    s_scr_apb_pprot,
    s_scr_apb_prdata,
    s_scr_apb_pready,
    s_scr_apb_pslverr,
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
    m_fuse_read,
    m_fuse_addr,
    s_fuse_rdata,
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
  localparam integer EVENT_DEPTH = 4;
  localparam integer LOG_DEPTH = 8;
  localparam integer MEM_BITS = $clog2(MEMORIES);
  localparam integer ADDR_BITS = ROW_BITS + 4;

  // ---------------------------------------------------------------- default group
  localparam [MEMORIES*16-1:0] MEM_ROWS = 64'h0040_0080_0100_0200;
  localparam [MEMORIES*4-1:0] MEM_MUX_LOG2 = 16'h4123;
  localparam [MEMORIES*8-1:0] MEM_WIDTH = 32'h0810_2840;
  localparam [MEMORIES-1:0] MEM_INTERLEAVE = 4'h5;
  localparam [MEMORIES*4-1:0] MEM_SPARE_ROWS = 16'h0323;
  localparam [MEMORIES*4-1:0] MEM_SPARE_COLS = 16'h3133;

  // macro bits of the repair chain
  function integer chain_length;
    input integer unused;
    integer memory;
    begin
      chain_length = 0;
      for (memory = 0; memory < MEMORIES; memory = memory + 1) begin
        chain_length = chain_length + MEM_SPARE_ROWS[memory*4+:4] * (ROW_BITS + 1)
                     + MEM_SPARE_COLS[memory*4+:4] * (COL_BITS + 1);
      end
    end
  endfunction

  localparam integer CHAIN_LENGTH = chain_length(0);

  // ---------------------------------------------------------------- ports
  input wire clk;
  input wire ctrl_rst_n;
  input wire scr_rst_n;
  output wire ready;
  output wire ctrl_irq;
  output wire scr_irq;
  output wire reload_required;

  input wire s_ctrl_apb_psel;
  input wire s_ctrl_apb_penable;
  input wire s_ctrl_apb_pwrite;
  input wire [11:0] s_ctrl_apb_paddr;
  input wire [31:0] s_ctrl_apb_pwdata;
  input wire [3:0] s_ctrl_apb_pstrb;
  input wire [2:0] s_ctrl_apb_pprot;
  output wire [31:0] s_ctrl_apb_prdata;
  output wire s_ctrl_apb_pready;
  output wire s_ctrl_apb_pslverr;

  input wire s_scr_apb_psel;
  input wire s_scr_apb_penable;
  input wire s_scr_apb_pwrite;
  input wire [11:0] s_scr_apb_paddr;
  input wire [31:0] s_scr_apb_pwdata;
  input wire [3:0] s_scr_apb_pstrb;
  input wire [2:0] s_scr_apb_pprot;
  output wire [31:0] s_scr_apb_prdata;
  output wire s_scr_apb_pready;
  output wire s_scr_apb_pslverr;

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

  output wire m_fuse_read;
  output wire [FUSE_ADDR_BITS-6:0] m_fuse_addr;
  input wire [31:0] s_fuse_rdata;
  output wire m_fuse_prog;
  output wire [FUSE_ADDR_BITS-1:0] m_fuse_prog_addr;

  // ---------------------------------------------------------------- controller
  wire [MEMORIES-1:0] ctrl_mem_ce;
  wire ctrl_mem_we;
  wire [ADDR_BITS-1:0] ctrl_mem_addr;
  wire [WORD_BITS-1:0] ctrl_mem_wdata;
  wire ctrl_mem_spare_row;
  wire ctrl_mem_spare_col;
  wire ctrl_chain_shift;
  wire ctrl_chain_si;
  wire ctrl_chain_update;
  wire ctrl_chain_so;

  hb_bisr #(
      .SPARE_ROWS    (SPARE_ROWS),
      .SPARE_COLS    (SPARE_COLS),
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .WORD_BITS     (WORD_BITS),
      .FUSE_BITS     (FUSE_BITS),
      .FUSE_BLOCKS   (FUSE_BLOCKS),
      .MEM_ROWS      (MEM_ROWS),
      .MEM_MUX_LOG2  (MEM_MUX_LOG2),
      .MEM_WIDTH     (MEM_WIDTH),
      .MEM_INTERLEAVE(MEM_INTERLEAVE),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_bisr (
      .clk             (clk),
      .rst_n           (ctrl_rst_n),
      .ready           (ready),
      .irq             (ctrl_irq),
      .s_apb_psel      (s_ctrl_apb_psel),
      .s_apb_penable   (s_ctrl_apb_penable),
      .s_apb_pwrite    (s_ctrl_apb_pwrite),
      .s_apb_paddr     (s_ctrl_apb_paddr),
      .s_apb_pwdata    (s_ctrl_apb_pwdata),
      .s_apb_pstrb     (s_ctrl_apb_pstrb),
      .s_apb_pprot     (s_ctrl_apb_pprot),
      .s_apb_prdata    (s_ctrl_apb_prdata),
      .s_apb_pready    (s_ctrl_apb_pready),
      .s_apb_pslverr   (s_ctrl_apb_pslverr),
      .m_mem_ce        (ctrl_mem_ce),
      .m_mem_we        (ctrl_mem_we),
      .m_mem_addr      (ctrl_mem_addr),
      .m_mem_wdata     (ctrl_mem_wdata),
      .m_mem_spare_row (ctrl_mem_spare_row),
      .m_mem_spare_col (ctrl_mem_spare_col),
      .s_mem_rdata     (s_mem_rdata),
      .m_chain_shift   (ctrl_chain_shift),
      .m_chain_si      (ctrl_chain_si),
      .s_chain_so      (ctrl_chain_so),
      .m_chain_update  (ctrl_chain_update),
      .m_fuse_read     (m_fuse_read),
      .m_fuse_addr     (m_fuse_addr),
      .s_fuse_rdata    (s_fuse_rdata),
      .s_fuse_wait     (1'b0),
      .m_fuse_prog     (m_fuse_prog),
      .m_fuse_prog_addr(m_fuse_prog_addr)
  );

  // ---------------------------------------------------------------- engine
  wire [MEMORIES-1:0] scr_mem_ce;
  wire [MEMORIES-1:0] scr_mem_we;
  wire [MEMORIES*ADDR_BITS-1:0] scr_mem_addr;
  wire [MEMORIES*WORD_BITS-1:0] scr_mem_wdata;
  wire [MEMORIES-1:0] scr_mem_spare_row;
  wire [MEMORIES-1:0] scr_mem_spare_col;
  wire scr_chain_shift;
  wire scr_chain_si;
  wire scr_chain_update;
  wire scr_chain_so;
  wire scr_chain_request;
  wire scr_chain_grant;

  hb_scrub #(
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
      .MEM_SPARE_COLS(MEM_SPARE_COLS),
      .EVENT_DEPTH   (EVENT_DEPTH),
      .LOG_DEPTH     (LOG_DEPTH)
  ) u_scrub (
      .clk            (clk),
      .rst_n          (scr_rst_n),
      .irq            (scr_irq),
      .s_apb_psel     (s_scr_apb_psel),
      .s_apb_penable  (s_scr_apb_penable),
      .s_apb_pwrite   (s_scr_apb_pwrite),
      .s_apb_paddr    (s_scr_apb_paddr),
      .s_apb_pwdata   (s_scr_apb_pwdata),
      .s_apb_pstrb    (s_scr_apb_pstrb),
      .s_apb_pprot    (s_scr_apb_pprot),
      .s_apb_prdata   (s_scr_apb_prdata),
      .s_apb_pready   (s_scr_apb_pready),
      .s_apb_pslverr  (s_scr_apb_pslverr),
      .s_fn_ce        (s_fn_ce),
      .s_fn_we        (s_fn_we),
      .s_fn_addr      (s_fn_addr),
      .s_fn_wdata     (s_fn_wdata),
      .s_fn_ready     (s_fn_ready),
      .s_fn_rdata     (s_fn_rdata),
      .m_mem_ce       (scr_mem_ce),
      .m_mem_we       (scr_mem_we),
      .m_mem_addr     (scr_mem_addr),
      .m_mem_wdata    (scr_mem_wdata),
      .m_mem_spare_row(scr_mem_spare_row),
      .m_mem_spare_col(scr_mem_spare_col),
      .s_mem_rdata    (s_mem_rdata),
      .s_event_valid  (s_event_valid),
      .s_event_memory (s_event_memory),
      .s_event_addr   (s_event_addr),
      .m_chain_shift  (scr_chain_shift),
      .m_chain_si     (scr_chain_si),
      .m_chain_update (scr_chain_update),
      .s_chain_so     (scr_chain_so),
      .m_chain_request(scr_chain_request),
      .s_chain_grant  (scr_chain_grant)
  );

  // ---------------------------------------------------------------- sharing
  // The multiplexer is in the controller's reset domain, so an engine reset
  // in mid-rotation is seen and flagged.
  hb_scr_chain_mux #(
      .L(CHAIN_LENGTH)
  ) u_chain_mux (
      .clk            (clk),
      .rst_n          (ctrl_rst_n),
      .ctrl_ready     (ready),
      .c_shift        (ctrl_chain_shift),
      .c_si           (ctrl_chain_si),
      .c_update       (ctrl_chain_update),
      .c_so           (ctrl_chain_so),
      .e_request      (scr_chain_request),
      .e_grant        (scr_chain_grant),
      .e_shift        (scr_chain_shift),
      .e_si           (scr_chain_si),
      .e_update       (scr_chain_update),
      .e_so           (scr_chain_so),
      .m_chain_shift  (m_chain_shift),
      .m_chain_si     (m_chain_si),
      .m_chain_update (m_chain_update),
      .s_chain_so     (s_chain_so),
      .reload_required(reload_required)
  );

  hb_scr_macro_mux #(
      .MEMORIES (MEMORIES),
      .ROW_BITS (ROW_BITS),
      .WORD_BITS(WORD_BITS)
  ) u_macro_mux (
      .c_mem_ce       (ctrl_mem_ce),
      .c_mem_we       (ctrl_mem_we),
      .c_mem_addr     (ctrl_mem_addr),
      .c_mem_wdata    (ctrl_mem_wdata),
      .c_mem_spare_row(ctrl_mem_spare_row),
      .c_mem_spare_col(ctrl_mem_spare_col),
      .e_mem_ce       (scr_mem_ce),
      .e_mem_we       (scr_mem_we),
      .e_mem_addr     (scr_mem_addr),
      .e_mem_wdata    (scr_mem_wdata),
      .e_mem_spare_row(scr_mem_spare_row),
      .e_mem_spare_col(scr_mem_spare_col),
      .m_mem_ce       (m_mem_ce),
      .m_mem_we       (m_mem_we),
      .m_mem_addr     (m_mem_addr),
      .m_mem_wdata    (m_mem_wdata),
      .m_mem_spare_row(m_mem_spare_row),
      .m_mem_spare_col(m_mem_spare_col)
  );

endmodule

// =============================================================================
// tb_scr_sys.sv : testbench top of the scrub system build
// =============================================================================

module tb_scr_sys;
  localparam int MEMORIES  = 4;
  localparam int ROW_BITS  = 9;
  localparam int COL_BITS  = 9;
  localparam int WORD_BITS = 64;
  localparam int FUSE_BITS = 1024;
  localparam int ADDR_BITS = ROW_BITS + 4;
  localparam int MEM_BITS  = 2;
  localparam int FUSE_ADDR_BITS = $clog2(FUSE_BITS);

  hb_tb_if      ctrl_if ();
  hb_tb_if      scr_if ();
  hb_scr_sys_if sys_if ();

  logic                          clk;
  logic [MEMORIES-1:0]           m_mem_ce;
  logic [MEMORIES-1:0]           m_mem_we;
  logic [MEMORIES*ADDR_BITS-1:0] m_mem_addr;
  logic [MEMORIES*WORD_BITS-1:0] m_mem_wdata;
  logic [MEMORIES-1:0]           m_mem_spare_row;
  logic [MEMORIES-1:0]           m_mem_spare_col;
  logic [MEMORIES*WORD_BITS-1:0] s_mem_rdata;
  logic                          m_chain_si;
  logic                          s_chain_so;
  logic                          m_fuse_read;
  logic [FUSE_ADDR_BITS-6:0]     m_fuse_addr;
  logic [31:0]                   s_fuse_rdata;
  logic                          m_fuse_prog;
  logic [FUSE_ADDR_BITS-1:0]     m_fuse_prog_addr;
  logic [MEMORIES:0]             chain;

  assign clk            = ctrl_if.clk;
  assign scr_if.clk     = ctrl_if.clk;
  assign sys_if.clk     = ctrl_if.clk;
  assign scr_if.ready   = 1'b0;
  assign chain[0]       = m_chain_si;
  assign s_chain_so     = chain[MEMORIES];

  // ------------------------------------------------------------------- clock
  initial begin
    ctrl_if.rst_n      = 1'b0;
    scr_if.rst_n       = 1'b0;
    sys_if.macro_rst_n = 1'b0;
    ctrl_if.clk        = 1'b0;
    forever #5 ctrl_if.clk = ~ctrl_if.clk;
  end

  // --------------------------------------------------------------------- DUT
  hb_scrub_system u_dut (
      .clk               (clk),
      .ctrl_rst_n        (ctrl_if.rst_n),
      .scr_rst_n         (scr_if.rst_n),
      .ready             (ctrl_if.ready),
      .ctrl_irq          (ctrl_if.irq),
      .scr_irq           (scr_if.irq),
      .reload_required   (sys_if.reload_required),
      .s_ctrl_apb_psel   (ctrl_if.psel),
      .s_ctrl_apb_penable(ctrl_if.penable),
      .s_ctrl_apb_pwrite (ctrl_if.pwrite),
      .s_ctrl_apb_paddr  (ctrl_if.paddr),
      .s_ctrl_apb_pwdata (ctrl_if.pwdata),
      .s_ctrl_apb_pstrb  (ctrl_if.pstrb),
      .s_ctrl_apb_pprot  (ctrl_if.pprot),
      .s_ctrl_apb_prdata (ctrl_if.prdata),
      .s_ctrl_apb_pready (ctrl_if.pready),
      .s_ctrl_apb_pslverr(ctrl_if.pslverr),
      .s_scr_apb_psel    (scr_if.psel),
      .s_scr_apb_penable (scr_if.penable),
      .s_scr_apb_pwrite  (scr_if.pwrite),
      .s_scr_apb_paddr   (scr_if.paddr),
      .s_scr_apb_pwdata  (scr_if.pwdata),
      .s_scr_apb_pstrb   (scr_if.pstrb),
      .s_scr_apb_pprot   (scr_if.pprot),
      .s_scr_apb_prdata  (scr_if.prdata),
      .s_scr_apb_pready  (scr_if.pready),
      .s_scr_apb_pslverr (scr_if.pslverr),
      .s_fn_ce           (sys_if.fn_ce),
      .s_fn_we           (sys_if.fn_we),
      .s_fn_addr         (sys_if.fn_addr),
      .s_fn_wdata        (sys_if.fn_wdata),
      .s_fn_ready        (sys_if.fn_ready),
      .s_fn_rdata        (sys_if.fn_rdata),
      .m_mem_ce          (m_mem_ce),
      .m_mem_we          (m_mem_we),
      .m_mem_addr        (m_mem_addr),
      .m_mem_wdata       (m_mem_wdata),
      .m_mem_spare_row   (m_mem_spare_row),
      .m_mem_spare_col   (m_mem_spare_col),
      .s_mem_rdata       (s_mem_rdata),
      .s_event_valid     (sys_if.event_valid),
      .s_event_memory    (sys_if.event_memory),
      .s_event_addr      (sys_if.event_addr),
      .m_chain_shift     (sys_if.chain_shift),
      .m_chain_si        (m_chain_si),
      .m_chain_update    (sys_if.chain_update),
      .s_chain_so        (s_chain_so),
      .m_fuse_read       (m_fuse_read),
      .m_fuse_addr       (m_fuse_addr),
      .s_fuse_rdata      (s_fuse_rdata),
      .m_fuse_prog       (m_fuse_prog),
      .m_fuse_prog_addr  (m_fuse_prog_addr)
  );

  // ------------------------------------------------------------------ macros
  // The macros take the bench's own reset, because functional traffic goes on
  // through a reset of the controller or of the engine.
  for (genvar m = 0; m < MEMORIES; m++) begin : g_memory
    hb_sram_macro #(
        .MEMORY    (m),
        .ROWS      (hb_tb_pkg::hb_geometry(1'b0, hb_tb_pkg::GEOM_ROWS, m)),
        .MUX_LOG2  (hb_tb_pkg::hb_geometry(1'b0, hb_tb_pkg::GEOM_MUX_LOG2, m)),
        .WIDTH     (hb_tb_pkg::hb_geometry(1'b0, hb_tb_pkg::GEOM_WIDTH, m)),
        .INTERLEAVE(hb_tb_pkg::hb_geometry(1'b0, hb_tb_pkg::GEOM_INTERLEAVE, m)),
        .SPARE_ROWS(hb_tb_pkg::hb_geometry(1'b0, hb_tb_pkg::GEOM_SPARE_ROWS, m)),
        .SPARE_COLS(hb_tb_pkg::hb_geometry(1'b0, hb_tb_pkg::GEOM_SPARE_COLS, m)),
        .ROW_BITS  (ROW_BITS),
        .COL_BITS  (COL_BITS),
        .WORD_BITS (WORD_BITS)
    ) u_macro (
        .clk         (clk),
        .rst_n       (sys_if.macro_rst_n),
        .ce          (m_mem_ce[m]),
        .we          (m_mem_we[m]),
        .address     (m_mem_addr[m*ADDR_BITS+:ADDR_BITS]),
        .write_data  (m_mem_wdata[m*WORD_BITS+:WORD_BITS]),
        .spare_row   (m_mem_spare_row[m]),
        .spare_col   (m_mem_spare_col[m]),
        .read_data   (s_mem_rdata[m*WORD_BITS+:WORD_BITS]),
        .chain_shift (sys_if.chain_shift),
        .chain_in    (chain[m]),
        .chain_update(sys_if.chain_update),
        .chain_out   (chain[m+1])
    );
  end

  // ------------------------------------------------------------- fuse array
  hb_fuse_array #(
      .FUSE_BITS    (FUSE_BITS),
      .ACCESS_CYCLES(5),
      .PULSE_CYCLES (8)
  ) u_fuse (
      .clk            (clk),
      .rst_n          (ctrl_if.rst_n),
      .read           (m_fuse_read),
      .address        (m_fuse_addr),
      .read_data      (s_fuse_rdata),
      .program_pulse  (m_fuse_prog),
      .program_address(m_fuse_prog_addr)
  );

  // --------------------------------------------------------------- test run
  initial begin
    static longint limit = 3000000;
    static string  name = "sys_fuse_repair";
    static int     seed = 1;
    void'($value$plusargs("MAX_CYCLES=%d", limit));
    void'($value$plusargs("TEST=%s", name));
    void'($value$plusargs("SEED=%d", seed));
    wait (ctrl_if.cycle >= limit);
    $display("FAIL system/%s seed=%0d: cycle limit %0d reached", name, seed, limit);
    $fatal(1, "cycle limit");
  end

  initial begin
    static hb_tb_pkg::hb_build_cfg build = new(1'b0);
    static string                  name = "sys_fuse_repair";
    static int                     seed = 1;
    static bit                     passed;
    void'($value$plusargs("TEST=%s", name));
    void'($value$plusargs("SEED=%d", seed));
    #1;
    hb_scr_sys_pkg::run(ctrl_if, scr_if, sys_if, build, name, seed, passed);
    if (!passed) $fatal(1, "test failed");
    $finish;
  end
endmodule

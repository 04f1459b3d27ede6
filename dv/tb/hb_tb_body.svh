// =============================================================================
// hb_tb_body.svh : testbench body shared by the build tops
// =============================================================================
// Expects BUILD_LARGE, FUSE_WAIT, MEMORIES, ROW_BITS, COL_BITS, WORD_BITS,
// FUSE_BITS.

localparam int FUSE_ADDR_BITS = $clog2(FUSE_BITS);

hb_tb_if tb_if ();

logic                          clk;
logic                          rst_n;
logic                          ready;
logic                          irq;
logic [MEMORIES-1:0]           m_mem_ce;
logic                          m_mem_we;
logic [ROW_BITS+3:0]           m_mem_addr;
logic [WORD_BITS-1:0]          m_mem_wdata;
logic                          m_mem_spare_row;
logic                          m_mem_spare_col;
logic [MEMORIES*WORD_BITS-1:0] s_mem_rdata;
logic                          m_chain_shift;
logic                          m_chain_si;
logic                          s_chain_so;
logic                          m_chain_update;
logic                          m_fuse_read;
logic [FUSE_ADDR_BITS-6:0]     m_fuse_addr;
logic [31:0]                   s_fuse_rdata;
logic                          m_fuse_prog;
logic [FUSE_ADDR_BITS-1:0]     m_fuse_prog_addr;
logic                          s_fuse_wait;
logic [MEMORIES:0]             chain;

assign clk              = tb_if.clk;
assign rst_n            = tb_if.rst_n;
assign tb_if.ready      = ready;
assign tb_if.irq        = irq;
assign chain[0]         = m_chain_si;
assign s_chain_so       = chain[MEMORIES];

// ------------------------------------------------------------------- clock
initial begin
  tb_if.rst_n = 1'b0;
  tb_if.clk   = 1'b0;
  forever #5 tb_if.clk = ~tb_if.clk;
end

// ------------------------------------------------------------------ macros
for (genvar m = 0; m < MEMORIES; m++) begin : g_memory
  hb_sram_macro #(
      .MEMORY    (m),
      .ROWS      (hb_tb_pkg::hb_geometry(BUILD_LARGE, hb_tb_pkg::GEOM_ROWS, m)),
      .MUX_LOG2  (hb_tb_pkg::hb_geometry(BUILD_LARGE, hb_tb_pkg::GEOM_MUX_LOG2, m)),
      .WIDTH     (hb_tb_pkg::hb_geometry(BUILD_LARGE, hb_tb_pkg::GEOM_WIDTH, m)),
      .INTERLEAVE(hb_tb_pkg::hb_geometry(BUILD_LARGE, hb_tb_pkg::GEOM_INTERLEAVE, m)),
      .SPARE_ROWS(hb_tb_pkg::hb_geometry(BUILD_LARGE, hb_tb_pkg::GEOM_SPARE_ROWS, m)),
      .SPARE_COLS(hb_tb_pkg::hb_geometry(BUILD_LARGE, hb_tb_pkg::GEOM_SPARE_COLS, m)),
      .ROW_BITS  (ROW_BITS),
      .COL_BITS  (COL_BITS),
      .WORD_BITS (WORD_BITS)
  ) u_macro (
      .clk         (clk),
      .rst_n       (rst_n),
      .ce          (m_mem_ce[m]),
      .we          (m_mem_we),
      .address     (m_mem_addr),
      .write_data  (m_mem_wdata),
      .spare_row   (m_mem_spare_row),
      .spare_col   (m_mem_spare_col),
      .read_data   (s_mem_rdata[m*WORD_BITS+:WORD_BITS]),
      .chain_shift (m_chain_shift),
      .chain_in    (chain[m]),
      .chain_update(m_chain_update),
      .chain_out   (chain[m+1])
  );
end

// ------------------------------------------------------------- fuse array
if (FUSE_WAIT) begin : g_leaf
  hb_fuse_leaf #(
      .FUSE_BITS    (FUSE_BITS),
      .ACCESS_CYCLES(5),
      .PULSE_CYCLES (8)
  ) u_fuse (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready          (ready),
      .read           (m_fuse_read),
      .address        (m_fuse_addr),
      .read_data      (s_fuse_rdata),
      .program_pulse  (m_fuse_prog),
      .program_address(m_fuse_prog_addr),
      .waiting        (s_fuse_wait),
      .psel           (tb_if.psel),
      .penable        (tb_if.penable),
      .pwrite         (tb_if.pwrite),
      .paddr          (tb_if.paddr),
      .pwdata         (tb_if.pwdata),
      .pstrb          (tb_if.pstrb),
      .pready         (tb_if.pready),
      .pslverr        (tb_if.pslverr)
  );
end else begin : g_array
  hb_fuse_array #(
      .FUSE_BITS    (FUSE_BITS),
      .ACCESS_CYCLES(5),
      .PULSE_CYCLES (8)
  ) u_fuse (
      .clk            (clk),
      .rst_n          (rst_n),
      .read           (m_fuse_read),
      .address        (m_fuse_addr),
      .read_data      (s_fuse_rdata),
      .program_pulse  (m_fuse_prog),
      .program_address(m_fuse_prog_addr)
  );

  assign s_fuse_wait = 1'b0;
end

// --------------------------------------------------------------- coverage
`ifdef HB_COVER
initial hb_tb_pkg::coverage = new();

always @(posedge clk)
  hb_tb_pkg::coverage.clock(rst_n, ready, m_fuse_read || m_fuse_prog, tb_if.psel, tb_if.penable,
                            tb_if.pready, tb_if.pwrite, tb_if.paddr, tb_if.pwdata, tb_if.prdata,
                            tb_if.pslverr);
`endif

// --------------------------------------------------------------- test run
initial begin
  static longint limit = 20000000;
  static string  name = "fault_free";
  static int     seed = 1;
  void'($value$plusargs("MAX_CYCLES=%d", limit));
  void'($value$plusargs("TEST=%s", name));
  void'($value$plusargs("SEED=%d", seed));
  wait (tb_if.cycle >= limit);
  $display("FAIL %s/%s seed=%0d: cycle limit %0d reached",
           FUSE_WAIT ? "net" : BUILD_LARGE ? "large" : "small", name, seed, limit);
  $fatal(1, "cycle limit");
end

initial begin
  static hb_tb_pkg::hb_build_cfg build = new(BUILD_LARGE, FUSE_WAIT);
  static bit                     passed;
  #1;
  hb_tests_pkg::run(tb_if, build, passed);
  if (!passed) $fatal(1, "test failed");
  $finish;
end

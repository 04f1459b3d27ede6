// =============================================================================
// hb_scr_tb_body.svh : testbench body shared by the engine build tops
// =============================================================================
// Expects BUILD, MEMORIES, ROW_BITS, COL_BITS, WORD_BITS and the group
// parameters MEM_ROWS, MEM_MUX_LOG2, MEM_WIDTH, MEM_INTERLEAVE,
// MEM_SPARE_ROWS and MEM_SPARE_COLS.

localparam int ADDR_BITS = ROW_BITS + 4;
localparam int MEM_BITS  = MEMORIES > 1 ? $clog2(MEMORIES) : 1;

hb_scr_tb_if tb_if ();

logic                          clk;
logic                          rst_n;
logic                          irq;
logic [MEMORIES-1:0]           s_fn_ce;
logic [MEMORIES-1:0]           s_fn_we;
logic [MEMORIES*ADDR_BITS-1:0] s_fn_addr;
logic [MEMORIES*WORD_BITS-1:0] s_fn_wdata;
logic [MEMORIES-1:0]           s_fn_ready;
logic [MEMORIES*WORD_BITS-1:0] s_fn_rdata;
logic [MEMORIES-1:0]           m_mem_ce;
logic [MEMORIES-1:0]           m_mem_we;
logic [MEMORIES*ADDR_BITS-1:0] m_mem_addr;
logic [MEMORIES*WORD_BITS-1:0] m_mem_wdata;
logic [MEMORIES-1:0]           m_mem_spare_row;
logic [MEMORIES-1:0]           m_mem_spare_col;
logic [MEMORIES*WORD_BITS-1:0] s_mem_rdata;
logic                          s_event_valid;
logic [MEM_BITS-1:0]           s_event_memory;
logic [ADDR_BITS-1:0]          s_event_addr;
logic                          m_chain_shift;
logic                          m_chain_si;
logic                          m_chain_update;
logic                          s_chain_so;
logic                          m_chain_request;
logic                          s_chain_grant;
logic [MEMORIES:0]             chain;

assign clk               = tb_if.clk;
assign rst_n             = tb_if.rst_n;
assign tb_if.irq         = irq;
assign s_event_valid     = tb_if.event_valid;
assign s_event_memory    = tb_if.event_memory[MEM_BITS-1:0];
assign s_event_addr      = tb_if.event_addr[ADDR_BITS-1:0];
assign s_chain_grant     = tb_if.chain_grant;
assign tb_if.chain_request = m_chain_request;
assign tb_if.chain_shift   = m_chain_shift;
assign tb_if.chain_update  = m_chain_update;
assign chain[0]          = m_chain_si;
assign s_chain_so        = chain[MEMORIES];

// ------------------------------------------------------------------- clock
initial begin
  tb_if.clk = 1'b0;
  forever #5 tb_if.clk = ~tb_if.clk;
end

// ------------------------------------------------------- ports and macros
for (genvar m = 0; m < MEMORIES; m++) begin : g_memory
  assign s_fn_ce[m]                               = tb_if.fn_ce[m];
  assign s_fn_we[m]                               = tb_if.fn_we[m];
  assign s_fn_addr[m*ADDR_BITS+:ADDR_BITS]        = tb_if.fn_addr[m][ADDR_BITS-1:0];
  assign s_fn_wdata[m*WORD_BITS+:WORD_BITS]       = tb_if.fn_wdata[m][WORD_BITS-1:0];
  assign tb_if.fn_ready[m]                        = s_fn_ready[m];
  assign tb_if.fn_rdata[m]                        = 128'(s_fn_rdata[m*WORD_BITS+:WORD_BITS]);
  assign tb_if.mem_ce[m]                          = m_mem_ce[m];
  assign tb_if.mem_we[m]                          = m_mem_we[m];
  assign tb_if.mem_addr[m]                        = 14'(m_mem_addr[m*ADDR_BITS+:ADDR_BITS]);
  assign tb_if.mem_wdata[m]                       = 128'(m_mem_wdata[m*WORD_BITS+:WORD_BITS]);
  assign tb_if.mem_spare_row[m]                   = m_mem_spare_row[m];
  assign tb_if.mem_spare_col[m]                   = m_mem_spare_col[m];

  hb_scr_sram_macro #(
      .MEMORY    (m),
      .ROWS      (int'(MEM_ROWS[16*m+:16])),
      .MUX_LOG2  (int'(MEM_MUX_LOG2[4*m+:4])),
      .WIDTH     (int'(MEM_WIDTH[8*m+:8])),
      .INTERLEAVE(int'(MEM_INTERLEAVE[m])),
      .SPARE_ROWS(int'(MEM_SPARE_ROWS[4*m+:4])),
      .SPARE_COLS(int'(MEM_SPARE_COLS[4*m+:4])),
      .ROW_BITS  (ROW_BITS),
      .COL_BITS  (COL_BITS),
      .WORD_BITS (WORD_BITS)
  ) u_macro (
      .clk         (clk),
      .por_n       (tb_if.por_n),
      .ce          (m_mem_ce[m]),
      .we          (m_mem_we[m]),
      .address     (m_mem_addr[m*ADDR_BITS+:ADDR_BITS]),
      .write_data  (m_mem_wdata[m*WORD_BITS+:WORD_BITS]),
      .spare_row   (m_mem_spare_row[m]),
      .spare_col   (m_mem_spare_col[m]),
      .read_data   (s_mem_rdata[m*WORD_BITS+:WORD_BITS]),
      .chain_shift (m_chain_shift),
      .chain_in    (chain[m]),
      .chain_update(m_chain_update),
      .chain_out   (chain[m+1])
  );
end

for (genvar m = MEMORIES; m < 16; m++) begin : g_unused
  assign tb_if.fn_ready[m]      = 1'b1;
  assign tb_if.fn_rdata[m]      = '0;
  assign tb_if.mem_ce[m]        = 1'b0;
  assign tb_if.mem_we[m]        = 1'b0;
  assign tb_if.mem_addr[m]      = '0;
  assign tb_if.mem_wdata[m]     = '0;
  assign tb_if.mem_spare_row[m] = 1'b0;
  assign tb_if.mem_spare_col[m] = 1'b0;
end

// --------------------------------------------------------------- test run
initial begin
  static longint limit = 400000;
  static string  name = "soft_scrub";
  static int     seed = 1;
  void'($value$plusargs("MAX_CYCLES=%d", limit));
  void'($value$plusargs("TEST=%s", name));
  void'($value$plusargs("SEED=%d", seed));
  wait (tb_if.cycle >= limit);
  $display("FAIL %s/%s seed=%0d: cycle limit %0d reached", BUILD, name, seed, limit);
  $fatal(1, "cycle limit");
end

initial begin
  static string name = "soft_scrub";
  static int    seed = 1;
  bit           passed;
  void'($value$plusargs("TEST=%s", name));
  void'($value$plusargs("SEED=%d", seed));
  #1;
  hb_scr_tests_pkg::run(tb_if, BUILD, name, seed, passed);
  if (!passed) $fatal(1, "test failed");
  $finish;
end

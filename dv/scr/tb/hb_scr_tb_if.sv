// =============================================================================
// hb_scr_tb_if.sv : scrub engine testbench signals
// =============================================================================

// The testbench classes drive and sample these signals through a virtual
// interface, which the usage check does not follow.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface hb_scr_tb_if;
  logic         clk;
  logic         por_n;
  logic         rst_n;
  logic         irq;

  // APB
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 11:0] paddr;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;

  // functional ports
  logic         fn_ce        [16];
  logic         fn_we        [16];
  logic [ 13:0] fn_addr      [16];
  logic [127:0] fn_wdata     [16];
  logic         fn_ready     [16];
  logic [127:0] fn_rdata     [16];

  // macro ports, monitored
  logic         mem_ce       [16];
  logic         mem_we       [16];
  logic [ 13:0] mem_addr     [16];
  logic [127:0] mem_wdata    [16];
  logic         mem_spare_row[16];
  logic         mem_spare_col[16];

  // events
  logic         event_valid;
  logic [  3:0] event_memory;
  logic [ 13:0] event_addr;

  // repair chain
  logic         chain_request;
  logic         chain_grant;
  logic         chain_shift;
  logic         chain_update;

  longint       cycle;

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */

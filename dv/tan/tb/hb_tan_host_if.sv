// =============================================================================
// hb_tan_host_if.sv : network clock, reset and host APB signals
// =============================================================================

// The testbench classes drive and sample these signals through a virtual
// interface, which the usage check does not follow.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface hb_tan_host_if;
  logic        clk;
  logic        rst_n;
  logic        irq;
  logic        ready;

  // host APB
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [19:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  // edges since time zero
  longint      cycle;

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */

// =============================================================================
// hb_tan_leaf_if.sv : controller-side signals of one stress build leaf
// =============================================================================

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface hb_tan_leaf_if;
  logic        clk;
  logic        rst_n;  // network reset, observed only

  // controller reset and sidebands
  logic        ctrl_rst_n;
  logic        ctrl_irq;
  logic        ctrl_ready;

  // leaf APB master
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  // leaf fuse slave
  logic        fuse_read;
  logic [ 6:0] fuse_addr;
  logic [31:0] fuse_rdata;
  logic        fuse_prog;
  logic [11:0] fuse_prog_addr;
  logic        fuse_wait;

  longint      cycle;

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */

// =============================================================================
// hb_scr_sys_if.sv : functional, event and chain signals of the system bench
// =============================================================================

// The testbench classes drive and sample these signals through a virtual
// interface, which the usage check does not follow.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface hb_scr_sys_if #(
    parameter int MEMORIES  = 4,
    parameter int ADDR_BITS = 13,
    parameter int WORD_BITS = 64,
    parameter int MEM_BITS  = 2
);
  logic                          clk;
  logic                          macro_rst_n;

  // functional ports
  logic [MEMORIES-1:0]           fn_ce;
  logic [MEMORIES-1:0]           fn_we;
  logic [MEMORIES*ADDR_BITS-1:0] fn_addr;
  logic [MEMORIES*WORD_BITS-1:0] fn_wdata;
  logic [MEMORIES-1:0]           fn_ready;
  logic [MEMORIES*WORD_BITS-1:0] fn_rdata;

  // corrected-error events
  logic                          event_valid;
  logic [MEM_BITS-1:0]           event_memory;
  logic [ADDR_BITS-1:0]          event_addr;

  // chain as the macros see it, and the multiplexer's flag
  logic                          chain_shift;
  logic                          chain_update;
  logic                          reload_required;

  longint                        cycle;
  longint                        shifts;
  longint                        updates;

  initial begin
    cycle   = 0;
    shifts  = 0;
    updates = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (chain_shift === 1'b1) shifts <= shifts + 1;
    if (chain_update === 1'b1) updates <= updates + 1;
  end
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */

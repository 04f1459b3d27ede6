// =============================================================================
// hb_fuse_pulse.v : fuse program pulse timer
// =============================================================================

module hb_fuse_pulse #(
    parameter integer FUSE_ADDR_BITS = 12
) (
    input wire clk,
    input wire rst_n,

    // request
    input  wire                      start,
    input  wire [FUSE_ADDR_BITS-1:0] start_addr,
    input  wire [              15:0] pulse_cycles,
    input  wire                      fuse_wait,
    output wire                      ready,

    // fuse array
    output wire                      m_fuse_prog,
    output wire [FUSE_ADDR_BITS-1:0] m_fuse_prog_addr
);

  reg                       prog_reg;
  reg  [FUSE_ADDR_BITS-1:0] addr_reg;
  reg  [              15:0] count_reg;

  // ---------------------------------------------------------------- timer
  // The count holds the cycles still to go, taken from the width at the
  // start, so the pulse may end once it is one (a width of zero is taken as
  // one). The pulse ends in the first such cycle with the wait low. The
  // cycle after a pulse is always low because a start is only accepted while
  // prog_reg is low.
  wire                      pulse_last = (count_reg[15:1] == 15'd0);
  wire                      finish = pulse_last && !fuse_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      prog_reg <= 1'b0;
    end else if (prog_reg) begin
      prog_reg <= !finish;
    end else begin
      prog_reg <= start;
    end
  end

  // Address and count follow the request until a pulse starts, so they
  // hold the values of the start cycle for the whole pulse. The count
  // stops at its last value while the wait is high.
  always @(posedge clk) begin
    if (!prog_reg) begin
      count_reg <= pulse_cycles;
      addr_reg  <= start_addr;
    end else if (!pulse_last) begin
      count_reg <= count_reg - 16'd1;
    end
  end

  assign ready            = !prog_reg;
  assign m_fuse_prog      = prog_reg & rst_n;
  assign m_fuse_prog_addr = addr_reg;

endmodule

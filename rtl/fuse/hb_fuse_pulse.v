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
    output wire                      ready,

    // fuse array
    output wire                      m_fuse_prog,
    output wire [FUSE_ADDR_BITS-1:0] m_fuse_prog_addr
);

  reg                       prog_reg;
  reg                       prog_next;
  reg  [FUSE_ADDR_BITS-1:0] addr_reg;
  reg  [FUSE_ADDR_BITS-1:0] addr_next;
  reg  [              15:0] count_reg;
  reg  [              15:0] count_next;

  // ---------------------------------------------------------------- timer
  // The count holds the cycles already high, so the pulse ends when it
  // reaches the width (a width of zero is taken as one). The cycle after a
  // pulse is always low because a start is only accepted while prog_reg is
  // low.
  wire                      pulse_last = (count_reg == pulse_cycles) || (pulse_cycles == 16'd0);

  always @* begin
    prog_next  = prog_reg;
    addr_next  = addr_reg;
    count_next = count_reg;
    if (prog_reg) begin
      count_next = count_reg + 16'd1;
      if (pulse_last) begin
        prog_next = 1'b0;
      end
    end else if (start) begin
      prog_next  = 1'b1;
      addr_next  = start_addr;
      count_next = 16'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prog_reg  <= 1'b0;
      addr_reg  <= {FUSE_ADDR_BITS{1'b0}};
      count_reg <= 16'd0;
    end else begin
      prog_reg  <= prog_next;
      addr_reg  <= addr_next;
      count_reg <= count_next;
    end
  end

  assign ready            = !prog_reg;
  assign m_fuse_prog      = prog_reg & rst_n;
  assign m_fuse_prog_addr = addr_reg;

endmodule

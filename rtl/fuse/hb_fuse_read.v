// =============================================================================
// hb_fuse_read.v : fuse word read timer
// =============================================================================

module hb_fuse_read #(
    parameter integer FUSE_WORD_BITS = 7
) (
    input wire clk,
    input wire rst_n,

    // request
    input  wire                      req,
    input  wire [FUSE_WORD_BITS-1:0] req_addr,
    input  wire [               4:0] req_cycles,
    input  wire                      fuse_wait,
    output wire                      busy,
    output wire                      sample,
    output wire                      done,

    // fuse array; the address is kept after the read as the last word read
    output wire                      m_fuse_read,
    output wire [FUSE_WORD_BITS-1:0] m_fuse_addr
);

  reg                       read_reg;
  reg                       done_reg;
  reg  [FUSE_WORD_BITS-1:0] addr_reg;
  reg  [               4:0] count_reg;

  wire                      last = (count_reg == 5'd0);
  wire                      finish = read_reg && last && !fuse_wait;

  // ---------------------------------------------------------------- timer
  // req_cycles is already limited to 1..16 by the caller. A read ends in
  // the first cycle with its count expired and the wait low, so the request
  // always drops for at least one cycle after it.
  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      read_reg <= read_reg ? !finish : req;
      done_reg <= finish;
    end
  end

  // The count follows the request until a read starts and stays at zero
  // while the wait is high. The address is taken only with a request,
  // because it names the last word read.
  always @(posedge clk) begin
    if (!read_reg) begin
      count_reg <= req_cycles - 5'd1;
    end else if (!last) begin
      count_reg <= count_reg - 5'd1;
    end
    if (!read_reg && req) begin
      addr_reg <= req_addr;
    end
  end

  assign busy        = read_reg;
  assign sample      = finish;
  assign done        = done_reg;
  assign m_fuse_read = read_reg & rst_n;
  assign m_fuse_addr = addr_reg;

endmodule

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
    output wire                      busy,
    output wire                      sample,
    output wire                      done,

    // fuse array
    output wire                      m_fuse_read,
    output wire [FUSE_WORD_BITS-1:0] m_fuse_addr
);

  reg                      read_reg;
  reg                      read_next;
  reg [FUSE_WORD_BITS-1:0] addr_reg;
  reg [FUSE_WORD_BITS-1:0] addr_next;
  reg [               4:0] count_reg;
  reg [               4:0] count_next;
  reg                      done_reg;
  reg                      done_next;

  // ---------------------------------------------------------------- timer
  // req_cycles is already limited to 1..16 by the caller
  always @* begin
    read_next  = read_reg;
    addr_next  = addr_reg;
    count_next = count_reg;
    done_next  = 1'b0;
    if (read_reg) begin
      if (count_reg == 5'd0) begin
        read_next = 1'b0;
        done_next = 1'b1;
      end else begin
        count_next = count_reg - 5'd1;
      end
    end else if (req) begin
      read_next  = 1'b1;
      addr_next  = req_addr;
      count_next = req_cycles - 5'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg  <= 1'b0;
      addr_reg  <= {FUSE_WORD_BITS{1'b0}};
      count_reg <= 5'd0;
      done_reg  <= 1'b0;
    end else begin
      read_reg  <= read_next;
      addr_reg  <= addr_next;
      count_reg <= count_next;
      done_reg  <= done_next;
    end
  end

  assign busy        = read_reg;
  assign sample      = read_reg && (count_reg == 5'd0);
  assign done        = done_reg;
  assign m_fuse_read = read_reg & rst_n;
  assign m_fuse_addr = addr_reg;

endmodule

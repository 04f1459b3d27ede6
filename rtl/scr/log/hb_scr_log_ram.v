// =============================================================================
// hb_scr_log_ram.v : log storage, two write ports, flops inside
// =============================================================================

module hb_scr_log_ram #(
    parameter integer DEPTH = 8,
    parameter integer WIDTH = 32
) (
    input wire clk,

    // first write port
    input wire                     write0,
    input wire [$clog2(DEPTH)-1:0] write0_addr,
    input wire [        WIDTH-1:0] write0_data,

    // second write port, never the same address as the first
    input wire                     write1,
    input wire [$clog2(DEPTH)-1:0] write1_addr,
    input wire [        WIDTH-1:0] write1_data,

    // read port
    input  wire [$clog2(DEPTH)-1:0] read_addr,
    output wire [        WIDTH-1:0] read_data
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  always @(posedge clk) begin
    if (write0) begin
      memory[write0_addr] <= write0_data;
    end
    if (write1) begin
      memory[write1_addr] <= write1_data;
    end
  end

  assign read_data = memory[read_addr];

endmodule

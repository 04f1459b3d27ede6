// =============================================================================
// hb_scr_counters.v : saturating event counters
// =============================================================================

module hb_scr_counters #(
    parameter integer COUNTERS   = 9,
    parameter integer STEP_BITS  = 2,
    parameter integer COUNT_BITS = 16
) (
    input wire clk,
    input wire rst_n,

    input  wire                           clear,
    input  wire [ COUNTERS*STEP_BITS-1:0] steps,
    output wire [COUNTERS*COUNT_BITS-1:0] values
);

  reg [COUNTERS*COUNT_BITS-1:0] count_reg;

  genvar g;
  generate
    for (g = 0; g < COUNTERS; g = g + 1) begin : g_counter
      wire [STEP_BITS-1:0] step = steps[g*STEP_BITS+:STEP_BITS];
      wire [COUNT_BITS:0] sum = {1'b0, count_reg[g*COUNT_BITS+:COUNT_BITS]} +
          {{(COUNT_BITS + 1 - STEP_BITS) {1'b0}}, step};

      // The events of the clearing cycle are kept, so none is lost to a clear.
      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg[g*COUNT_BITS+:COUNT_BITS] <= {COUNT_BITS{1'b0}};
        end else if (clear) begin
          count_reg[g*COUNT_BITS+:COUNT_BITS] <= {{(COUNT_BITS - STEP_BITS) {1'b0}}, step};
        end else if (sum[COUNT_BITS]) begin
          count_reg[g*COUNT_BITS+:COUNT_BITS] <= {COUNT_BITS{1'b1}};
        end else begin
          count_reg[g*COUNT_BITS+:COUNT_BITS] <= sum[COUNT_BITS-1:0];
        end
      end
    end
  endgenerate

  assign values = count_reg;

endmodule

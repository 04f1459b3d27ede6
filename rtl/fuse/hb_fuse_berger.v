// =============================================================================
// hb_fuse_berger.v : zero count of the header fields
// =============================================================================

module hb_fuse_berger (
    input  wire [23:0] fields,
    output wire [ 4:0] zeros
);

  // {carry, sum} of three bits of equal weight
  function [1:0] full_add(input a, input b, input c);
    full_add = {(a & b) | (c & (a ^ b)), a ^ b ^ c};
  endfunction

  wire [23:0] inverted = ~fields;

  // --------------------------------------------------------- weight 1
  wire [1:0] one_group[0:7];
  wire [1:0] one_a;
  wire [1:0] one_b;
  wire [1:0] one_c;
  wire [1:0] one_d;

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_group
      assign one_group[g] = full_add(inverted[3*g], inverted[3*g+1], inverted[3*g+2]);
    end
  endgenerate

  assign one_a = full_add(one_group[0][0], one_group[1][0], one_group[2][0]);
  assign one_b = full_add(one_group[3][0], one_group[4][0], one_group[5][0]);
  assign one_c = full_add(one_group[6][0], one_group[7][0], one_a[0]);
  assign one_d = full_add(one_b[0], one_c[0], 1'b0);

  // --------------------------------------------------------- weight 2
  wire [1:0] two_a = full_add(one_group[0][1], one_group[1][1], one_group[2][1]);
  wire [1:0] two_b = full_add(one_group[3][1], one_group[4][1], one_group[5][1]);
  wire [1:0] two_c = full_add(one_group[6][1], one_group[7][1], one_a[1]);
  wire [1:0] two_d = full_add(one_b[1], one_c[1], one_d[1]);
  wire [1:0] two_e = full_add(two_a[0], two_b[0], two_c[0]);
  wire [1:0] two_f = full_add(two_d[0], two_e[0], 1'b0);

  // ------------------------------------------------------ weights 4, 8
  wire [1:0] four_a = full_add(two_a[1], two_b[1], two_c[1]);
  wire [1:0] four_b = full_add(two_d[1], two_e[1], two_f[1]);
  wire [1:0] four_c = full_add(four_a[0], four_b[0], 1'b0);
  wire [1:0] eight = full_add(four_a[1], four_b[1], four_c[1]);

  assign zeros = {eight, four_c[0], two_f[0], one_d[0]};

endmodule

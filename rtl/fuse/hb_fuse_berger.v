// =============================================================================
// hb_fuse_berger.v : zero count of the header fields
// =============================================================================

module hb_fuse_berger (
    input  wire [23:0] fields,
    output wire [ 4:0] zeros
);

  wire [23:0] inverted = ~fields;
  wire [ 1:0] count3   [0:7];
  wire [ 2:0] count6   [0:3];
  wire [ 3:0] count12  [0:1];

  // balanced adder tree
  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_count3
      assign count3[g] = {1'b0, inverted[3*g]} + {1'b0, inverted[3*g+1]} + {1'b0, inverted[3*g+2]};
    end
    for (g = 0; g < 4; g = g + 1) begin : g_count6
      assign count6[g] = {1'b0, count3[2*g]} + {1'b0, count3[2*g+1]};
    end
    for (g = 0; g < 2; g = g + 1) begin : g_count12
      assign count12[g] = {1'b0, count6[2*g]} + {1'b0, count6[2*g+1]};
    end
  endgenerate

  assign zeros = {1'b0, count12[0]} + {1'b0, count12[1]};

endmodule

// =============================================================================
// hb_scr_ecc_syndrome.v : syndrome tree of one codeword width
// =============================================================================

module hb_scr_ecc_syndrome #(
    parameter integer WIDTH     = 128,
    parameter integer WORD_BITS = 128
) (
    input  wire [WORD_BITS-1:0] word,
    output wire [          7:0] syndrome
);

  `include "hb_scr_code.vh"

  localparam integer CHECK_BITS = scr_check_bits(WIDTH);
  localparam [1023:0] COLUMNS = scr_column_list(WIDTH);

  // word bits whose column has the given syndrome bit set
  function [WORD_BITS-1:0] syndrome_mask;
    input integer index;
    integer position;
    begin
      syndrome_mask = {WORD_BITS{1'b0}};
      for (position = 0; position < WIDTH; position = position + 1) begin
        syndrome_mask[position] = COLUMNS[position*8+index];
      end
    end
  endfunction

  genvar index;
  generate
    for (index = 0; index < 8; index = index + 1) begin : g_bit
      if (index < CHECK_BITS) begin : g_used
        localparam [WORD_BITS-1:0] MASK = syndrome_mask(index);
        assign syndrome[index] = ^(word & MASK);
      end else begin : g_unused
        assign syndrome[index] = 1'b0;
      end
    end
  endgenerate

endmodule

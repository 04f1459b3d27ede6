// =============================================================================
// hb_scr_encode.v : SEC-DED encoder for the functional write path
// =============================================================================

module hb_scr_encode #(
    parameter integer WIDTH = 72
) (
    // Only the low data bits are encoded, the check-bit positions are ignored.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [WIDTH-1:0] data,
    // verilator lint_on UNUSEDSIGNAL
    output wire [WIDTH-1:0] codeword
);

  `include "hb_scr_code.vh"

  localparam integer CHECK_BITS = scr_check_bits(WIDTH);
  localparam integer DATA_BITS = WIDTH - CHECK_BITS;
  localparam [1023:0] COLUMNS = scr_column_list(WIDTH);

  // data bits feeding the given check bit
  function [DATA_BITS-1:0] check_mask;
    input integer index;
    integer position;
    begin
      check_mask = {DATA_BITS{1'b0}};
      for (position = 0; position < DATA_BITS; position = position + 1) begin
        check_mask[position] = COLUMNS[position*8+index];
      end
    end
  endfunction

  assign codeword[DATA_BITS-1:0] = data[DATA_BITS-1:0];

  genvar index;
  generate
    for (index = 0; index < CHECK_BITS; index = index + 1) begin : g_check
      localparam [DATA_BITS-1:0] MASK = check_mask(index);
      assign codeword[DATA_BITS+index] = ^(data[DATA_BITS-1:0] & MASK);
    end
  endgenerate

endmodule

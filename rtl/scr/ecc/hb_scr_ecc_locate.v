// =============================================================================
// hb_scr_ecc_locate.v : syndrome to bit position of one code
// =============================================================================

module hb_scr_ecc_locate #(
    parameter integer WIDTH = 128
) (
    input  wire [7:0] syndrome,
    output wire       found,
    output wire [6:0] position
);

  `include "hb_scr_code.vh"

  localparam [1023:0] COLUMNS = scr_column_list(WIDTH);

  // {found, position} for every syndrome value
  function [2047:0] locate_table;
    input integer unused;
    integer bit_index;
    integer column;
    begin
      locate_table = {2048{1'b0}};
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        column = {24'd0, COLUMNS[bit_index*8+:8]};
        locate_table[column*8+:8] = {1'b1, bit_index[6:0]};
      end
    end
  endfunction

  localparam [2047:0] TABLE = locate_table(0);

  wire [7:0] entry = TABLE[syndrome*8+:8];

  assign found    = entry[7];
  assign position = entry[6:0];

endmodule

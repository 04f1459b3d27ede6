// =============================================================================
// hb_scr_code.vh : SEC-DED code constant functions
// =============================================================================
// Included inside module bodies. The local names carry a code_ prefix so that
// they hide no port or signal of the including module.

// ---------------------------------------------------------------- check bits
function integer scr_check_bits;
  input integer code_width;
  integer code_bits;
  begin
    code_bits = 1;
    while ((1 << (code_bits - 1)) < code_width) begin
      code_bits = code_bits + 1;
    end
    scr_check_bits = code_bits;
  end
endfunction

function integer scr_data_bits;
  input integer code_width;
  begin
    scr_data_bits = code_width - scr_check_bits(code_width);
  end
endfunction

function integer scr_weight;
  input integer code_value;
  integer code_index;
  begin
    scr_weight = 0;
    for (code_index = 0; code_index < 8; code_index = code_index + 1) begin
      scr_weight = scr_weight + ((code_value >> code_index) & 1);
    end
  end
endfunction

// ---------------------------------------------------------------- columns
// Column of word bit b at [8b +: 8], zero at and above the width.
function [1023:0] scr_column_list;
  input integer code_width;
  integer code_check;
  integer code_data;
  integer code_weight;
  integer code_value;
  integer code_count;
  begin
    code_check      = scr_check_bits(code_width);
    code_data       = code_width - code_check;
    scr_column_list = {1024{1'b0}};
    code_count      = 0;

    for (code_weight = 3; code_weight <= code_check; code_weight = code_weight + 2) begin
      for (code_value = 0; code_value < (1 << code_check); code_value = code_value + 1) begin
        if (scr_weight(code_value) == code_weight && code_count < code_data) begin
          scr_column_list[code_count*8+:8] = code_value[7:0];
          code_count = code_count + 1;
        end
      end
    end

    for (code_value = 0; code_value < code_check; code_value = code_value + 1) begin
      scr_column_list[(code_data+code_value)*8+:8] = 8'd1 << code_value;
    end
  end
endfunction

function [7:0] scr_column;
  input integer code_width;
  input integer code_bit;
  reg [1023:0] code_list;
  begin
    code_list  = scr_column_list(code_width);
    scr_column = code_list[code_bit*8+:8];
  end
endfunction

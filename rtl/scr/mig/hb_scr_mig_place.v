// =============================================================================
// hb_scr_mig_place.v : repair memory geometry and spare column places
// =============================================================================

module hb_scr_mig_place #(
    parameter integer                   SPARE_ROWS     = 5,
    parameter integer                   SPARE_COLS     = 5,
    parameter integer                   MEMORIES       = 16,
    parameter integer                   ROW_BITS       = 10,
    parameter integer                   COL_BITS       = 10,
    parameter integer                   WORD_BITS      = 128,
    parameter         [MEMORIES*16-1:0] MEM_ROWS       = {MEMORIES{16'd1024}},
    parameter         [ MEMORIES*4-1:0] MEM_MUX_LOG2   = {MEMORIES{4'd3}},
    parameter         [ MEMORIES*8-1:0] MEM_WIDTH      = {MEMORIES{8'd128}},
    parameter         [   MEMORIES-1:0] MEM_INTERLEAVE = {MEMORIES{1'b0}},
    parameter         [ MEMORIES*4-1:0] MEM_SPARE_ROWS = {MEMORIES{4'd5}},
    parameter         [ MEMORIES*4-1:0] MEM_SPARE_COLS = {MEMORIES{4'd5}}
) (
    input wire clk,
    input wire rst_n,

    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] repair_memory,
    input wire [                    SPARE_COLS*COL_BITS-1:0] seg_col_addr,

    // word mux and bit of every spare column's line
    input  wire                    place_start,
    output wire                    place_busy,
    output reg  [SPARE_COLS*4-1:0] place_mux,
    output reg  [SPARE_COLS*7-1:0] place_bit,

    // geometry of the repair memory
    output reg [  ROW_BITS-1:0] last_row,
    output reg [           3:0] last_mux,
    output reg [ WORD_BITS-1:0] width_mask,
    output reg [SPARE_ROWS-1:0] row_below,
    output reg [SPARE_COLS-1:0] col_below
);

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer COUNT_BITS = 4;
  localparam [COUNT_BITS-1:0] LAST_SPARE_COL = SPARE_COLS[COUNT_BITS-1:0] - 1'b1;

  // ---------------------------------------------------------------- tables
  function [15:0] rows_of;
    input integer memory;
    begin
      rows_of = (memory < MEMORIES) ? MEM_ROWS[memory*16+:16] : 16'd1;
    end
  endfunction

  function [3:0] mux_log2_of;
    input integer memory;
    begin
      mux_log2_of = (memory < MEMORIES) ? MEM_MUX_LOG2[memory*4+:4] : 4'd0;
    end
  endfunction

  function [7:0] width_of;
    input integer memory;
    begin
      width_of = (memory < MEMORIES) ? MEM_WIDTH[memory*8+:8] : 8'd1;
    end
  endfunction

  function interleave_of;
    input integer memory;
    begin
      interleave_of = (memory < MEMORIES) ? MEM_INTERLEAVE[memory] : 1'b0;
    end
  endfunction

  function [3:0] spare_rows_of;
    input integer memory;
    begin
      spare_rows_of = (memory < MEMORIES) ? MEM_SPARE_ROWS[memory*4+:4] : 4'd0;
    end
  endfunction

  function [3:0] spare_cols_of;
    input integer memory;
    begin
      spare_cols_of = (memory < MEMORIES) ? MEM_SPARE_COLS[memory*4+:4] : 4'd0;
    end
  endfunction

  function [6:0] column_bit_field;
    input [COL_BITS-1:0] column;
    integer bit_index;
    begin
      column_bit_field = 7'd0;
      for (
          bit_index = 0; (bit_index < 7) && (bit_index < COL_BITS); bit_index = bit_index + 1
      ) begin
        column_bit_field[bit_index] = column[bit_index];
      end
    end
  endfunction

  function [3:0] column_mux_field;
    input [COL_BITS-1:0] column;
    integer bit_index;
    begin
      column_mux_field = 4'd0;
      for (
          bit_index = 0; (bit_index < 4) && (bit_index < COL_BITS); bit_index = bit_index + 1
      ) begin
        column_mux_field[bit_index] = column[bit_index];
      end
    end
  endfunction

  // ---------------------------------------------------------------- memory select
  reg     [          15:0] rows_sel;
  reg     [           3:0] mux_log2_sel;
  reg     [           7:0] width_sel;
  reg                      interleave_sel;
  reg     [           3:0] spare_rows_sel;
  reg     [           3:0] spare_cols_sel;
  reg     [SPARE_ROWS-1:0] row_below_sel;
  reg     [SPARE_COLS-1:0] col_below_sel;
  reg     [           3:0] mux_log2_reg;
  reg     [           7:0] width_reg;
  reg                      interleave_reg;
  integer                  memory;
  integer                  entry;
  integer                  bit_index;

  always @(*) begin
    rows_sel       = rows_of(0);
    mux_log2_sel   = mux_log2_of(0);
    width_sel      = width_of(0);
    interleave_sel = interleave_of(0);
    spare_rows_sel = spare_rows_of(0);
    spare_cols_sel = spare_cols_of(0);
    for (memory = 1; memory < MEMORIES; memory = memory + 1) begin
      if (repair_memory == memory[MEM_BITS-1:0]) begin
        rows_sel       = rows_of(memory);
        mux_log2_sel   = mux_log2_of(memory);
        width_sel      = width_of(memory);
        interleave_sel = interleave_of(memory);
        spare_rows_sel = spare_rows_of(memory);
        spare_cols_sel = spare_cols_of(memory);
      end
    end

    for (entry = 0; entry < SPARE_ROWS; entry = entry + 1) begin
      row_below_sel[entry] = (entry < spare_rows_sel);
    end
    for (entry = 0; entry < SPARE_COLS; entry = entry + 1) begin
      col_below_sel[entry] = (entry < spare_cols_sel);
    end

    for (bit_index = 0; bit_index < WORD_BITS; bit_index = bit_index + 1) begin
      width_mask[bit_index] = (bit_index < width_reg);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  wire [15:0] last_row_sel = rows_sel - 16'd1;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (!rst_n) begin
      last_row       <= {ROW_BITS{1'b0}};
      last_mux       <= 4'd0;
      mux_log2_reg   <= 4'd0;
      width_reg      <= 8'd0;
      interleave_reg <= 1'b0;
      row_below      <= {SPARE_ROWS{1'b0}};
      col_below      <= {SPARE_COLS{1'b0}};
    end else begin
      last_row       <= last_row_sel[ROW_BITS-1:0];
      last_mux       <= ~(4'hF << mux_log2_sel);
      mux_log2_reg   <= mux_log2_sel;
      width_reg      <= width_sel;
      interleave_reg <= interleave_sel;
      row_below      <= row_below_sel;
      col_below      <= col_below_sel;
    end
  end

  // ---------------------------------------------------------------- spare column places
  // Without interleave the word mux is c / W, found by repeated subtraction,
  // at most CM steps per spare column.
  reg                      busy_reg;
  reg                      load_reg;
  reg     [COUNT_BITS-1:0] index_reg;
  reg     [  COL_BITS-1:0] remainder_reg;
  reg     [           3:0] quotient_reg;
  reg     [  COL_BITS-1:0] column;
  integer                  spare;
  integer                  spare_index;

  always @(*) begin
    column = seg_col_addr[COL_BITS-1:0];
    for (spare = 1; spare < SPARE_COLS; spare = spare + 1) begin
      if (index_reg == spare[COUNT_BITS-1:0]) begin
        column = seg_col_addr[spare*COL_BITS+:COL_BITS];
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  wire [COL_BITS+7:0] shifted = {8'd0, column} >> mux_log2_reg;
  wire [COL_BITS+7:0] width_wide = {{COL_BITS{1'b0}}, width_reg};
  // verilator lint_on UNUSEDSIGNAL
  wire [  COL_BITS:0] difference = {1'b0, remainder_reg} - width_wide[COL_BITS:0];
  wire                found = interleave_reg || difference[COL_BITS];
  wire                last_index = (index_reg == LAST_SPARE_COL);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      load_reg  <= 1'b0;
      index_reg <= {COUNT_BITS{1'b0}};
    end else if (place_start) begin
      busy_reg  <= 1'b1;
      load_reg  <= 1'b1;
      index_reg <= {COUNT_BITS{1'b0}};
    end else if (busy_reg) begin
      if (load_reg) begin
        load_reg <= 1'b0;
      end else if (found) begin
        busy_reg  <= !last_index;
        load_reg  <= !last_index;
        index_reg <= index_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      remainder_reg <= {COL_BITS{1'b0}};
      quotient_reg  <= 4'd0;
      place_mux     <= {(SPARE_COLS * 4) {1'b0}};
      place_bit     <= {(SPARE_COLS * 7) {1'b0}};
    end else if (load_reg) begin
      remainder_reg <= column;
      quotient_reg  <= 4'd0;
    end else if (busy_reg) begin
      if (found) begin
        for (spare_index = 0; spare_index < SPARE_COLS; spare_index = spare_index + 1) begin
          if (index_reg == spare_index[COUNT_BITS-1:0]) begin
            if (interleave_reg) begin
              place_mux[spare_index*4+:4] <= column_mux_field(column) & last_mux;
              place_bit[spare_index*7+:7] <= shifted[6:0];
            end else begin
              place_mux[spare_index*4+:4] <= quotient_reg;
              place_bit[spare_index*7+:7] <= column_bit_field(remainder_reg);
            end
          end
        end
      end else begin
        remainder_reg <= difference[COL_BITS-1:0];
        quotient_reg  <= quotient_reg + 4'd1;
      end
    end
  end

  assign place_busy = busy_reg;

endmodule

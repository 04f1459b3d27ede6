// =============================================================================
// hb_scr_policy.v : spare choice and bad-spare bits
// =============================================================================

module hb_scr_policy #(
    parameter integer                  SPARE_ROWS     = 5,
    parameter integer                  SPARE_COLS     = 5,
    parameter integer                  MEMORIES       = 16,
    parameter integer                  ROW_BITS       = 10,
    parameter integer                  COL_BITS       = 10,
    parameter         [MEMORIES*4-1:0] MEM_SPARE_ROWS = {MEMORIES{4'd5}},
    parameter         [MEMORIES*4-1:0] MEM_SPARE_COLS = {MEMORIES{4'd5}}
) (
    input wire clk,
    input wire rst_n,

    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] memory,

    // bad spares
    input  wire                                        mark_bad,
    input  wire                                        mark_column,
    input  wire [                                 2:0] mark_entry,
    output wire [MEMORIES*(SPARE_ROWS+SPARE_COLS)-1:0] bad_spares,

    // request
    input wire                software,
    input wire                software_column,
    input wire [ROW_BITS-1:0] row_line,
    input wire [COL_BITS-1:0] col_line,
    input wire                hist_row,
    input wire                hist_col,

    // captured segment
    input wire [         SPARE_ROWS-1:0] seg_row_en,
    input wire [SPARE_ROWS*ROW_BITS-1:0] seg_row_addr,
    input wire [         SPARE_COLS-1:0] seg_col_en,
    input wire [SPARE_COLS*COL_BITS-1:0] seg_col_addr,

    // choice, two cycles after the inputs settle
    output wire       choice_no_spare,
    output wire       choice_refused,
    output wire       choice_crossing,
    output wire       choice_wanted_column,
    output wire       choice_column,
    output wire [2:0] choice_entry
);

  localparam integer SPARES = SPARE_ROWS + SPARE_COLS;

  // ------------------------------------------------------------ usable entries
  function [MEMORIES*SPARE_ROWS-1:0] row_usable_table;
    input integer unused;
    integer m;
    integer e;
    begin
      row_usable_table = {(MEMORIES * SPARE_ROWS) {1'b0}};
      for (m = 0; m < MEMORIES; m = m + 1) begin
        for (e = 0; e < SPARE_ROWS; e = e + 1) begin
          row_usable_table[m*SPARE_ROWS+e] = (e < MEM_SPARE_ROWS[m*4+:4]);
        end
      end
    end
  endfunction

  function [MEMORIES*SPARE_COLS-1:0] col_usable_table;
    input integer unused;
    integer m;
    integer e;
    begin
      col_usable_table = {(MEMORIES * SPARE_COLS) {1'b0}};
      for (m = 0; m < MEMORIES; m = m + 1) begin
        for (e = 0; e < SPARE_COLS; e = e + 1) begin
          col_usable_table[m*SPARE_COLS+e] = (e < MEM_SPARE_COLS[m*4+:4]);
        end
      end
    end
  endfunction

  localparam [MEMORIES*SPARE_ROWS-1:0] ROW_USABLE = row_usable_table(0);
  localparam [MEMORIES*SPARE_COLS-1:0] COL_USABLE = col_usable_table(0);

  // ------------------------------------------------------------ bad-spare bits
  reg [MEMORIES*SPARES-1:0] bad_reg;

  genvar m;

  genvar e;
  generate
    for (m = 0; m < MEMORIES; m = m + 1) begin : g_memory
      for (e = 0; e < SPARES; e = e + 1) begin : g_spare
        localparam IS_COLUMN = (e >= SPARE_ROWS);
        localparam integer INDEX = IS_COLUMN ? e - SPARE_ROWS : e;
        localparam [2:0] ENTRY = INDEX[2:0];

        always @(posedge clk) begin
          if (!rst_n) begin
            bad_reg[m*SPARES+e] <= 1'b0;
          end else if (mark_bad && (memory == m) && (mark_column == IS_COLUMN)
                       && (mark_entry == ENTRY)) begin
            bad_reg[m*SPARES+e] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  wire    [    SPARES-1:0] memory_bad = bad_reg[memory*SPARES+:SPARES];
  wire    [SPARE_ROWS-1:0] row_usable = ROW_USABLE[memory*SPARE_ROWS+:SPARE_ROWS];
  wire    [SPARE_COLS-1:0] col_usable = COL_USABLE[memory*SPARE_COLS+:SPARE_COLS];

  // ------------------------------------------------------------ line matches
  reg     [SPARE_ROWS-1:0] row_hit;
  reg     [SPARE_COLS-1:0] col_hit;
  integer                  entry;

  always @* begin
    for (entry = 0; entry < SPARE_ROWS; entry = entry + 1) begin
      row_hit[entry] = seg_row_en[entry] && (seg_row_addr[entry*ROW_BITS+:ROW_BITS] == row_line);
    end
    for (entry = 0; entry < SPARE_COLS; entry = entry + 1) begin
      col_hit[entry] = seg_col_en[entry] && (seg_col_addr[entry*COL_BITS+:COL_BITS] == col_line);
    end
  end

  // ------------------------------------------------------------ first stage
  reg                  row_done_reg;
  reg                  col_done_reg;
  reg [SPARE_ROWS-1:0] row_free_reg;
  reg [SPARE_COLS-1:0] col_free_reg;

  always @(posedge clk) begin
    row_done_reg <= |(row_hit & row_usable);
    col_done_reg <= |(col_hit & col_usable);
    row_free_reg <= row_usable & ~seg_row_en & ~memory_bad[SPARE_ROWS-1:0];
    col_free_reg <= col_usable & ~seg_col_en & ~memory_bad[SPARES-1:SPARE_ROWS];
  end

  // ------------------------------------------------------------ lowest free entries
  reg [2:0] row_first;
  reg [2:0] col_first;
  reg [3:0] row_count;
  reg [3:0] col_count;

  always @* begin
    row_first = 3'd0;
    row_count = 4'd0;
    for (entry = SPARE_ROWS - 1; entry >= 0; entry = entry - 1) begin
      if (row_free_reg[entry]) begin
        row_first = entry[2:0];
        row_count = row_count + 4'd1;
      end
    end
    col_first = 3'd0;
    col_count = 4'd0;
    for (entry = SPARE_COLS - 1; entry >= 0; entry = entry - 1) begin
      if (col_free_reg[entry]) begin
        col_first = entry[2:0];
        col_count = col_count + 4'd1;
      end
    end
  end

  wire row_any = |row_free_reg;
  wire col_any = |col_free_reg;

  // ------------------------------------------------------------ second stage
  // A hard cell prefers the history's kind, column first, and otherwise the
  // kind with more free spares. A repaired line fixes the kind.
  wire kind_fixed = software || row_done_reg || col_done_reg;
  wire wanted_column = software ? software_column
                     : row_done_reg ? 1'b1
                     : col_done_reg ? 1'b0
                     : hist_col ? 1'b1
                     : hist_row ? 1'b0
                     : (col_count > row_count);
  wire wanted_any = wanted_column ? col_any : row_any;
  wire other_any = wanted_column ? row_any : col_any;
  wire take_other = !wanted_any && !kind_fixed && other_any;
  wire chosen_column = take_other ? !wanted_column : wanted_column;

  // ------------------------------------------------------------ choice register
  reg crossing_reg;
  reg refused_reg;
  reg no_spare_reg;
  reg wanted_column_reg;
  reg column_reg;
  reg [2:0] entry_reg;

  wire crossing = !software && row_done_reg && col_done_reg;
  wire refused = software && (software_column ? col_done_reg : row_done_reg);

  always @(posedge clk) begin
    crossing_reg      <= crossing;
    refused_reg       <= refused;
    no_spare_reg      <= crossing || (!refused && !wanted_any && !take_other);
    wanted_column_reg <= wanted_column && !crossing;
    column_reg        <= chosen_column;
    entry_reg         <= chosen_column ? col_first : row_first;
  end

  assign choice_crossing      = crossing_reg;
  assign choice_refused       = refused_reg;
  assign choice_no_spare      = no_spare_reg;
  assign choice_wanted_column = wanted_column_reg;
  assign choice_column        = column_reg;
  assign choice_entry         = entry_reg;
  assign bad_spares           = bad_reg;

endmodule

// =============================================================================
// hb_scr_history.v : last hard cells of the group
// =============================================================================

module hb_scr_history #(
    parameter integer MEMORIES = 16,
    parameter integer ROW_BITS = 10,
    parameter integer COL_BITS = 10,
    parameter integer CELLS    = 8
) (
    input wire clk,
    input wire rst_n,

    // cell looked up
    input  wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] query_memory,
    input  wire [                               ROW_BITS-1:0] query_row,
    input  wire [                               COL_BITS-1:0] query_column,
    output wire                                               same_row,
    output wire                                               same_column,

    // cell added
    input wire                                               insert,
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] insert_memory,
    input wire [                               ROW_BITS-1:0] insert_row,
    input wire [                               COL_BITS-1:0] insert_column
);

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;

  reg     [         CELLS-1:0] valid_reg;
  reg     [CELLS*MEM_BITS-1:0] memory_reg;
  reg     [CELLS*ROW_BITS-1:0] row_reg;
  reg     [CELLS*COL_BITS-1:0] column_reg;

  // ------------------------------------------------------------ lookup
  reg     [         CELLS-1:0] row_hit;
  reg     [         CELLS-1:0] column_hit;
  integer                      i;

  always @* begin
    for (i = 0; i < CELLS; i = i + 1) begin
      row_hit[i] = valid_reg[i] && (memory_reg[i*MEM_BITS+:MEM_BITS] == query_memory) &&
          (row_reg[i*ROW_BITS+:ROW_BITS] == query_row) &&
          (column_reg[i*COL_BITS+:COL_BITS] != query_column);
      column_hit[i] = valid_reg[i] && (memory_reg[i*MEM_BITS+:MEM_BITS] == query_memory) &&
          (column_reg[i*COL_BITS+:COL_BITS] == query_column) &&
          (row_reg[i*ROW_BITS+:ROW_BITS] != query_row);
    end
  end

  assign same_row    = |row_hit;
  assign same_column = |column_hit;

  // ------------------------------------------------------------ shift in
  // The newest cell is placed at index 0 and the oldest falls off the end.
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {CELLS{1'b0}};
    end else if (insert) begin
      valid_reg <= {valid_reg[CELLS-2:0], 1'b1};
    end
  end

  always @(posedge clk) begin
    if (insert) begin
      memory_reg <= {memory_reg[(CELLS-1)*MEM_BITS-1:0], insert_memory};
      row_reg    <= {row_reg[(CELLS-1)*ROW_BITS-1:0], insert_row};
      column_reg <= {column_reg[(CELLS-1)*COL_BITS-1:0], insert_column};
    end
  end

endmodule

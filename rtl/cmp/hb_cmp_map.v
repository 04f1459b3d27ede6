// =============================================================================
// hb_cmp_map.v : column mapping and fault-word output register
// =============================================================================

module hb_cmp_map #(
    parameter integer SPARE_COLS = 5,
    parameter integer ROW_BITS   = 10,
    parameter integer COL_BITS   = 10,
    parameter integer COUNT_BITS = 3,
    parameter integer POS_BITS   = 7
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           flush,
    // extracted words
    input  wire                           s_valid,
    output wire                           s_ready,
    input  wire                           s_log,
    input  wire                           s_last,
    input  wire [         COUNT_BITS-1:0] s_count,
    input  wire [           ROW_BITS-1:0] s_row,
    input  wire [SPARE_COLS*POS_BITS-1:0] s_pos,
    input  wire [           COL_BITS-1:0] s_base,
    input  wire [                    2:0] s_shift,
    // fault words
    output wire                           m_fw_valid,
    input  wire                           m_fw_ready,
    output wire [           ROW_BITS-1:0] m_fw_row,
    output wire [         COUNT_BITS-1:0] m_fw_count,
    output wire [SPARE_COLS*COL_BITS-1:0] m_fw_cols,
    output wire                           m_fw_last,
    // spare-row log event
    output wire                           log_valid,
    output wire [           ROW_BITS-1:0] log_index,
    output wire [           COL_BITS-1:0] log_column,
    output wire                           log_multi,
    output wire                           busy_next
);

  localparam integer SHIFT_BITS = POS_BITS + 4;
  localparam [COUNT_BITS-1:0] COUNT_SPARE = SPARE_COLS[COUNT_BITS-1:0];
  localparam [COUNT_BITS-1:0] COUNT_ONE = 1;
  localparam integer SUM_BITS = ((SHIFT_BITS > COL_BITS) ? SHIFT_BITS : COL_BITS) + 1;

  integer                           k;

  reg                               fw_valid_reg;
  reg                               fw_valid_next;
  reg     [           ROW_BITS-1:0] fw_row_reg;
  reg     [         COUNT_BITS-1:0] fw_count_reg;
  reg     [SPARE_COLS*COL_BITS-1:0] fw_cols_reg;
  reg     [SPARE_COLS*COL_BITS-1:0] columns;
  reg                               fw_last_reg;

  // ------------------------------------------------------------- mapping
  // Physical column = (position << shift) + base, with unused slots and the
  // slots of an over-count word cleared.
  function [COL_BITS-1:0] physical_column(input [POS_BITS-1:0] position, input [2:0] amount,
                                          input [COL_BITS-1:0] offset);
    reg [SUM_BITS-1:0] wide;
    begin
      wide = {SUM_BITS{1'b0}};
      wide[POS_BITS-1:0] = position;
      wide = (wide << amount) + {{(SUM_BITS - COL_BITS) {1'b0}}, offset};
      physical_column = wide[COL_BITS-1:0];
    end
  endfunction

  always @* begin
    for (k = 0; k < SPARE_COLS; k = k + 1) begin
      if ((s_count > k[COUNT_BITS-1:0]) && (s_count <= COUNT_SPARE)) begin
        columns[k*COL_BITS+:COL_BITS] =
            physical_column(s_pos[k*POS_BITS+:POS_BITS], s_shift, s_base);
      end else begin
        columns[k*COL_BITS+:COL_BITS] = {COL_BITS{1'b0}};
      end
    end
  end

  // ------------------------------------------------------------- output
  wire load = s_valid & ~s_log & (~fw_valid_reg | m_fw_ready);

  assign s_ready = s_log | ~fw_valid_reg | m_fw_ready;

  always @* begin
    fw_valid_next = load | (fw_valid_reg & ~m_fw_ready);
    if (flush) begin
      fw_valid_next = 1'b0;
    end
  end

  // The payload is reset too, so the collector never sees unknown bits.
  always @(posedge clk) begin
    if (!rst_n) begin
      fw_valid_reg <= 1'b0;
      fw_row_reg   <= {ROW_BITS{1'b0}};
      fw_count_reg <= {COUNT_BITS{1'b0}};
      fw_cols_reg  <= {(SPARE_COLS * COL_BITS) {1'b0}};
      fw_last_reg  <= 1'b0;
    end else begin
      fw_valid_reg <= fw_valid_next;
      if (load) begin
        fw_row_reg   <= s_row;
        fw_count_reg <= s_count;
        fw_cols_reg  <= columns;
        fw_last_reg  <= s_last;
      end
    end
  end

  assign m_fw_valid = fw_valid_reg;
  assign m_fw_row   = fw_row_reg;
  assign m_fw_count = fw_count_reg;
  assign m_fw_cols  = fw_cols_reg;
  assign m_fw_last  = fw_last_reg;

  // ------------------------------------------------------------- log event
  assign log_valid  = s_valid & s_log & ~flush;
  assign log_index  = s_row;
  assign log_column = physical_column(s_pos[POS_BITS-1:0], s_shift, s_base);
  assign log_multi  = (s_count > COUNT_ONE);
  assign busy_next  = fw_valid_next;

endmodule

// =============================================================================
// hb_cmp_map.v : column mapping, word assembly and fault-word register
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
    // extraction steps
    input  wire                           s_valid,
    output wire                           s_ready,
    input  wire                           s_finish,
    input  wire [         COUNT_BITS-1:0] s_pair,
    input  wire                           s_log,
    input  wire                           s_last,
    input  wire [         COUNT_BITS-1:0] s_count,
    input  wire [           ROW_BITS-1:0] s_row,
    input  wire [           POS_BITS-1:0] s_first,
    input  wire [           POS_BITS-1:0] s_second,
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

  reg                               e_valid_reg;
  reg                               e_valid_next;
  reg                               e_log_reg;
  reg                               e_last_reg;
  reg     [         COUNT_BITS-1:0] e_count_reg;
  reg     [           ROW_BITS-1:0] e_row_reg;
  reg     [SPARE_COLS*COL_BITS-1:0] e_cols_reg;
  reg     [SPARE_COLS*COL_BITS-1:0] e_cols_next;

  reg                               fw_valid_reg;
  reg                               fw_valid_next;
  reg     [           ROW_BITS-1:0] fw_row_reg;
  reg     [         COUNT_BITS-1:0] fw_count_reg;
  reg     [SPARE_COLS*COL_BITS-1:0] fw_cols_reg;
  reg     [SPARE_COLS*COL_BITS-1:0] columns;
  reg                               fw_last_reg;

  // ------------------------------------------------------------- mapping
  // Physical column = (position << shift) + base. The two positions of a
  // step are mapped as they arrive and fill slots 2p and 2p+1 of pair p.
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

  wire [COL_BITS-1:0] column_first = physical_column(s_first, s_shift, s_base);
  wire [COL_BITS-1:0] column_second = physical_column(s_second, s_shift, s_base);

  always @* begin
    e_cols_next = e_cols_reg;
    for (k = 0; k < SPARE_COLS; k = k + 1) begin
      if (s_pair == k[COUNT_BITS:1]) begin
        e_cols_next[k*COL_BITS+:COL_BITS] = (k % 2 == 0) ? column_first : column_second;
      end
    end
  end

  // ------------------------------------------------------------- assembly
  wire e_ready = e_log_reg | ~fw_valid_reg | m_fw_ready;
  wire step = s_valid & s_ready;

  assign s_ready = ~e_valid_reg | e_ready;

  always @* begin
    e_valid_next = (step & s_finish) | (e_valid_reg & ~e_ready);
    if (flush) begin
      e_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      e_log_reg   <= s_log;
      e_last_reg  <= s_last;
      e_count_reg <= s_count;
      e_row_reg   <= s_row;
      e_cols_reg  <= e_cols_next;
    end
  end

  // ------------------------------------------------------------- output
  // Unused slots and the slots of an over-count word are cleared.
  always @* begin
    for (k = 0; k < SPARE_COLS; k = k + 1) begin
      if ((e_count_reg > k[COUNT_BITS-1:0]) && (e_count_reg <= COUNT_SPARE)) begin
        columns[k*COL_BITS+:COL_BITS] = e_cols_reg[k*COL_BITS+:COL_BITS];
      end else begin
        columns[k*COL_BITS+:COL_BITS] = {COL_BITS{1'b0}};
      end
    end
  end

  wire load = e_valid_reg & ~e_log_reg & (~fw_valid_reg | m_fw_ready);

  always @* begin
    fw_valid_next = load | (fw_valid_reg & ~m_fw_ready);
    if (flush) begin
      fw_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg  <= 1'b0;
      fw_valid_reg <= 1'b0;
    end else begin
      e_valid_reg  <= e_valid_next;
      fw_valid_reg <= fw_valid_next;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      fw_row_reg   <= e_row_reg;
      fw_count_reg <= e_count_reg;
      fw_cols_reg  <= columns;
      fw_last_reg  <= e_last_reg;
    end
  end

  assign m_fw_valid = fw_valid_reg;
  assign m_fw_row   = fw_row_reg;
  assign m_fw_count = fw_count_reg;
  assign m_fw_cols  = fw_cols_reg;
  assign m_fw_last  = fw_last_reg;

  // ------------------------------------------------------------- log event
  assign log_valid  = e_valid_reg & e_log_reg & ~flush;
  assign log_index  = e_row_reg;
  assign log_column = e_cols_reg[COL_BITS-1:0];
  assign log_multi  = (e_count_reg > COUNT_ONE);
  assign busy_next  = e_valid_next | fw_valid_next;

endmodule

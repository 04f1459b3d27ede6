// =============================================================================
// hb_scr_chain.v : engine repair chain master
// =============================================================================

module hb_scr_chain #(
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

    // commands
    input wire                                                     cmd_capture,
    input wire                                                     cmd_write,
    input wire                                                     cmd_restore,
    input wire                                                     cmd_init,
    input wire                                                     cmd_update,
    input wire [      ((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] cmd_memory,
    input wire                                                     cmd_column,
    input wire [                                              2:0] cmd_entry,
    input wire [((ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS)-1:0] cmd_line,

    // status
    output wire rotation_busy,
    output wire rotation_done,
    output wire grant_lost,

    // captured segment
    output wire [         SPARE_ROWS-1:0] seg_row_en,
    output wire [SPARE_ROWS*ROW_BITS-1:0] seg_row_addr,
    output wire [         SPARE_COLS-1:0] seg_col_en,
    output wire [SPARE_COLS*COL_BITS-1:0] seg_col_addr,

    // repair chain
    output wire m_chain_shift,
    output wire m_chain_si,
    output wire m_chain_update,
    input  wire s_chain_so,
    input  wire s_chain_grant
);

  localparam integer LINE_BITS = (ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS;
  localparam integer BIT_INDEX_BITS = $clog2(LINE_BITS + 1);

  // ------------------------------------------------------------ geometry
  function integer segment_bits;
    input integer memory;
    begin
      segment_bits = MEM_SPARE_ROWS[memory*4+:4] * (1 + ROW_BITS)
                   + MEM_SPARE_COLS[memory*4+:4] * (1 + COL_BITS);
    end
  endfunction

  // shifts before the first bit of the memory's segment reaches the output
  function integer segment_start;
    input integer memory;
    integer other;
    begin
      segment_start = 0;
      for (other = memory + 1; other < MEMORIES; other = other + 1) begin
        segment_start = segment_start + segment_bits(other);
      end
    end
  endfunction

  localparam integer CHAIN_BITS = segment_start(-1);
  localparam integer COUNT_BITS = $clog2(CHAIN_BITS + 1);

  function [MEMORIES*COUNT_BITS-1:0] start_table;
    input integer unused;
    integer memory;
    // Only the low COUNT_BITS bits are kept, and they hold every start.
    // verilator lint_off UNUSEDSIGNAL
    integer start;
    // verilator lint_on UNUSEDSIGNAL
    begin
      start_table = {(MEMORIES * COUNT_BITS) {1'b0}};
      for (memory = 0; memory < MEMORIES; memory = memory + 1) begin
        start                                      = segment_start(memory);
        start_table[memory*COUNT_BITS+:COUNT_BITS] = start[COUNT_BITS-1:0];
      end
    end
  endfunction

  localparam [MEMORIES*COUNT_BITS-1:0] START_TABLE = start_table(0);
  localparam [COUNT_BITS-1:0] LAST_COUNT = CHAIN_BITS[COUNT_BITS-1:0];
  localparam [BIT_INDEX_BITS-1:0] ROW_LAST_BIT = ROW_BITS[BIT_INDEX_BITS-1:0];
  localparam [BIT_INDEX_BITS-1:0] COL_LAST_BIT = COL_BITS[BIT_INDEX_BITS-1:0];

  localparam [1:0] OP_CAPTURE = 2'd0;
  localparam [1:0] OP_WRITE = 2'd1;
  localparam [1:0] OP_RESTORE = 2'd2;
  localparam [1:0] OP_INIT = 2'd3;

  // ------------------------------------------------------------ command decode
  wire                  command = cmd_capture || cmd_write || cmd_restore || cmd_init;
  wire [           3:0] command_rows = MEM_SPARE_ROWS[cmd_memory*4+:4];
  wire [           3:0] command_cols = MEM_SPARE_COLS[cmd_memory*4+:4];
  wire [COUNT_BITS-1:0] command_start = START_TABLE[cmd_memory*COUNT_BITS+:COUNT_BITS];
  wire                  command_empty = (command_rows == 4'd0) && (command_cols == 4'd0);

  reg  [           1:0] command_op;

  always @* begin
    if (cmd_init) begin
      command_op = OP_INIT;
    end else if (cmd_restore) begin
      command_op = OP_RESTORE;
    end else if (cmd_write) begin
      command_op = OP_WRITE;
    end else begin
      command_op = OP_CAPTURE;
    end
  end

  // ------------------------------------------------------------ rotation state
  reg                       rotating_reg;
  reg                       strobe_reg;
  reg                       init_strobe_reg;
  reg                       done_reg;
  reg                       lost_reg;
  reg                       chain_si_reg;
  reg  [               1:0] op_reg;
  reg  [    COUNT_BITS-1:0] count_reg;
  reg  [    COUNT_BITS-1:0] start_reg;
  reg                       empty_reg;
  reg  [               3:0] rows_reg;
  reg  [               3:0] cols_reg;

  reg                       active_reg;
  reg                       col_reg;
  reg  [               2:0] entry_reg;
  reg  [BIT_INDEX_BITS-1:0] bit_reg;

  reg                       target_col_reg;
  reg  [               2:0] target_entry_reg;
  reg  [     LINE_BITS-1:0] target_line_reg;

  wire                      shift = rotating_reg && s_chain_grant;
  wire                      last = (count_reg == LAST_COUNT);
  wire [    COUNT_BITS-1:0] count_next = count_reg + {{(COUNT_BITS - 1) {1'b0}}, 1'b1};

  // ------------------------------------------------------------ position in the segment
  wire                      entry_end = (bit_reg == (col_reg ? COL_LAST_BIT : ROW_LAST_BIT));
  wire [               3:0] entry_after = {1'b0, entry_reg} + 4'd1;
  wire                      kind_end = entry_after == (col_reg ? cols_reg : rows_reg);
  wire                      segment_end = entry_end && kind_end && (col_reg || (cols_reg == 4'd0));

  // ------------------------------------------------------------ captured segment
  // Entries are kept in chain order. Bit 0 is the enable, and bit p is the
  // address bit that leaves the chain p shifts later.
  localparam integer ROW_ENTRY_BITS = ROW_BITS + 1;
  localparam integer COL_ENTRY_BITS = COL_BITS + 1;

  reg  [SPARE_ROWS*ROW_ENTRY_BITS-1:0] row_bits_reg;
  reg  [SPARE_COLS*COL_ENTRY_BITS-1:0] col_bits_reg;
  wire [           ROW_ENTRY_BITS-1:0] row_pattern;
  wire [           COL_ENTRY_BITS-1:0] col_pattern;

  wire                                 capture_clear = command && !rotating_reg && cmd_capture;
  wire                                 capture_bit = shift && active_reg && (op_reg == OP_CAPTURE);

  genvar e;

  genvar p;
  generate
    for (e = 0; e < SPARE_ROWS; e = e + 1) begin : g_row_entry
      localparam [2:0] ENTRY = e;

      for (p = 0; p < ROW_ENTRY_BITS; p = p + 1) begin : g_bit
        localparam [BIT_INDEX_BITS-1:0] POSITION = p;

        always @(posedge clk) begin
          if (!rst_n || capture_clear) begin
            row_bits_reg[e*ROW_ENTRY_BITS+p] <= 1'b0;
          end else if (capture_bit && !col_reg && (entry_reg == ENTRY) && (bit_reg == POSITION)) begin
            row_bits_reg[e*ROW_ENTRY_BITS+p] <= s_chain_so;
          end
        end
      end

      assign seg_row_en[e] = row_bits_reg[e*ROW_ENTRY_BITS];
      for (p = 1; p < ROW_ENTRY_BITS; p = p + 1) begin : g_addr
        assign seg_row_addr[e*ROW_BITS+ROW_BITS-p] = row_bits_reg[e*ROW_ENTRY_BITS+p];
      end
    end

    for (e = 0; e < SPARE_COLS; e = e + 1) begin : g_col_entry
      localparam [2:0] ENTRY = e;

      for (p = 0; p < COL_ENTRY_BITS; p = p + 1) begin : g_bit
        localparam [BIT_INDEX_BITS-1:0] POSITION = p;

        always @(posedge clk) begin
          if (!rst_n || capture_clear) begin
            col_bits_reg[e*COL_ENTRY_BITS+p] <= 1'b0;
          end else if (capture_bit && col_reg && (entry_reg == ENTRY) && (bit_reg == POSITION)) begin
            col_bits_reg[e*COL_ENTRY_BITS+p] <= s_chain_so;
          end
        end
      end

      assign seg_col_en[e] = col_bits_reg[e*COL_ENTRY_BITS];
      for (p = 1; p < COL_ENTRY_BITS; p = p + 1) begin : g_addr
        assign seg_col_addr[e*COL_BITS+COL_BITS-p] = col_bits_reg[e*COL_ENTRY_BITS+p];
      end
    end

    // new entry {1, line}
    assign row_pattern[0] = 1'b1;
    for (p = 1; p < ROW_ENTRY_BITS; p = p + 1) begin : g_row_pattern
      assign row_pattern[p] = target_line_reg[ROW_BITS-p];
    end

    assign col_pattern[0] = 1'b1;
    for (p = 1; p < COL_ENTRY_BITS; p = p + 1) begin : g_col_pattern
      assign col_pattern[p] = target_line_reg[COL_BITS-p];
    end
  endgenerate

  // ------------------------------------------------------------ bit written back
  wire [ROW_ENTRY_BITS-1:0] row_selected = row_bits_reg[entry_reg*ROW_ENTRY_BITS+:ROW_ENTRY_BITS];
  wire [COL_ENTRY_BITS-1:0] col_selected = col_bits_reg[entry_reg*COL_ENTRY_BITS+:COL_ENTRY_BITS];
  wire restore_bit = col_reg ? col_selected[bit_reg] : row_selected[bit_reg];
  wire write_bit = col_reg ? col_pattern[bit_reg] : row_pattern[bit_reg];
  reg in_bit;

  wire target_hit = active_reg && (col_reg == target_col_reg) && (entry_reg == target_entry_reg);

  always @* begin
    case (op_reg)
      OP_INIT:    in_bit = 1'b0;
      OP_RESTORE: in_bit = active_reg ? restore_bit : s_chain_so;
      OP_WRITE:   in_bit = target_hit ? write_bit : s_chain_so;
      default:    in_bit = s_chain_so;
    endcase
  end

  // ------------------------------------------------------------ control
  always @(posedge clk) begin
    if (!rst_n) begin
      rotating_reg    <= 1'b0;
      strobe_reg      <= 1'b0;
      init_strobe_reg <= 1'b0;
      done_reg        <= 1'b0;
      lost_reg        <= 1'b0;
    end else begin
      if (command && !rotating_reg) begin
        rotating_reg <= 1'b1;
      end else if (!s_chain_grant || last) begin
        rotating_reg <= 1'b0;
      end
      strobe_reg <= cmd_update || (shift && last && (op_reg == OP_INIT));
      init_strobe_reg <= shift && last && (op_reg == OP_INIT);
      done_reg <= (shift && last && (op_reg != OP_INIT)) || (init_strobe_reg && s_chain_grant);
      lost_reg <= (rotating_reg && !s_chain_grant) || (init_strobe_reg && !s_chain_grant);
    end
  end

  // ------------------------------------------------------------ command settings
  always @(posedge clk) begin
    if (command && !rotating_reg) begin
      start_reg        <= command_start;
      empty_reg        <= command_empty;
      rows_reg         <= command_rows;
      cols_reg         <= command_cols;
      target_col_reg   <= cmd_column;
      target_entry_reg <= cmd_entry;
      target_line_reg  <= cmd_line;
    end

    if (shift) begin
      chain_si_reg <= in_bit;
    end
  end

  // ------------------------------------------------------------ position
  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg     <= OP_CAPTURE;
      count_reg  <= {COUNT_BITS{1'b0}};
      active_reg <= 1'b0;
      col_reg    <= 1'b0;
      entry_reg  <= 3'd0;
      bit_reg    <= {BIT_INDEX_BITS{1'b0}};
    end else if (command && !rotating_reg) begin
      op_reg     <= command_op;
      count_reg  <= {COUNT_BITS{1'b0}};
      active_reg <= (command_start == {COUNT_BITS{1'b0}}) && !command_empty;
      col_reg    <= (command_rows == 4'd0);
      entry_reg  <= 3'd0;
      bit_reg    <= {BIT_INDEX_BITS{1'b0}};
    end else if (shift) begin
      count_reg <= count_next;
      if (active_reg) begin
        if (entry_end) begin
          bit_reg <= {BIT_INDEX_BITS{1'b0}};
          if (segment_end) begin
            active_reg <= 1'b0;
          end else if (kind_end) begin
            col_reg   <= 1'b1;
            entry_reg <= 3'd0;
          end else begin
            entry_reg <= entry_reg + 3'd1;
          end
        end else begin
          bit_reg <= bit_reg + {{(BIT_INDEX_BITS - 1) {1'b0}}, 1'b1};
        end
      end else if ((count_next == start_reg) && !empty_reg) begin
        active_reg <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------ outputs
  assign rotation_busy  = rotating_reg || init_strobe_reg;
  assign rotation_done  = done_reg;
  assign grant_lost     = lost_reg;

  // Gate the shift and the strobe with rst_n to keep the macros still for
  // the whole reset. The reset is synchronous, and the registers still hold
  // their values in its first cycle.
  assign m_chain_shift  = shift && rst_n;
  assign m_chain_si     = chain_si_reg;
  assign m_chain_update = strobe_reg && s_chain_grant && rst_n;

endmodule

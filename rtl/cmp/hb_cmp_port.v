// =============================================================================
// hb_cmp_port.v : macro port registers and read data mux
// =============================================================================

module hb_cmp_port #(
    parameter integer                  MEMORIES       = 16,
    parameter integer                  ROW_BITS       = 10,
    parameter integer                  WORD_BITS      = 128,
    parameter integer                  MEM_BITS       = 4,
    parameter         [MEMORIES*8-1:0] MEM_WIDTH      = {MEMORIES{8'd128}},
    parameter         [  MEMORIES-1:0] MEM_INTERLEAVE = {MEMORIES{1'b1}}
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          flush,
    input  wire                          test_only,
    input  wire                          stall,
    output wire                          reserve,
    // operation stream
    input  wire                          s_op_valid,
    input  wire                          s_op_write,
    input  wire                          s_op_invert,
    input  wire [          ROW_BITS-1:0] s_op_row,
    input  wire [                   3:0] s_op_mux,
    input  wire                          s_op_spare_row,
    input  wire                          s_op_spare_col,
    input  wire [                   1:0] s_op_phase,
    input  wire [                   1:0] s_op_background,
    input  wire [          MEM_BITS-1:0] s_op_memory,
    input  wire                          s_op_last,
    // macro port
    output wire [          MEMORIES-1:0] m_mem_ce,
    output wire                          m_mem_we,
    output wire [          ROW_BITS+3:0] m_mem_addr,
    output wire [         WORD_BITS-1:0] m_mem_wdata,
    output wire                          m_mem_spare_row,
    output wire                          m_mem_spare_col,
    input  wire [MEMORIES*WORD_BITS-1:0] s_mem_rdata,
    // read register stage
    output wire                          m_read_valid,
    output wire [         WORD_BITS-1:0] m_read_data,
    output wire                          m_read_read,
    output wire                          m_read_last,
    output wire                          m_read_array,
    output wire                          m_read_spare_row,
    output wire                          m_read_spare_col,
    output wire                          m_read_claim,
    output wire [          ROW_BITS-1:0] m_read_row,
    output wire [                   3:0] m_read_mux,
    output wire [          MEMORIES-1:0] m_read_select,
    output wire                          m_read_expect_even,
    output wire                          m_read_expect_odd,
    output wire                          busy_next
);

  // verilator lint_off UNUSEDPARAM
  // The shared codes are included whole, and this unit uses a few of them.
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // ------------------------------------------------------------- tag fields
  localparam integer TAG_EXPECT_EVEN = 0;
  localparam integer TAG_EXPECT_ODD = 1;
  localparam integer TAG_READ = 2;
  localparam integer TAG_LAST = 3;
  localparam integer TAG_ARRAY = 4;
  localparam integer TAG_SPARE_ROW = 5;
  localparam integer TAG_SPARE_COL = 6;
  localparam integer TAG_CLAIM = 7;
  localparam integer TAG_MUX_LSB = 8;
  localparam integer TAG_ROW_LSB = TAG_MUX_LSB + HB_MUX_BITS;
  localparam integer TAG_BITS = TAG_ROW_LSB + ROW_BITS;

  integer m;
  integer i;

  // ------------------------------------------------------------- registers
  reg [MEMORIES-1:0] ce_reg;
  reg [MEMORIES-1:0] ce_next;
  reg we_reg;
  reg spare_row_reg;
  reg spare_col_reg;
  reg [ROW_BITS+3:0] addr_reg;
  reg wdata_even_reg;
  reg wdata_odd_reg;

  reg port_valid_reg;
  reg port_last_reg;
  reg port_array_reg;
  reg port_claim_reg;
  reg [MEM_BITS-1:0] memory_reg;

  reg delay1_valid_reg;
  reg [TAG_BITS-1:0] delay1_tag_reg;
  reg delay2_valid_reg;
  reg [TAG_BITS-1:0] delay2_tag_reg;
  reg [MEMORIES-1:0] delay2_select_reg;
  reg [MEMORIES-1:0] delay2_select_next;
  reg read_valid_reg;
  reg [TAG_BITS-1:0] read_tag_reg;
  reg [WORD_BITS-1:0] read_data_reg;
  reg [WORD_BITS-1:0] read_data_next;

  // ------------------------------------------------------------- op intake
  wire transfer = s_op_valid & ~stall & ~flush;
  wire op_array = (s_op_phase == PHASE_ARRAY);
  wire op_read = ~s_op_write;
  wire op_claim = op_array ? (~test_only & (op_read | s_op_last))
                           : (op_read & s_op_spare_row & ~s_op_spare_col);

  assign reserve = transfer & op_claim;

  // ------------------------------------------------------------- background
  reg op_interleave;
  reg op_width_odd;
  reg column_even;
  reg column_odd;
  reg pattern_even;
  reg pattern_odd;

  function pattern_bit(input [1:0] background, input row_bit, input column_bit);
    begin
      case (background)
        BG_CHECKER: pattern_bit = row_bit ^ column_bit;
        BG_ROW:     pattern_bit = row_bit;
        BG_COLUMN:  pattern_bit = column_bit;
        default:    pattern_bit = 1'b0;
      endcase
    end
  endfunction

  always @* begin
    op_interleave = 1'b0;
    op_width_odd  = 1'b0;
    for (m = 0; m < MEMORIES; m = m + 1) begin
      if (s_op_memory == m[MEM_BITS-1:0]) begin
        op_interleave = MEM_INTERLEAVE[m];
        op_width_odd  = MEM_WIDTH[8*m];
      end
    end

    // Column parity of even and odd data bits. Spare-column bit j is spare
    // column j, interleaved bits share the select, others follow s*W + b.
    if (s_op_spare_col) begin
      column_even = 1'b0;
      column_odd  = 1'b1;
    end else if (op_interleave) begin
      column_even = s_op_mux[0];
      column_odd  = s_op_mux[0];
    end else begin
      column_even = s_op_mux[0] & op_width_odd;
      column_odd  = ~column_even;
    end

    pattern_even = pattern_bit(s_op_background, s_op_row[0], column_even) ^ s_op_invert;
    pattern_odd  = pattern_bit(s_op_background, s_op_row[0], column_odd) ^ s_op_invert;

    ce_next      = {MEMORIES{1'b0}};
    for (m = 0; m < MEMORIES; m = m + 1) begin
      ce_next[m] = transfer & (s_op_memory == m[MEM_BITS-1:0]);
    end
  end

  // ------------------------------------------------------------- port stage
  always @(posedge clk) begin
    if (!rst_n) begin
      ce_reg         <= {MEMORIES{1'b0}};
      port_valid_reg <= 1'b0;
    end else begin
      ce_reg         <= ce_next;
      port_valid_reg <= transfer;
    end
  end

  // Address, data and tags load every cycle and are qualified by the enables
  // and valid bits, so they carry no reset. The write and access-mode
  // strobes are masked by the transfer instead, so they are low and known
  // from the first reset cycle on.
  always @(posedge clk) begin
    addr_reg       <= {s_op_row, s_op_mux};
    wdata_even_reg <= pattern_even;
    wdata_odd_reg  <= pattern_odd;
    we_reg         <= s_op_write & transfer;
    spare_row_reg  <= s_op_spare_row & transfer;
    spare_col_reg  <= s_op_spare_col & transfer;
    port_last_reg  <= s_op_last;
    port_array_reg <= op_array;
    port_claim_reg <= op_claim;
  end

  // Every word in flight belongs to one memory, because hb_csr starts the
  // next memory only while the unit is idle, so the memory is held once
  // instead of travelling with each word.
  always @(posedge clk) begin
    if (transfer) begin
      memory_reg <= s_op_memory;
    end
  end

  assign m_mem_ce        = ce_reg & {MEMORIES{rst_n}};
  assign m_mem_we        = we_reg;
  assign m_mem_addr      = addr_reg;
  assign m_mem_spare_row = spare_row_reg;
  assign m_mem_spare_col = spare_col_reg;

  genvar b;
  generate
    for (b = 0; b < WORD_BITS; b = b + 1) begin : g_wdata
      if (b % 2 == 0) begin : g_even
        assign m_mem_wdata[b] = wdata_even_reg;
      end else begin : g_odd
        assign m_mem_wdata[b] = wdata_odd_reg;
      end
    end
  endgenerate

  // ------------------------------------------------------------- macro delay
  wire [TAG_BITS-1:0] port_tag;

  assign port_tag[TAG_EXPECT_EVEN] = wdata_even_reg;
  assign port_tag[TAG_EXPECT_ODD] = wdata_odd_reg;
  assign port_tag[TAG_READ] = ~we_reg;
  assign port_tag[TAG_LAST] = port_last_reg;
  assign port_tag[TAG_ARRAY] = port_array_reg;
  assign port_tag[TAG_SPARE_ROW] = spare_row_reg;
  assign port_tag[TAG_SPARE_COL] = spare_col_reg;
  assign port_tag[TAG_CLAIM] = port_claim_reg;
  assign port_tag[TAG_MUX_LSB+:HB_MUX_BITS] = addr_reg[HB_MUX_BITS-1:0];
  assign port_tag[TAG_ROW_LSB+:ROW_BITS] = addr_reg[ROW_BITS+3:HB_MUX_BITS];

  always @* begin
    for (m = 0; m < MEMORIES; m = m + 1) begin
      delay2_select_next[m] = (memory_reg == m[MEM_BITS-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      delay1_valid_reg <= 1'b0;
      delay2_valid_reg <= 1'b0;
      read_valid_reg   <= 1'b0;
    end else begin
      delay1_valid_reg <= port_valid_reg & ~flush;
      delay2_valid_reg <= delay1_valid_reg & ~flush;
      read_valid_reg   <= delay2_valid_reg & ~flush;
    end
  end

  // The select only steers read data, which the read and valid tags qualify,
  // so it follows the memory of the phase.
  always @(posedge clk) begin
    delay2_select_reg <= delay2_select_next;
  end

  always @(posedge clk) begin
    delay1_tag_reg <= port_tag;
    delay2_tag_reg <= delay1_tag_reg;
    read_tag_reg   <= delay2_tag_reg;
    read_data_reg  <= read_data_next;
  end

  // ------------------------------------------------------------- read mux
  // AND-OR on the registered one-hot select. Bits at or above a memory's
  // width are left out of its terms, so they read as zero.
  always @* begin
    read_data_next = {WORD_BITS{1'b0}};
    for (m = 0; m < MEMORIES; m = m + 1) begin
      for (i = 0; i < WORD_BITS; i = i + 1) begin
        if (i < MEM_WIDTH[8*m+:8]) begin
          read_data_next[i] = read_data_next[i] | (delay2_select_reg[m] & s_mem_rdata[m*WORD_BITS+i]);
        end
      end
    end
  end

  // ------------------------------------------------------------- outputs
  assign m_read_valid = read_valid_reg;
  assign m_read_data = read_data_reg;
  assign m_read_read = read_tag_reg[TAG_READ];
  assign m_read_last = read_tag_reg[TAG_LAST];
  assign m_read_array = read_tag_reg[TAG_ARRAY];
  assign m_read_spare_row = read_tag_reg[TAG_SPARE_ROW];
  assign m_read_spare_col = read_tag_reg[TAG_SPARE_COL];
  assign m_read_claim = read_tag_reg[TAG_CLAIM];
  assign m_read_row = read_tag_reg[TAG_ROW_LSB+:ROW_BITS];
  assign m_read_mux = read_tag_reg[TAG_MUX_LSB+:HB_MUX_BITS];
  assign m_read_select = delay2_select_reg;
  assign m_read_expect_even = read_tag_reg[TAG_EXPECT_EVEN];
  assign m_read_expect_odd = read_tag_reg[TAG_EXPECT_ODD];

  assign busy_next = (port_valid_reg | delay1_valid_reg | delay2_valid_reg) & ~flush | transfer;

endmodule

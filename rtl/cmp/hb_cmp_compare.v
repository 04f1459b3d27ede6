// =============================================================================
// hb_cmp_compare.v : expected word, difference and failing-bit count
// =============================================================================

module hb_cmp_compare #(
    parameter integer                  MEMORIES       = 16,
    parameter integer                  SPARE_COLS     = 5,
    parameter integer                  ROW_BITS       = 10,
    parameter integer                  WORD_BITS      = 128,
    parameter integer                  MEM_BITS       = 4,
    parameter integer                  COUNT_BITS     = 3,
    parameter         [MEMORIES*8-1:0] MEM_WIDTH      = {MEMORIES{8'd128}},
    parameter         [MEMORIES*4-1:0] MEM_SPARE_COLS = {MEMORIES{4'd5}}
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  flush,
    // read register stage
    input  wire                  s_read_valid,
    input  wire [ WORD_BITS-1:0] s_read_data,
    input  wire                  s_read_read,
    input  wire                  s_read_last,
    input  wire                  s_read_array,
    input  wire                  s_read_spare_row,
    input  wire                  s_read_spare_col,
    input  wire                  s_read_claim,
    input  wire [  ROW_BITS-1:0] s_read_row,
    input  wire [           3:0] s_read_mux,
    input  wire [  MEM_BITS-1:0] s_read_memory,
    input  wire                  s_read_expect_even,
    input  wire                  s_read_expect_odd,
    // compare register stage
    output wire                  m_word_valid,
    output wire [ WORD_BITS-1:0] m_word_diff,
    output wire [COUNT_BITS-1:0] m_word_count,
    output wire                  m_word_fail,
    output wire                  m_word_last,
    output wire                  m_word_array,
    output wire                  m_word_spare_row,
    output wire                  m_word_spare_col,
    output wire                  m_word_claim,
    output wire [  ROW_BITS-1:0] m_word_row,
    output wire [           3:0] m_word_mux,
    output wire [  MEM_BITS-1:0] m_word_memory,
    output wire                  busy_next
);

  // ------------------------------------------------------------- counting
  // Group counts saturate at the top of COUNT_BITS, which is at least Sc+1,
  // so the saturating sum still gives min(n, Sc+1) exactly.
  localparam integer GROUP_BITS = 8;
  localparam integer GROUPS = (WORD_BITS + GROUP_BITS - 1) / GROUP_BITS;
  localparam integer SUM_BITS = COUNT_BITS + 1;
  localparam integer GROUP_SUM_BITS = 4;
  localparam [COUNT_BITS-1:0] COUNT_CAP = {COUNT_BITS{1'b1}};
  localparam integer LIMIT_VALUE = SPARE_COLS + 1;
  localparam [COUNT_BITS-1:0] COUNT_LIMIT = LIMIT_VALUE[COUNT_BITS-1:0];
  localparam integer CAP_VALUE = (1 << COUNT_BITS) - 1;
  localparam [GROUP_SUM_BITS-1:0] GROUP_CAP = CAP_VALUE[GROUP_SUM_BITS-1:0];

  integer                         m;
  integer                         i;
  integer                         g;
  integer                         step;

  reg     [         MEMORIES-1:0] memory_select;
  reg     [        WORD_BITS-1:0] width_mask;
  reg     [        WORD_BITS-1:0] spare_mask;
  reg     [        WORD_BITS-1:0] diff_next;
  reg     [   GROUP_SUM_BITS-1:0] group_sum;
  reg     [GROUPS*COUNT_BITS-1:0] group_count_next;
  reg     [GROUPS*COUNT_BITS-1:0] tree;
  reg     [         SUM_BITS-1:0] tree_sum;
  wire    [       COUNT_BITS-1:0] count;

  reg                             word_valid_reg;
  reg     [        WORD_BITS-1:0] word_diff_reg;
  reg     [GROUPS*COUNT_BITS-1:0] group_count_reg;
  reg                             word_last_reg;
  reg                             word_array_reg;
  reg                             word_spare_row_reg;
  reg                             word_spare_col_reg;
  reg                             word_claim_reg;
  reg     [         ROW_BITS-1:0] word_row_reg;
  reg     [                  3:0] word_mux_reg;
  reg     [         MEM_BITS-1:0] word_memory_reg;

  // ------------------------------------------------------------- difference
  always @* begin
    for (m = 0; m < MEMORIES; m = m + 1) begin
      memory_select[m] = (s_read_memory == m[MEM_BITS-1:0]);
    end

    width_mask = {WORD_BITS{1'b0}};
    spare_mask = {WORD_BITS{1'b0}};
    for (m = 0; m < MEMORIES; m = m + 1) begin
      for (i = 0; i < WORD_BITS; i = i + 1) begin
        if (i < MEM_WIDTH[8*m+:8]) begin
          width_mask[i] = width_mask[i] | memory_select[m];
        end
        if (i < MEM_SPARE_COLS[4*m+:4]) begin
          spare_mask[i] = spare_mask[i] | memory_select[m];
        end
      end
    end

    for (i = 0; i < WORD_BITS; i = i + 1) begin
      diff_next[i] = (s_read_data[i] ^ (i % 2 == 1 ? s_read_expect_odd : s_read_expect_even)) &
          (s_read_spare_col ? spare_mask[i] : width_mask[i]) & s_read_read;
    end

    for (g = 0; g < GROUPS; g = g + 1) begin
      group_sum = {GROUP_SUM_BITS{1'b0}};
      for (i = g * GROUP_BITS; i < (g + 1) * GROUP_BITS; i = i + 1) begin
        if (i < WORD_BITS) begin
          group_sum = group_sum + {{(GROUP_SUM_BITS - 1) {1'b0}}, diff_next[i]};
        end
      end
      group_count_next[g*COUNT_BITS+:COUNT_BITS] = (group_sum > GROUP_CAP) ?
          COUNT_CAP : group_sum[COUNT_BITS-1:0];
    end
  end

  // ------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid_reg <= 1'b0;
    end else begin
      word_valid_reg <= s_read_valid & ~flush;
    end
  end

  always @(posedge clk) begin
    word_diff_reg      <= diff_next;
    word_last_reg      <= s_read_last;
    word_array_reg     <= s_read_array;
    word_spare_row_reg <= s_read_spare_row;
    word_spare_col_reg <= s_read_spare_col;
    word_claim_reg     <= s_read_claim;
    word_row_reg       <= s_read_row;
    word_mux_reg       <= s_read_mux;
    word_memory_reg    <= s_read_memory;
  end

  always @(posedge clk) begin
    group_count_reg <= group_count_next;
  end

  // ------------------------------------------------------------- count tree
  always @* begin
    tree = group_count_reg;
    for (step = 1; step < GROUPS; step = step * 2) begin
      for (g = 0; g + step < GROUPS; g = g + 2 * step) begin
        tree_sum = {1'b0, tree[g*COUNT_BITS+:COUNT_BITS]} +
            {1'b0, tree[(g+step)*COUNT_BITS+:COUNT_BITS]};
        tree[g*COUNT_BITS+:COUNT_BITS] = (tree_sum > {1'b0, COUNT_CAP}) ?
            COUNT_CAP : tree_sum[COUNT_BITS-1:0];
      end
    end
  end

  generate
    if (LIMIT_VALUE < CAP_VALUE) begin : g_clamp
      assign count = (tree[COUNT_BITS-1:0] > COUNT_LIMIT) ? COUNT_LIMIT : tree[COUNT_BITS-1:0];
    end else begin : g_saturated
      assign count = tree[COUNT_BITS-1:0];
    end
  endgenerate

  // ------------------------------------------------------------- outputs
  assign m_word_valid     = word_valid_reg;
  assign m_word_diff      = word_diff_reg;
  assign m_word_count     = count;
  assign m_word_fail      = |word_diff_reg;
  assign m_word_last      = word_last_reg;
  assign m_word_array     = word_array_reg;
  assign m_word_spare_row = word_spare_row_reg;
  assign m_word_spare_col = word_spare_col_reg;
  assign m_word_claim     = word_claim_reg;
  assign m_word_row       = word_row_reg;
  assign m_word_mux       = word_mux_reg;
  assign m_word_memory    = word_memory_reg;

  assign busy_next        = s_read_valid & ~flush;

endmodule

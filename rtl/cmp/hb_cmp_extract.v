// =============================================================================
// hb_cmp_extract.v : failing-bit extraction, two positions per cycle
// =============================================================================

module hb_cmp_extract #(
    parameter integer                  SPARE_COLS     = 5,
    parameter integer                  SLOTS          = 10,
    parameter integer                  MEMORIES       = 16,
    parameter integer                  ROW_BITS       = 10,
    parameter integer                  COL_BITS       = 10,
    parameter integer                  KEEP           = 5,
    parameter integer                  INDEX_BITS     = 4,
    parameter integer                  COUNT_BITS     = 3,
    parameter integer                  POS_BITS       = 7,
    parameter         [MEMORIES*4-1:0] MEM_MUX_LOG2   = {MEMORIES{4'd1}},
    parameter         [MEMORIES*8-1:0] MEM_WIDTH      = {MEMORIES{8'd128}},
    parameter         [  MEMORIES-1:0] MEM_INTERLEAVE = {MEMORIES{1'b1}}
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    // words from the skid buffer
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [         KEEP*8-1:0] s_bytes,
    input  wire [KEEP*INDEX_BITS-1:0] s_groups,
    input  wire                       s_over,
    input  wire [       ROW_BITS-1:0] s_row,
    input  wire [                3:0] s_mux,
    input  wire                       s_last,
    // memory and phase of every word in flight
    input  wire [       MEMORIES-1:0] phase_select,
    input  wire                       phase_log,
    // covered rows
    input  wire [ SLOTS*ROW_BITS-1:0] cov_row,
    input  wire [          SLOTS-1:0] cov_valid,
    // two positions per step
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire                       m_finish,
    output wire [     COUNT_BITS-1:0] m_pair,
    output wire                       m_log,
    output wire                       m_last,
    output wire [     COUNT_BITS-1:0] m_count,
    output wire [       ROW_BITS-1:0] m_row,
    output wire [       POS_BITS-1:0] m_first,
    output wire [       POS_BITS-1:0] m_second,
    output wire [       COL_BITS-1:0] m_base,
    output wire [                2:0] m_shift,
    output wire                       busy_next
);

  // ------------------------------------------------------------- geometry
  localparam integer GROUP_BITS = 8;
  localparam integer GROUP_INDEX = 3;
  localparam integer PACK_BITS = KEEP * GROUP_BITS;
  localparam integer PRODUCT_BITS = COL_BITS + 12;
  localparam [COUNT_BITS-1:0] PAIR_STEP = 1;
  localparam [COUNT_BITS-1:0] COUNT_PAIR = 2;
  localparam [COUNT_BITS-1:0] COUNT_SPARE = SPARE_COLS[COUNT_BITS-1:0];
  localparam integer SUM_BITS = COUNT_BITS + 1;
  localparam [COUNT_BITS-1:0] COUNT_CAP = {COUNT_BITS{1'b1}};
  localparam integer LIMIT_VALUE = SPARE_COLS + 1;
  localparam [COUNT_BITS-1:0] COUNT_LIMIT = LIMIT_VALUE[COUNT_BITS-1:0];
  localparam integer CAP_VALUE = (1 << COUNT_BITS) - 1;

  integer                       g;
  integer                       i;
  integer                       k;
  integer                       m;
  integer                       step;
  reg     [       POS_BITS-1:0] position_low;
  reg     [       POS_BITS-1:0] position_high;

  // ------------------------------------------------------------- registers
  reg                           x_valid_reg;
  reg                           x_valid_next;
  reg     [      PACK_BITS-1:0] x_bits_reg;
  reg     [      PACK_BITS-1:0] x_bits_next;
  reg     [KEEP*INDEX_BITS-1:0] x_groups_reg;
  reg     [     COUNT_BITS-1:0] x_count_reg;
  reg                           x_over_reg;
  wire    [     COUNT_BITS-1:0] x_count;
  reg     [     COUNT_BITS-1:0] x_pair_reg;
  reg     [     COUNT_BITS-1:0] x_pair_next;
  reg     [       ROW_BITS-1:0] x_row_reg;
  reg     [                3:0] x_mux_reg;
  reg                           x_last_reg;

  // ------------------------------------------------------------- count
  // The bytes are counted in the first extraction cycle of a word, before any
  // is cleared, and the count is kept for its later steps. Counting there
  // rather than on the way in keeps the tree off the compare path. The tree
  // is carry-save and reduces its bits three numbers to two per layer. A
  // number is COUNT_BITS wide with a sticky overflow bit on top, which
  // collects every carry out of the top position, so the tree gives
  // min(n, Sc+1) after one final add and clamp. A word with more failing
  // bytes than were kept has more than Sc failing bits.
  function integer layer_size(input integer inputs, input integer layer);
    integer size;
    integer l;
    begin
      size = inputs;
      for (l = 0; l < layer; l = l + 1) begin
        size = 2 * (size / 3) + (size % 3);
      end
      layer_size = size;
    end
  endfunction

  function integer layer_base(input integer inputs, input integer layer);
    integer base_sum;
    integer l;
    begin
      base_sum = 0;
      for (l = 0; l < layer; l = l + 1) begin
        base_sum = base_sum + layer_size(inputs, l);
      end
      layer_base = base_sum;
    end
  endfunction

  function integer layer_total(input integer inputs);
    integer layers;
    integer l;
    begin
      layers = 0;
      for (l = 0; l < 64; l = l + 1) begin
        if (layer_size(inputs, l) > 2) begin
          layers = l + 1;
        end
      end
      layer_total = layers;
    end
  endfunction

  localparam integer NUMBER_BITS = COUNT_BITS + 1;
  localparam integer LAYERS = layer_total(PACK_BITS);
  localparam integer NUMBERS = layer_base(PACK_BITS, LAYERS + 1);
  localparam integer LAST_BASE = layer_base(PACK_BITS, LAYERS);
  localparam integer LAST_SIZE = layer_size(PACK_BITS, LAYERS);

  wire [NUMBERS*NUMBER_BITS-1:0] numbers;
  wire [        NUMBER_BITS-1:0] number_a;
  wire [        NUMBER_BITS-1:0] number_b;
  wire [           SUM_BITS-1:0] total;
  wire                           over;
  wire [         COUNT_BITS-1:0] count;

  genvar layer;
  genvar n;
  generate
    for (n = 0; n < PACK_BITS; n = n + 1) begin : g_bit
      assign numbers[n*NUMBER_BITS+:NUMBER_BITS] = {{(NUMBER_BITS - 1) {1'b0}}, x_bits_reg[n]};
    end

    for (layer = 1; layer <= LAYERS; layer = layer + 1) begin : g_layer
      localparam integer FROM = layer_base(PACK_BITS, layer - 1);
      localparam integer TO = layer_base(PACK_BITS, layer);
      localparam integer TRIPLES = layer_size(PACK_BITS, layer - 1) / 3;
      localparam integer REST = layer_size(PACK_BITS, layer - 1) % 3;

      for (n = 0; n < TRIPLES; n = n + 1) begin : g_triple
        wire [NUMBER_BITS-1:0] a = numbers[(FROM+3*n)*NUMBER_BITS+:NUMBER_BITS];
        wire [NUMBER_BITS-1:0] b = numbers[(FROM+3*n+1)*NUMBER_BITS+:NUMBER_BITS];
        wire [NUMBER_BITS-1:0] c = numbers[(FROM+3*n+2)*NUMBER_BITS+:NUMBER_BITS];
        wire [ COUNT_BITS-1:0] carry = (a[COUNT_BITS-1:0] & b[COUNT_BITS-1:0]) |
            (a[COUNT_BITS-1:0] & c[COUNT_BITS-1:0]) | (b[COUNT_BITS-1:0] & c[COUNT_BITS-1:0]);

        assign numbers[(TO+2*n)*NUMBER_BITS+:NUMBER_BITS] = {
          a[COUNT_BITS] | b[COUNT_BITS] | c[COUNT_BITS],
          a[COUNT_BITS-1:0] ^ b[COUNT_BITS-1:0] ^ c[COUNT_BITS-1:0]
        };
        assign numbers[(TO+2*n+1)*NUMBER_BITS+:NUMBER_BITS] = {carry, 1'b0};
      end

      for (n = 0; n < REST; n = n + 1) begin : g_rest
        assign numbers[(TO+2*TRIPLES+n)*NUMBER_BITS+:NUMBER_BITS] =
            numbers[(FROM+3*TRIPLES+n)*NUMBER_BITS+:NUMBER_BITS];
      end
    end

    if (LAST_SIZE > 1) begin : g_pair
      assign number_b = numbers[(LAST_BASE+1)*NUMBER_BITS+:NUMBER_BITS];
    end else begin : g_single
      assign number_b = {NUMBER_BITS{1'b0}};
    end
  endgenerate

  assign number_a = numbers[LAST_BASE*NUMBER_BITS+:NUMBER_BITS];
  assign total = {1'b0, number_a[COUNT_BITS-1:0]} + {1'b0, number_b[COUNT_BITS-1:0]};
  assign over = x_over_reg | number_a[COUNT_BITS] | number_b[COUNT_BITS] | total[COUNT_BITS];

  generate
    if (LIMIT_VALUE < CAP_VALUE) begin : g_clamp
      assign count = (over || (total[COUNT_BITS-1:0] > COUNT_LIMIT)) ? COUNT_LIMIT :
          total[COUNT_BITS-1:0];
    end else begin : g_saturated
      assign count = over ? COUNT_CAP : total[COUNT_BITS-1:0];
    end
  endgenerate

  assign x_count = (x_pair_reg == {COUNT_BITS{1'b0}}) ? count : x_count_reg;

  // ------------------------------------------------------------- lowest two
  reg [       PACK_BITS-1:0] first;
  reg [       PACK_BITS-1:0] second;
  reg [       PACK_BITS-1:0] clear;
  reg [            KEEP-1:0] group_any;
  reg [            KEEP-1:0] group_multi;
  reg [            KEEP-1:0] prefix_one;
  reg [            KEEP-1:0] prefix_two;
  reg [            KEEP-1:0] below_one;
  reg [            KEEP-1:0] below_two;
  reg [KEEP*GROUP_INDEX-1:0] lowest;
  reg [KEEP*GROUP_INDEX-1:0] next_lowest;
  reg                        seen_one;
  reg                        seen_two;
  reg [        POS_BITS-1:0] position_first;
  reg [        POS_BITS-1:0] position_second;

  // A kept byte holds bits 8b to 8b+7 of the word, where b is its byte index.
  function [POS_BITS-1:0] position(input [INDEX_BITS-1:0] index, input [GROUP_INDEX-1:0] bit_index);
    // verilator lint_off UNUSEDSIGNAL
    // A word of one byte has no byte index bit in its positions.
    reg [INDEX_BITS+GROUP_INDEX-1:0] wide;
    // verilator lint_on UNUSEDSIGNAL
    begin
      wide = {index, bit_index};
      position = wide[POS_BITS-1:0];
    end
  endfunction

  always @* begin
    // lowest two set bits per byte
    for (g = 0; g < KEEP; g = g + 1) begin
      seen_one = 1'b0;
      seen_two = 1'b0;
      lowest[g*GROUP_INDEX+:GROUP_INDEX] = {GROUP_INDEX{1'b0}};
      next_lowest[g*GROUP_INDEX+:GROUP_INDEX] = {GROUP_INDEX{1'b0}};
      for (i = 0; i < GROUP_BITS; i = i + 1) begin
        first[g*GROUP_BITS+i]  = x_bits_reg[g*GROUP_BITS+i] & ~seen_one;
        second[g*GROUP_BITS+i] = x_bits_reg[g*GROUP_BITS+i] & seen_one & ~seen_two;
        if (first[g*GROUP_BITS+i]) begin
          lowest[g*GROUP_INDEX+:GROUP_INDEX] = lowest[g*GROUP_INDEX+:GROUP_INDEX] |
              i[GROUP_INDEX-1:0];
        end
        if (second[g*GROUP_BITS+i]) begin
          next_lowest[g*GROUP_INDEX+:GROUP_INDEX] = next_lowest[g*GROUP_INDEX+:GROUP_INDEX] |
              i[GROUP_INDEX-1:0];
        end
        seen_two = seen_two | (seen_one & x_bits_reg[g*GROUP_BITS+i]);
        seen_one = seen_one | x_bits_reg[g*GROUP_BITS+i];
      end
      group_any[g]   = seen_one;
      group_multi[g] = seen_two;
    end

    // byte prefix, saturating at two
    prefix_one = group_any;
    prefix_two = group_multi;
    for (step = 1; step < KEEP; step = step * 2) begin
      for (g = KEEP - 1; g >= step; g = g - 1) begin
        prefix_two[g] = prefix_two[g] | prefix_two[g-step] | (prefix_one[g] & prefix_one[g-step]);
        prefix_one[g] = prefix_one[g] | prefix_one[g-step];
      end
    end
    below_one[0] = 1'b0;
    below_two[0] = 1'b0;
    for (g = 1; g < KEEP; g = g + 1) begin
      below_one[g] = prefix_one[g-1];
      below_two[g] = prefix_two[g-1];
    end

    // positions and bits to clear
    position_first  = {POS_BITS{1'b0}};
    position_second = {POS_BITS{1'b0}};
    for (g = 0; g < KEEP; g = g + 1) begin
      position_low =
          position(x_groups_reg[g*INDEX_BITS+:INDEX_BITS], lowest[g*GROUP_INDEX+:GROUP_INDEX]);
      position_high =
          position(x_groups_reg[g*INDEX_BITS+:INDEX_BITS], next_lowest[g*GROUP_INDEX+:GROUP_INDEX]);
      if (!below_one[g]) begin
        clear[g*GROUP_BITS+:GROUP_BITS] = first[g*GROUP_BITS+:GROUP_BITS] |
            second[g*GROUP_BITS+:GROUP_BITS];
        if (group_any[g]) begin
          position_first = position_first | position_low;
        end
        if (group_multi[g]) begin
          position_second = position_second | position_high;
        end
      end else if (!below_two[g]) begin
        clear[g*GROUP_BITS+:GROUP_BITS] = first[g*GROUP_BITS+:GROUP_BITS];
        if (group_any[g]) begin
          position_second = position_second | position_low;
        end
      end else begin
        clear[g*GROUP_BITS+:GROUP_BITS] = {GROUP_BITS{1'b0}};
      end
    end
  end

  // ------------------------------------------------------------- covered row
  reg covered;

  always @* begin
    covered = 1'b0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      covered = covered | (cov_valid[k] & (cov_row[k*ROW_BITS+:ROW_BITS] == x_row_reg));
    end
    covered = covered & ~phase_log;
  end

  // ------------------------------------------------------------- column base
  // The base is s*W without interleave and s with it, where the position is
  // shifted left by log2 CM before the add. Each memory's s*W is a shift-add
  // over the set bits of its constant W, and memories of one width share it.
  reg [PRODUCT_BITS-1:0] product;
  reg [PRODUCT_BITS-1:0] product_memory;
  reg [             2:0] shift;
  reg [    COL_BITS-1:0] base;

  always @* begin
    product = {PRODUCT_BITS{1'b0}};
    shift   = 3'd0;
    for (m = 0; m < MEMORIES; m = m + 1) begin
      product_memory = {PRODUCT_BITS{1'b0}};
      if (MEM_INTERLEAVE[m]) begin
        product_memory[3:0] = x_mux_reg;
        shift = shift | (MEM_MUX_LOG2[4*m+:3] & {3{phase_select[m]}});
      end else begin
        for (k = 0; k < 8; k = k + 1) begin
          if (MEM_WIDTH[8*m+k]) begin
            product_memory = product_memory + ({{(PRODUCT_BITS - 4) {1'b0}}, x_mux_reg} << k);
          end
        end
      end
      product = product | (product_memory & {PRODUCT_BITS{phase_select[m]}});
    end
    base = product[COL_BITS-1:0];
  end

  // ------------------------------------------------------------- control
  // A word is finished in one cycle when it has at most two failing bits,
  // more than Sc of them, is a log word or has a covered row. The last word
  // of a phase is never dropped, so its marker reaches the collector.
  // Positions leave in pairs, so a word has given 2 * pair_after of them
  // once this step is done.
  wire [COUNT_BITS-1:0] pair_after = x_pair_reg + PAIR_STEP;
  wire one_cycle = phase_log | covered | (x_count <= COUNT_PAIR) | (x_count > COUNT_SPARE);
  wire finishing = one_cycle | ({pair_after, 1'b0} >= {1'b0, x_count});
  wire drop = x_valid_reg & covered & ~x_last_reg;
  wire advance = x_valid_reg & ~drop & m_ready;
  wire done = drop | (advance & finishing);
  wire load = s_valid & s_ready;

  assign s_ready = ~x_valid_reg | done;

  always @* begin
    x_valid_next = x_valid_reg;
    x_bits_next  = x_bits_reg;
    x_pair_next  = x_pair_reg;
    if (load) begin
      x_valid_next = 1'b1;
      x_bits_next  = s_bytes;
      x_pair_next  = {COUNT_BITS{1'b0}};
    end else if (done) begin
      x_valid_next = 1'b0;
    end else if (advance) begin
      x_bits_next = x_bits_reg & ~clear;
      x_pair_next = pair_after;
    end
    if (flush) begin
      x_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      x_valid_reg <= 1'b0;
    end else begin
      x_valid_reg <= x_valid_next;
    end
  end

  always @(posedge clk) begin
    x_bits_reg  <= x_bits_next;
    x_pair_reg  <= x_pair_next;
    x_count_reg <= x_count;
    if (load) begin
      x_groups_reg <= s_groups;
      x_over_reg   <= s_over;
      x_row_reg    <= s_row;
      x_mux_reg    <= s_mux;
      x_last_reg   <= s_last;
    end
  end

  // ------------------------------------------------------------- outputs
  assign m_valid   = x_valid_reg & ~drop;
  assign m_finish  = finishing;
  assign m_pair    = x_pair_reg;
  assign m_log     = phase_log;
  assign m_last    = x_last_reg;
  assign m_count   = covered ? {COUNT_BITS{1'b0}} : x_count;
  assign m_row     = x_row_reg;
  assign m_first   = position_first;
  assign m_second  = position_second;
  assign m_base    = base;
  assign m_shift   = shift;

  assign busy_next = x_valid_next;

endmodule

// =============================================================================
// hb_cmp_compare.v : masked difference packed into failing bytes
// =============================================================================

module hb_cmp_compare #(
    parameter integer                  SPARE_COLS     = 5,
    parameter integer                  MEMORIES       = 16,
    parameter integer                  WORD_BITS      = 128,
    parameter integer                  KEEP           = 5,
    parameter integer                  INDEX_BITS     = 4,
    parameter         [MEMORIES*8-1:0] MEM_WIDTH      = {MEMORIES{8'd128}},
    parameter         [MEMORIES*4-1:0] MEM_SPARE_COLS = {MEMORIES{4'd5}}
) (
    // read register stage
    input  wire [      WORD_BITS-1:0] s_read_data,
    input  wire                       s_read_read,
    input  wire                       s_read_spare_col,
    input  wire [       MEMORIES-1:0] s_read_select,
    input  wire                       s_read_expect_even,
    input  wire                       s_read_expect_odd,
    // difference
    output wire                       m_word_fail,
    output wire [     SPARE_COLS-1:0] m_spare_fail,
    // packed difference
    output wire [         KEEP*8-1:0] m_pack_bytes,
    output wire [KEEP*INDEX_BITS-1:0] m_pack_groups,
    output wire                       m_pack_over
);

  localparam integer GROUPS = (WORD_BITS + 7) / 8;
  localparam integer PAD_BITS = GROUPS * 8;

  integer                 m;
  integer                 i;
  integer                 g;
  integer                 s;

  reg     [WORD_BITS-1:0] width_mask;
  reg     [WORD_BITS-1:0] spare_mask;
  reg     [WORD_BITS-1:0] bit_mask;
  reg     [ PAD_BITS-1:0] diff;
  reg     [   GROUPS-1:0] group_any;

  // ------------------------------------------------------------- masks
  always @* begin
    width_mask = {WORD_BITS{1'b0}};
    spare_mask = {WORD_BITS{1'b0}};
    for (m = 0; m < MEMORIES; m = m + 1) begin
      for (i = 0; i < WORD_BITS; i = i + 1) begin
        if (i < MEM_WIDTH[8*m+:8]) begin
          width_mask[i] = width_mask[i] | s_read_select[m];
        end
        if (i < MEM_SPARE_COLS[4*m+:4]) begin
          spare_mask[i] = spare_mask[i] | s_read_select[m];
        end
      end
    end
  end

  // ------------------------------------------------------------- difference
  always @* begin
    bit_mask = s_read_spare_col ? spare_mask : width_mask;
    diff     = {PAD_BITS{1'b0}};
    for (i = 0; i < WORD_BITS; i = i + 1) begin
      diff[i] = (s_read_data[i] ^ (i % 2 == 1 ? s_read_expect_odd : s_read_expect_even)) &
          bit_mask[i] & s_read_read;
    end
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_any[g] = |diff[g*8+:8];
    end
  end

  // ------------------------------------------------------------- packing
  // A word with at most KEEP failing bits has them in at most KEEP bytes, so
  // the first KEEP failing bytes and their byte indices carry every position
  // extraction needs. The count of failing bytes below a byte is kept as a
  // thermometer code (above[s] is set past s of them), so the running count
  // costs one AND-OR per byte and rank.
  reg [             KEEP:0] above;
  reg [             KEEP:0] above_next;
  reg [             KEEP:0] reached;
  reg [    GROUPS*KEEP-1:0] pick;
  reg [         KEEP*8-1:0] bytes;
  reg [KEEP*INDEX_BITS-1:0] groups;

  always @* begin
    above = {(KEEP + 1) {1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      reached = {above[KEEP-1:0], 1'b1};
      for (s = 0; s < KEEP; s = s + 1) begin
        pick[g*KEEP+s] = group_any[g] & reached[s] & ~above[s];
      end
      above_next[0] = above[0] | group_any[g];
      for (s = 1; s <= KEEP; s = s + 1) begin
        above_next[s] = above[s] | (above[s-1] & group_any[g]);
      end
      above = above_next;
    end

    bytes  = {(KEEP * 8) {1'b0}};
    groups = {(KEEP * INDEX_BITS) {1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (s = 0; s < KEEP; s = s + 1) begin
        if (pick[g*KEEP+s]) begin
          bytes[s*8+:8] = bytes[s*8+:8] | diff[g*8+:8];
          groups[s*INDEX_BITS+:INDEX_BITS] = groups[s*INDEX_BITS+:INDEX_BITS] | g[INDEX_BITS-1:0];
        end
      end
    end
  end

  assign m_word_fail   = |group_any;
  assign m_spare_fail  = diff[SPARE_COLS-1:0];
  assign m_pack_bytes  = bytes;
  assign m_pack_groups = groups;
  assign m_pack_over   = above[KEEP];

endmodule

// =============================================================================
// hb_cmp_compare.v : expected word and masked difference
// =============================================================================

module hb_cmp_compare #(
    parameter integer                  MEMORIES       = 16,
    parameter integer                  WORD_BITS      = 128,
    parameter integer                  MEM_BITS       = 4,
    parameter         [MEMORIES*8-1:0] MEM_WIDTH      = {MEMORIES{8'd128}},
    parameter         [MEMORIES*4-1:0] MEM_SPARE_COLS = {MEMORIES{4'd5}}
) (
    // read register stage
    input  wire [WORD_BITS-1:0] s_read_data,
    input  wire                 s_read_read,
    input  wire                 s_read_spare_col,
    input  wire [ MEM_BITS-1:0] s_read_memory,
    input  wire                 s_read_expect_even,
    input  wire                 s_read_expect_odd,
    // difference
    output wire [WORD_BITS-1:0] m_word_diff,
    output wire                 m_word_fail
);

  integer                 m;
  integer                 i;

  reg     [ MEMORIES-1:0] memory_select;
  reg     [WORD_BITS-1:0] width_mask;
  reg     [WORD_BITS-1:0] spare_mask;
  reg     [WORD_BITS-1:0] diff;

  // ------------------------------------------------------------- masks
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
  end

  // ------------------------------------------------------------- difference
  always @* begin
    for (i = 0; i < WORD_BITS; i = i + 1) begin
      diff[i] = (s_read_data[i] ^ (i % 2 == 1 ? s_read_expect_odd : s_read_expect_even)) &
          (s_read_spare_col ? spare_mask[i] : width_mask[i]) & s_read_read;
    end
  end

  assign m_word_diff = diff;
  assign m_word_fail = |diff;

endmodule

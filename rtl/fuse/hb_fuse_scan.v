// =============================================================================
// hb_fuse_scan.v : fuse directory and data area scan
// =============================================================================

module hb_fuse_scan #(
    parameter integer FUSE_BITS   = 4096,
    parameter integer FUSE_BLOCKS = 4,
    parameter integer POS_BITS    = 13
) (
    input wire clk,
    input wire rst_n,

    // words in ascending address order
    input wire                         clear,
    input wire                         publish,
    input wire                         word_valid,
    input wire [$clog2(FUSE_BITS)-6:0] word_index,
    input wire [                 31:0] word,

    // results, published ones held until the next publish
    output wire [                                              3:0] headers_used,
    output wire                                                     free_found,
    output wire [((FUSE_BLOCKS > 1) ? $clog2(FUSE_BLOCKS) : 1)-1:0] free_header,
    output wire [                                     POS_BITS-1:0] data_start,

    // fields of the word at the input
    output wire                word_valid_header,
    output wire                word_committed,
    output wire [POS_BITS-1:0] word_offset,
    output wire [POS_BITS-1:0] word_length,
    output wire [POS_BITS-1:0] word_end
);

  localparam integer WORD_BITS = $clog2(FUSE_BITS) - 5;
  localparam integer HEADER_BITS = (FUSE_BLOCKS > 1) ? $clog2(FUSE_BLOCKS) : 1;
  localparam integer DATA_FIRST_INT = 32 * FUSE_BLOCKS;
  localparam [POS_BITS-1:0] DATA_FIRST = DATA_FIRST_INT[POS_BITS-1:0];
  localparam [WORD_BITS-1:0] HEADER_WORDS = FUSE_BLOCKS[WORD_BITS-1:0];
  localparam [POS_BITS-1:0] POS_ONE = 1;

  wire                unused;
  wire                valid;
  wire                committed;
  wire [POS_BITS-1:0] offset;
  wire [POS_BITS-1:0] length;
  wire [POS_BITS-1:0] block_end;

  hb_fuse_header #(
      .FUSE_BITS  (FUSE_BITS),
      .FUSE_BLOCKS(FUSE_BLOCKS),
      .POS_BITS   (POS_BITS)
  ) u_header (
      .word     (word),
      .unused   (unused),
      .valid    (valid),
      .committed(committed),
      .offset   (offset),
      .length   (length),
      .block_end(block_end)
  );

  // ------------------------------------------------------ highest set bit
  reg [4:0] top_bit;
  integer i;

  always @* begin
    top_bit = 5'd0;
    for (i = 0; i < 32; i = i + 1) begin
      if (word[i]) top_bit = i[4:0];
    end
  end

  // ------------------------------------------------------------ data start
  // Data words come after the header words, so one running maximum covers
  // both the block ends and the highest programmed bit.
  wire is_header = (word_index < HEADER_WORDS);
  wire [POS_BITS-1:0] data_top = {{(POS_BITS - WORD_BITS - 5) {1'b0}}, word_index, top_bit} +
                                 POS_ONE;
  wire candidate_valid = is_header ? valid : !unused;
  wire [POS_BITS-1:0] candidate = is_header ? block_end : data_top;

  reg [3:0] used_reg;
  reg found_reg;
  reg [HEADER_BITS-1:0] free_reg;
  reg [POS_BITS-1:0] start_reg;

  reg [3:0] published_used_reg;
  reg [POS_BITS-1:0] published_start_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      used_reg  <= 4'd0;
      found_reg <= 1'b0;
      start_reg <= DATA_FIRST;
    end else if (word_valid) begin
      if (is_header && !unused) begin
        used_reg <= used_reg + 4'd1;
      end
      if (is_header && unused && !found_reg) begin
        found_reg <= 1'b1;
      end
      if (candidate_valid && candidate > start_reg) begin
        start_reg <= candidate;
      end
    end
  end

  // free header, valid with found_reg
  always @(posedge clk) begin
    if (word_valid && is_header && unused && !found_reg) begin
      free_reg <= word_index[HEADER_BITS-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      published_used_reg  <= 4'd0;
      published_start_reg <= {POS_BITS{1'b0}};
    end else if (publish) begin
      published_used_reg  <= used_reg;
      published_start_reg <= start_reg;
    end
  end

  assign headers_used      = published_used_reg;
  assign free_found        = found_reg;
  assign free_header       = free_reg;
  assign data_start        = published_start_reg;
  assign word_valid_header = valid;
  assign word_committed    = committed;
  assign word_offset       = offset;
  assign word_length       = length;
  assign word_end          = block_end;

endmodule

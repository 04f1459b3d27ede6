// =============================================================================
// hb_fuse_header.v : fuse header field check
// =============================================================================

module hb_fuse_header #(
    parameter integer FUSE_BITS   = 4096,
    parameter integer FUSE_BLOCKS = 4,
    parameter integer POS_BITS    = 13
) (
    input  wire [        31:0] word,
    output wire                unused,
    output wire                valid,
    output wire                committed,
    output wire [POS_BITS-1:0] offset,
    output wire [POS_BITS-1:0] length,
    output wire [POS_BITS-1:0] block_end
);

  // verilator lint_off UNUSEDPARAM
  // Shared codes, only the header fields are used here.
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DATA_FIRST_INT = 32 * FUSE_BLOCKS;
  localparam [POS_BITS-1:0] DATA_FIRST = DATA_FIRST_INT[POS_BITS-1:0];
  localparam [POS_BITS-1:0] ARRAY_END = FUSE_BITS[POS_BITS-1:0];
  localparam integer BERGER_BITS = HDR_COMMIT - 2 - HDR_BERGER_LSB;

  wire [4:0] zeros;

  hb_fuse_berger u_berger (
      .fields(word[HDR_BERGER_LSB-1:0]),
      .zeros (zeros)
  );

  assign offset = {{(POS_BITS - HB_HDR_FIELD) {1'b0}}, word[HDR_OFFSET_LSB+:HB_HDR_FIELD]};
  assign length = {{(POS_BITS - HB_HDR_FIELD) {1'b0}}, word[HDR_LENGTH_LSB+:HB_HDR_FIELD]};
  assign block_end = offset + length;
  assign unused = (word == 32'd0);
  assign committed = word[HDR_COMMIT];
  assign valid     = (word[HDR_BERGER_LSB+:BERGER_BITS] == zeros) &&
                     (word[HDR_COMMIT-1:HDR_BERGER_LSB+BERGER_BITS] == 2'b00) &&
                     (offset >= DATA_FIRST) && (block_end <= ARRAY_END);

endmodule

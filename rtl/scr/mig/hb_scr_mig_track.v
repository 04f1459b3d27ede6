// =============================================================================
// hb_scr_mig_track.v : read result tracking and spare test compare
// =============================================================================

module hb_scr_mig_track #(
    parameter integer SPARE_COLS = 5,
    parameter integer WORD_BITS  = 128
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire test_start,

    // read taken and its purpose
    input wire       read_taken,
    input wire       read_entry,
    input wire       read_pattern,
    input wire       read_cross,
    input wire       read_bit,
    input wire       read_ecc,
    input wire       read_capture,
    input wire [2:0] read_argument,
    input wire       read_epoch,
    input wire       main_epoch,

    // expected test data
    input wire [SPARE_COLS-1:0] col_used,
    input wire [ WORD_BITS-1:0] entry_mask,
    input wire [ WORD_BITS-1:0] width_mask,

    // read results
    input wire                 raw_valid,
    input wire [          2:0] raw_tag,
    input wire [WORD_BITS-1:0] raw_word,
    input wire                 ecc_valid,
    input wire [          2:0] ecc_tag,

    output wire main_capture,
    output wire capture_entry,
    output wire capture_slot,
    output wire capture_epoch,
    output wire ecc_hit,
    output wire lines_empty,
    output wire test_fail
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_scr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // ---------------------------------------------------------------- read kinds
  localparam [2:0] KIND_NONE = 3'd0;
  localparam [2:0] KIND_PATTERN = 3'd1;
  localparam [2:0] KIND_CROSS = 3'd2;
  localparam [2:0] KIND_BIT = 3'd3;
  localparam [2:0] KIND_CAPTURE = 3'd4;
  localparam [2:0] KIND_ENTRY = 3'd5;
  localparam [2:0] KIND_ECC = 3'd6;

  // kind, argument, epoch
  localparam integer DESC_BITS = 7;
  localparam integer RAW_STAGES = 3;
  localparam integer ECC_STAGES = 3;

  function [WORD_BITS-1:0] pattern;
    input [1:0] kind;
    input parity;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < WORD_BITS; bit_index = bit_index + 1) begin
        pattern[bit_index] = kind[1] & (bit_index[0] ^ parity);
      end
      if (kind[0]) begin
        pattern = ~pattern;
      end
    end
  endfunction

  // ---------------------------------------------------------------- delay lines
  // Read results arrive at a fixed latency, so each read's purpose travels in
  // a delay line beside the result pipeline instead of a FIFO.
  reg     [           2:0] read_kind;
  reg     [ DESC_BITS-1:0] raw_line_reg [0:RAW_STAGES-1];
  reg     [ECC_STAGES-1:0] ecc_line_reg;
  integer                  stage;

  always @(*) begin
    read_kind = KIND_NONE;
    if (read_entry) begin
      read_kind = KIND_ENTRY;
    end else if (read_pattern) begin
      read_kind = KIND_PATTERN;
    end else if (read_cross) begin
      read_kind = KIND_CROSS;
    end else if (read_bit) begin
      read_kind = KIND_BIT;
    end else if (read_ecc) begin
      read_kind = KIND_ECC;
    end else if (read_capture) begin
      read_kind = KIND_CAPTURE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (stage = 0; stage < RAW_STAGES; stage = stage + 1) begin
        raw_line_reg[stage] <= {DESC_BITS{1'b0}};
      end
      ecc_line_reg <= {ECC_STAGES{1'b0}};
    end else begin
      raw_line_reg[0] <= read_taken ? {read_kind, read_argument, read_epoch} : {DESC_BITS{1'b0}};
      for (stage = 1; stage < RAW_STAGES; stage = stage + 1) begin
        raw_line_reg[stage] <= raw_line_reg[stage-1];
      end
      ecc_line_reg <= {ecc_line_reg[ECC_STAGES-2:0], raw_line_reg[RAW_STAGES-1][6:4] == KIND_ECC};
    end
  end

  wire [ DESC_BITS-1:0] raw_desc = raw_line_reg[RAW_STAGES-1];
  wire [           2:0] raw_kind = raw_desc[6:4];
  wire [           2:0] raw_argument = raw_desc[3:1];
  wire                  raw_epoch = raw_desc[0];
  wire                  raw_due = (raw_kind != KIND_NONE);
  wire                  raw_hit = raw_due && raw_valid && (raw_tag == TAG_MIG);
  wire                  ecc_due = ecc_line_reg[ECC_STAGES-1];

  // ---------------------------------------------------------------- spare test compare
  wire [ WORD_BITS-1:0] expected = pattern(raw_argument[2:1], raw_argument[0]);
  wire [SPARE_COLS-1:0] cross_expected = {SPARE_COLS{raw_argument[0]}} & col_used;
  wire [ WORD_BITS-1:0] bit_expected = raw_argument[0] ? entry_mask : {WORD_BITS{1'b0}};
  reg                   mismatch;
  reg                   fail_reg;

  always @(*) begin
    case (raw_kind)
      KIND_PATTERN: mismatch = |((raw_word ^ expected) & width_mask);
      KIND_CROSS:   mismatch = |((raw_word[SPARE_COLS-1:0] ^ cross_expected) & col_used);
      KIND_BIT:     mismatch = ((raw_word & entry_mask) != bit_expected);
      default:      mismatch = 1'b0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || test_start) begin
      fail_reg <= 1'b0;
    end else if (raw_hit && mismatch) begin
      fail_reg <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- results
  assign main_capture = raw_hit && (raw_kind == KIND_CAPTURE) && (raw_epoch == main_epoch);
  assign capture_entry = raw_hit && (raw_kind == KIND_ENTRY);
  assign capture_slot = raw_argument[0];
  assign capture_epoch = raw_epoch;
  assign ecc_hit = ecc_due && ecc_valid && (ecc_tag == TAG_MIG);
  assign lines_empty      = (raw_line_reg[0][6:4] == KIND_NONE) && (raw_line_reg[1][6:4] == KIND_NONE)
                            && (raw_kind == KIND_NONE);
  assign test_fail = fail_reg;

endmodule

// =============================================================================
// hb_tan_root_fuse.v : fuse server with window table and box port
// =============================================================================

module hb_tan_root_fuse #(
    parameter integer                 LEAVES        = 16,
    parameter integer                 FUSE_BOX_BITS = 65536,
    parameter         [LEAVES*32-1:0] WIN_BASE      = {LEAVES{32'd0}},
    parameter         [LEAVES*32-1:0] WIN_SIZE      = {LEAVES{32'd0}}
) (
    input wire clk,
    input wire rst_n,

    // FUSE_REQ buffer of the link
    input  wire        request_valid,
    input  wire [31:0] request_packet,
    output wire        request_pop,

    // timing, already mapped to the usable range
    input wire [ 4:0] read_cycles,
    input wire [15:0] pulse_cycles,

    // FUSE_RSP to the down sender
    output wire        response_valid,
    output wire [ 7:0] response_id,
    output wire        response_refused,
    output wire [31:0] response_data,
    input  wire        response_taken,

    // statistics
    output wire       read_event,
    output wire       pulse_event,
    output wire       refuse_event,
    output wire [7:0] refuse_id,

    // fuse box
    output wire                             m_fuse_read,
    output wire [$clog2(FUSE_BOX_BITS)-6:0] m_fuse_addr,
    input  wire [                     31:0] s_fuse_rdata,
    output wire                             m_fuse_prog,
    output wire [$clog2(FUSE_BOX_BITS)-1:0] m_fuse_prog_addr
);

  // Shared codes, only some used here.
  // verilator lint_off UNUSEDPARAM
  `include "hb_tan_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer BIT_BITS = $clog2(FUSE_BOX_BITS);
  localparam integer WORD_BITS = BIT_BITS - 5;

  // ------------------------------------------------------------ request fields
  wire    [          7:0] id = request_packet[TAN_PKT_ID_LSB+:8];
  wire                    prog = request_packet[TAN_PKT_FLAG];
  wire    [         15:0] address = request_packet[TAN_PKT_FADDR_LSB+:16];

  // ------------------------------------------------------------ window table
  // Every leaf's limits are compared with the address in parallel against
  // constants, and the identifier then selects one result. Bases and sizes
  // are multiples of 32, so a window offset needs only a word adder.
  reg                     in_window;
  reg     [WORD_BITS-1:0] base_word;
  integer                 leaf;

  always @* begin
    in_window = 1'b0;
    base_word = {WORD_BITS{1'b0}};
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin
      if (id == leaf[7:0]) begin
        in_window = prog ? ({16'd0, address} < WIN_SIZE[leaf*32+:32]) :
            ({16'd0, address} < {5'd0, WIN_SIZE[leaf*32+5+:27]});
        base_word = WIN_BASE[leaf*32+5+:WORD_BITS];
      end
    end
  end

  wire [WORD_BITS-1:0] offset_word = prog ? address[5+:WORD_BITS] : address[0+:WORD_BITS];
  wire [WORD_BITS-1:0] box_word = base_word + offset_word;

  // ------------------------------------------------------------ check stage
  // The check follows the buffer every cycle. It is valid for the packet in
  // the buffer from the second cycle the packet is there, and stale for the
  // cycle after a pop.
  reg                  check_valid_reg;
  reg                  check_inside_reg;
  reg                  check_prog_reg;
  reg  [          7:0] check_id_reg;
  reg  [WORD_BITS-1:0] check_word_reg;
  reg  [          4:0] check_bit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg <= 1'b0;
    end else begin
      check_valid_reg <= request_valid & ~request_pop;
    end
  end

  always @(posedge clk) begin
    check_inside_reg <= in_window;
    check_prog_reg   <= prog;
    check_id_reg     <= id;
    check_word_reg   <= box_word;
    check_bit_reg    <= address[4:0];
  end

  // ------------------------------------------------------------ access stage
  reg                  read_reg;
  reg                  prog_reg;
  reg  [         15:0] count_reg;
  reg  [          7:0] access_id_reg;
  reg  [WORD_BITS-1:0] word_reg;
  reg  [          4:0] bit_reg;
  reg                  response_valid_reg;
  reg  [          7:0] response_id_reg;
  reg                  response_refused_reg;
  reg  [         31:0] response_data_reg;

  wire                 busy = read_reg | prog_reg;
  wire                 last = busy & (count_reg[15:1] == 15'd0);

  // An access starts on a port that was low for this cycle, and only when
  // the response register is free, so its answer can never be held up.
  wire                 response_free = ~response_valid_reg | response_taken;
  wire                 start = check_valid_reg & ~busy & response_free;
  wire                 start_access = start & check_inside_reg;
  wire                 start_refuse = start & ~check_inside_reg;

  assign request_pop = start;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg <= 1'b0;
      prog_reg <= 1'b0;
    end else if (start_access) begin
      read_reg <= ~check_prog_reg;
      prog_reg <= check_prog_reg;
    end else if (last) begin
      read_reg <= 1'b0;
      prog_reg <= 1'b0;
    end
  end

  // The count holds the cycles still to go, so the access ends when it is
  // one.
  always @(posedge clk) begin
    if (start_access) begin
      count_reg     <= check_prog_reg ? pulse_cycles : {11'd0, read_cycles};
      access_id_reg <= check_id_reg;
      word_reg      <= check_word_reg;
      bit_reg       <= check_bit_reg;
    end else if (busy) begin
      count_reg <= count_reg - 16'd1;
    end
  end

  // ------------------------------------------------------------ response
  wire response_write = start_refuse | last;

  always @(posedge clk) begin
    if (!rst_n) begin
      response_valid_reg <= 1'b0;
    end else begin
      response_valid_reg <= response_write | (response_valid_reg & ~response_taken);
    end
  end

  always @(posedge clk) begin
    if (start_refuse) begin
      response_id_reg      <= check_id_reg;
      response_refused_reg <= 1'b1;
      response_data_reg    <= 32'd0;
    end else if (last) begin
      response_id_reg      <= access_id_reg;
      response_refused_reg <= 1'b0;
      response_data_reg    <= read_reg ? s_fuse_rdata : 32'd0;
    end
  end

  // ------------------------------------------------------------ outputs
  assign response_valid   = response_valid_reg;
  assign response_id      = response_id_reg;
  assign response_refused = response_refused_reg;
  assign response_data    = response_data_reg;

  assign read_event       = start_access & ~check_prog_reg;
  assign pulse_event      = start_access & check_prog_reg;
  assign refuse_event     = start_refuse;
  assign refuse_id        = check_id_reg;

  // Gated with the reset so the port drops in the first reset cycle.
  assign m_fuse_read      = read_reg & rst_n;
  assign m_fuse_prog      = prog_reg & rst_n;
  assign m_fuse_addr      = word_reg;
  assign m_fuse_prog_addr = {word_reg, bit_reg};

endmodule

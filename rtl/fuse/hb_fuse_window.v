// =============================================================================
// hb_fuse_window.v : fuse bit position with word prefetch
// =============================================================================

module hb_fuse_window #(
    parameter integer FUSE_WORD_BITS = 7,
    parameter integer POS_BITS       = 13
) (
    input wire clk,
    input wire rst_n,

    // span of bits, the end is kept unless load_limit is set
    input wire                load,
    input wire                load_limit,
    input wire [POS_BITS-1:0] load_position,
    input wire [POS_BITS-1:0] load_end_position,
    input wire                fetch_enable,

    // position, and the bits at it (zero at and past the end)
    output wire [FUSE_WORD_BITS+4:0] position,
    output wire [      POS_BITS-1:0] end_position,
    output wire                      live,
    output wire                      bit_first,
    output wire                      bit_second,
    output wire                      have_first,
    output wire                      have_second,
    input  wire                      take_one,
    input  wire                      take_two,
    output wire                      full,
    output wire                      pending,
    output wire                      stream_ready,

    // word reads; a read the window did not request lands in the low half
    output wire                      rd_req,
    output wire [FUSE_WORD_BITS-1:0] rd_addr,
    input  wire                      rd_sample,
    input  wire [              31:0] rd_data,
    output wire [              31:0] word
);

  localparam integer HALF_BITS = 32;
  localparam [POS_BITS-1:0] POS_ONE = 1;
  localparam [4:0] RESERVE_LAST = 5'd26;

  reg  [2*HALF_BITS-1:0] buffer_reg;
  reg  [            1:0] loaded_reg;
  reg  [            1:0] loaded_next;
  reg                    pending_reg;
  reg                    pending_next;
  reg  [   POS_BITS-1:0] position_reg;
  reg  [   POS_BITS-1:0] position_next;
  reg  [   POS_BITS-1:0] end_reg;

  // ------------------------------------------------------------ bit select
  // Word w of the array sits in half w mod 2, so the low six position bits
  // index the buffer directly.
  wire [   POS_BITS-1:0] position_second = position_reg + POS_ONE;
  wire [            5:0] index_first = position_reg[5:0];
  wire [            5:0] index_second = position_second[5:0];
  wire                   live_first = (position_reg != end_reg);
  wire                   live_second = live_first && (position_second != end_reg);
  wire                   half = index_first[5];
  wire                   fill_half = half ^ loaded_reg[half];
  wire [            1:0] take_count;

  assign bit_first = live_first & buffer_reg[index_first];
  assign bit_second = live_second & buffer_reg[index_second];
  assign have_first = !live_first | loaded_reg[half];
  assign have_second = !live_second | loaded_reg[index_second[5]];
  assign full = &loaded_reg;
  assign pending = pending_reg;
  assign position = position_reg[FUSE_WORD_BITS+4:0];
  assign end_position = end_reg;
  assign live = live_first;
  assign word = buffer_reg[HALF_BITS-1:0];

  // Six bits from the position cover the shift in progress, the step
  // already requested and the one being requested, at two bits each. The
  // reload requests a step only while they are loaded, so a late read
  // stalls the rotation instead of starving the decoder.
  assign stream_ready = !live_first || full ||
                        (loaded_reg[half] && (index_first[4:0] <= RESERVE_LAST));

  // the position stops at the end, so no read is made for bits past it
  assign take_count = !live_first ? 2'd0 :
                      (take_two && live_second) ? 2'd2 :
                      (take_one || take_two) ? 2'd1 : 2'd0;

  // ---------------------------------------------------------------- fetch
  // A read in flight for the next word keeps its address when the position
  // crosses into that word, because the current half is then the unloaded one.
  assign rd_req = fetch_enable && !load && !pending_reg && !full;
  assign rd_addr = position_reg[FUSE_WORD_BITS+4:5] +
                   {{(FUSE_WORD_BITS - 1) {1'b0}}, loaded_reg[half]};

  // ----------------------------------------------------------- next state
  always @* begin
    loaded_next   = loaded_reg;
    pending_next  = pending_reg;
    position_next = position_reg + {{(POS_BITS - 2) {1'b0}}, take_count};

    if (load) begin
      loaded_next   = 2'b00;
      pending_next  = 1'b0;
      position_next = load_position;
    end else begin
      if (position_next[5] != half) begin
        loaded_next[half] = 1'b0;
      end
      if (rd_req) begin
        pending_next = 1'b1;
      end
      if (pending_reg && rd_sample) begin
        pending_next           = 1'b0;
        loaded_next[fill_half] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      loaded_reg  <= 2'b00;
      pending_reg <= 1'b0;
    end else begin
      loaded_reg  <= loaded_next;
      pending_reg <= pending_next;
    end
  end

  // position and end, set by every load before use
  always @(posedge clk) begin
    position_reg <= position_next;
    if (load && load_limit) begin
      end_reg <= load_end_position;
    end
  end

  // ----------------------------------------------------------- word store
  always @(posedge clk) begin
    if (rd_sample) begin
      if (pending_reg && fill_half) begin
        buffer_reg[2*HALF_BITS-1:HALF_BITS] <= rd_data;
      end else begin
        buffer_reg[HALF_BITS-1:0] <= rd_data;
      end
    end
  end

endmodule

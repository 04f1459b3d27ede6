// =============================================================================
// hb_fuse_window.v : fuse bit window with word prefetch
// =============================================================================

module hb_fuse_window #(
    parameter integer FUSE_WORD_BITS = 7,
    parameter integer POS_BITS       = 13
) (
    input wire clk,
    input wire rst_n,

    // block
    input wire                      load,
    input wire [FUSE_WORD_BITS+4:0] load_start,
    input wire [      POS_BITS-1:0] load_length,
    input wire                      fetch_enable,

    // bits at the pointer, zero past the block
    output wire bit_first,
    output wire bit_second,
    output wire have_first,
    output wire have_second,
    input  wire take_one,
    input  wire take_two,
    output wire full,
    output wire pending,

    // word reads; a read the window did not request lands in the low half
    output wire                      rd_req,
    output wire [FUSE_WORD_BITS-1:0] rd_addr,
    input  wire                      rd_sample,
    input  wire [              31:0] rd_data,
    output wire [              31:0] word
);

  localparam integer HALF_BITS = 32;
  localparam integer PTR_BITS = 6;
  localparam [PTR_BITS-1:0] PTR_ONE = 1;
  localparam [FUSE_WORD_BITS-1:0] WORD_ONE = 1;
  localparam [POS_BITS-1:0] LEFT_ONE = 1;

  reg  [   2*HALF_BITS-1:0] buffer_reg;
  reg  [               1:0] loaded_reg;
  reg  [               1:0] loaded_next;
  reg  [      PTR_BITS-1:0] ptr_reg;
  reg  [      PTR_BITS-1:0] ptr_next;
  reg                       fill_half_reg;
  reg                       fill_half_next;
  reg  [FUSE_WORD_BITS-1:0] fetch_addr_reg;
  reg  [FUSE_WORD_BITS-1:0] fetch_addr_next;
  reg                       pending_reg;
  reg                       pending_next;
  reg  [      POS_BITS-1:0] left_reg;
  reg  [      POS_BITS-1:0] left_next;

  wire [      PTR_BITS-1:0] ptr_second = ptr_reg + PTR_ONE;
  wire                      live_first = (left_reg != {POS_BITS{1'b0}});
  wire                      live_second = (left_reg > LEFT_ONE);
  wire [               1:0] take_count;
  wire                      fetch;

  // ------------------------------------------------------------ bit select
  assign bit_first = live_first & buffer_reg[ptr_reg];
  assign bit_second = live_second & buffer_reg[ptr_second];
  assign have_first = !live_first | loaded_reg[ptr_reg[PTR_BITS-1]];
  assign have_second = !live_second | loaded_reg[ptr_second[PTR_BITS-1]];
  assign full = &loaded_reg;
  assign pending = pending_reg;
  assign word = buffer_reg[HALF_BITS-1:0];

  // the pointer stops at the end of the block, so no read is made past it
  assign take_count = !live_first ? 2'd0 :
                      (take_two && live_second) ? 2'd2 :
                      (take_one || take_two) ? 2'd1 : 2'd0;

  // ---------------------------------------------------------------- fetch
  assign fetch = fetch_enable && !load && !pending_reg && !loaded_reg[fill_half_reg];
  assign rd_req = fetch;
  assign rd_addr = fetch_addr_reg;

  // ----------------------------------------------------------- next state
  always @* begin
    loaded_next     = loaded_reg;
    ptr_next        = ptr_reg;
    fill_half_next  = fill_half_reg;
    fetch_addr_next = fetch_addr_reg;
    pending_next    = pending_reg;
    left_next       = left_reg;

    if (load) begin
      loaded_next     = 2'b00;
      ptr_next        = {1'b0, load_start[4:0]};
      fill_half_next  = 1'b0;
      fetch_addr_next = load_start[FUSE_WORD_BITS+4:5];
      pending_next    = 1'b0;
      left_next       = load_length;
    end else begin
      ptr_next  = ptr_reg + {{(PTR_BITS - 2) {1'b0}}, take_count};
      left_next = left_reg - {{(POS_BITS - 2) {1'b0}}, take_count};
      if (ptr_next[PTR_BITS-1] != ptr_reg[PTR_BITS-1]) begin
        loaded_next[ptr_reg[PTR_BITS-1]] = 1'b0;
      end

      if (fetch) begin
        pending_next = 1'b1;
      end
      if (pending_reg && rd_sample) begin
        pending_next               = 1'b0;
        loaded_next[fill_half_reg] = 1'b1;
        fill_half_next             = !fill_half_reg;
        fetch_addr_next            = fetch_addr_reg + WORD_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      loaded_reg    <= 2'b00;
      fill_half_reg <= 1'b0;
      pending_reg   <= 1'b0;
    end else begin
      loaded_reg    <= loaded_next;
      fill_half_reg <= fill_half_next;
      pending_reg   <= pending_next;
    end
  end

  // pointers, set by every load
  always @(posedge clk) begin
    ptr_reg        <= ptr_next;
    fetch_addr_reg <= fetch_addr_next;
    left_reg       <= left_next;
  end

  // ----------------------------------------------------------- word store
  always @(posedge clk) begin
    if (rd_sample) begin
      if (pending_reg && fill_half_reg) begin
        buffer_reg[2*HALF_BITS-1:HALF_BITS] <= rd_data;
      end else begin
        buffer_reg[HALF_BITS-1:0] <= rd_data;
      end
    end
  end

endmodule

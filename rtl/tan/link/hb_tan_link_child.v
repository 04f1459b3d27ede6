// =============================================================================
// hb_tan_link_child.v : child end of a link
// =============================================================================

module hb_tan_link_child (
    input wire clk,
    input wire rst_n,

    // link to the parent
    input  wire       s_dn_valid,
    input  wire [7:0] s_dn_flit,
    output wire       s_up_valid,
    output wire [7:0] s_up_flit,
    input  wire [1:0] s_up_credit,
    output wire       s_irq,
    output wire       s_ready,

    // up packets from the node
    input  wire        tx_valid,
    // An up packet has six flits at most, so the top two are never read.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [63:0] tx_packet,
    // verilator lint_on UNUSEDSIGNAL
    output wire        tx_ready,
    output wire [ 1:0] tx_credit,

    // down flits and packets to the node
    output wire        rx_valid,
    output wire [ 7:0] rx_flit,
    output wire [ 2:0] rx_index,
    output wire        rx_last,
    output wire        rx_packet_valid,
    output wire [63:0] rx_packet,

    // sidebands from the node
    input wire irq,
    input wire ready
);

  // Packet codes, only some used here.
  // verilator lint_off UNUSEDPARAM
  `include "hb_tan_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SHIFT_BITS = TAN_RSP_BITS - TAN_FLIT_BITS;
  localparam [2:0] REMAINING_REQ = TAN_LEN_FUSE_REQ[2:0] - 3'd1;
  localparam [2:0] REMAINING_RSP = TAN_LEN_REG_RSP[2:0] - 3'd1;

  // ---------------------------------------------------------------- down
  wire [TAN_INDEX_BITS-1:0] index;
  wire                      last;
  reg  [  TAN_PKT_BITS-1:0] packet_reg;
  reg                       packet_valid_reg;

  hb_tan_link_rx u_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_valid(s_dn_valid),
      .link_flit (s_dn_flit),
      .rx_valid  (rx_valid),
      .rx_flit   (rx_flit),
      .rx_index  (index),
      .rx_last   (last)
  );

  always @(posedge clk) begin
    if (rx_valid) begin
      packet_reg[index*TAN_FLIT_BITS+:TAN_FLIT_BITS] <= rx_flit;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      packet_valid_reg <= 1'b0;
    end else begin
      packet_valid_reg <= last;
    end
  end

  assign rx_index        = index;
  assign rx_last         = last;
  assign rx_packet_valid = packet_valid_reg;
  assign rx_packet       = packet_reg;

  // ---------------------------------------------------------------- credits
  // A returned credit counts from the cycle its pulse sits in the input flop.
  reg  [TAN_CLASSES-1:0] credit_reg;
  reg  [TAN_CLASSES-1:0] returned_reg;
  wire [TAN_CLASSES-1:0] credit_held = credit_reg | returned_reg;

  wire                   tx_class = tx_packet[TAN_PKT_TYPE_LSB];
  wire                   take;
  wire [TAN_CLASSES-1:0] used = {take && tx_class, take && !tx_class};

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg   <= {TAN_CLASSES{1'b1}};
      returned_reg <= {TAN_CLASSES{1'b0}};
    end else begin
      credit_reg   <= credit_held & ~used;
      returned_reg <= s_up_credit;
    end
  end

  // ---------------------------------------------------------------- serializer
  // Flit 0 goes straight to the output flop, so only flits 1 to 5 are held.
  reg                      up_valid_reg;
  reg  [TAN_FLIT_BITS-1:0] up_flit_reg;
  reg  [   SHIFT_BITS-1:0] shift_reg;
  reg  [              2:0] remaining_reg;

  wire                     free = (remaining_reg == 3'd0);

  assign tx_ready = free && credit_held[tx_class];
  assign take     = tx_valid && tx_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      up_valid_reg  <= 1'b0;
      remaining_reg <= 3'd0;
    end else if (take) begin
      up_valid_reg  <= 1'b1;
      remaining_reg <= tx_class ? REMAINING_RSP : REMAINING_REQ;
    end else begin
      up_valid_reg  <= !free;
      remaining_reg <= free ? 3'd0 : remaining_reg - 3'd1;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      up_flit_reg <= tx_packet[TAN_FLIT_BITS-1:0];
      shift_reg   <= tx_packet[TAN_RSP_BITS-1:TAN_FLIT_BITS];
    end else if (!free) begin
      up_flit_reg <= shift_reg[TAN_FLIT_BITS-1:0];
      shift_reg   <= {{TAN_FLIT_BITS{1'b0}}, shift_reg[SHIFT_BITS-1:TAN_FLIT_BITS]};
    end
  end

  assign s_up_valid = up_valid_reg;
  assign s_up_flit  = up_flit_reg;
  assign tx_credit  = credit_held;

  // ---------------------------------------------------------------- sidebands
  reg irq_reg;
  reg ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_reg   <= 1'b0;
      ready_reg <= 1'b0;
    end else begin
      irq_reg   <= irq;
      ready_reg <= ready;
    end
  end

  assign s_irq   = irq_reg;
  assign s_ready = ready_reg;

endmodule

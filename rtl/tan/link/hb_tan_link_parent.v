// =============================================================================
// hb_tan_link_parent.v : parent end of a link
// =============================================================================

module hb_tan_link_parent (
    input wire clk,
    input wire rst_n,

    // link to the child
    output wire       m_dn_valid,
    output wire [7:0] m_dn_flit,
    input  wire       m_up_valid,
    input  wire [7:0] m_up_flit,
    output wire [1:0] m_up_credit,
    input  wire       m_irq,
    input  wire       m_ready,

    // down flits from the node
    input wire       tx_valid,
    input wire [7:0] tx_flit,

    // up packet buffers
    output wire        rx_req_valid,
    output wire [31:0] rx_req_packet,
    input  wire        rx_req_pop,
    output wire        rx_rsp_valid,
    output wire [47:0] rx_rsp_packet,
    input  wire        rx_rsp_pop,

    // captured sidebands
    output wire irq,
    output wire ready
);

  // Packet codes, only some used here.
  // verilator lint_off UNUSEDPARAM
  `include "hb_tan_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer HEADER_CLASS = TAN_PKT_TYPE_LSB - TAN_FLIT_BITS;
  localparam [2:0] INDEX_HEADER = 3'd1;

  // ---------------------------------------------------------------- down
  reg                     dn_valid_reg;
  reg [TAN_FLIT_BITS-1:0] dn_flit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dn_valid_reg <= 1'b0;
    end else begin
      dn_valid_reg <= tx_valid;
    end
    dn_flit_reg <= tx_flit;
  end

  assign m_dn_valid = dn_valid_reg;
  assign m_dn_flit  = dn_flit_reg;

  // ---------------------------------------------------------------- up capture
  wire                      rx_valid;
  wire [ TAN_FLIT_BITS-1:0] rx_flit;
  wire [TAN_INDEX_BITS-1:0] rx_index;
  wire                      rx_last;

  hb_tan_link_rx u_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_valid(m_up_valid),
      .link_flit (m_up_flit),
      .rx_valid  (rx_valid),
      .rx_flit   (rx_flit),
      .rx_index  (rx_index),
      .rx_last   (rx_last)
  );

  // ---------------------------------------------------------------- buffers
  // The class is only known from flit 1, so flit 0 is written into every
  // buffer that is free. A free buffer holds nothing the node may read.
  reg class_reg;
  reg req_valid_reg;
  reg rsp_valid_reg;
  reg [TAN_REQ_BITS-1:0] req_buffer_reg;
  reg [TAN_RSP_BITS-1:0] rsp_buffer_reg;

  wire header = rx_valid && (rx_index == INDEX_HEADER);
  wire packet_class = header ? rx_flit[HEADER_CLASS] : class_reg;
  wire req_write = rx_valid && !req_valid_reg &&
      ((rx_index == 3'd0) || (packet_class == TAN_CLASS_REQ[0] && {1'b0, rx_index} < TAN_LEN_FUSE_REQ));
  wire rsp_write = rx_valid && !rsp_valid_reg &&
      ((rx_index == 3'd0) || (packet_class == TAN_CLASS_RSP[0] && {1'b0, rx_index} < TAN_LEN_REG_RSP));
  wire req_done = rx_last && req_write;
  wire rsp_done = rx_last && rsp_write;

  always @(posedge clk) begin
    if (header) begin
      class_reg <= rx_flit[HEADER_CLASS];
    end
    if (req_write) begin
      req_buffer_reg[rx_index[1:0]*TAN_FLIT_BITS+:TAN_FLIT_BITS] <= rx_flit;
    end
    if (rsp_write) begin
      rsp_buffer_reg[rx_index*TAN_FLIT_BITS+:TAN_FLIT_BITS] <= rx_flit;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      rsp_valid_reg <= 1'b0;
    end else begin
      req_valid_reg <= req_done || (req_valid_reg && !rx_req_pop);
      rsp_valid_reg <= rsp_done || (rsp_valid_reg && !rx_rsp_pop);
    end
  end

  assign rx_req_valid  = req_valid_reg;
  assign rx_req_packet = req_buffer_reg;
  assign rx_rsp_valid  = rsp_valid_reg;
  assign rx_rsp_packet = rsp_buffer_reg;

  // ---------------------------------------------------------------- credits
  reg [TAN_CLASSES-1:0] credit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= {TAN_CLASSES{1'b0}};
    end else begin
      credit_reg <= {rx_rsp_pop && rsp_valid_reg, rx_req_pop && req_valid_reg};
    end
  end

  assign m_up_credit = credit_reg;

  // ---------------------------------------------------------------- sidebands
  reg irq_reg;
  reg ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_reg   <= 1'b0;
      ready_reg <= 1'b0;
    end else begin
      irq_reg   <= m_irq;
      ready_reg <= m_ready;
    end
  end

  assign irq   = irq_reg;
  assign ready = ready_reg;

endmodule

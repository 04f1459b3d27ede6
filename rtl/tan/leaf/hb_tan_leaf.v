// =============================================================================
// hb_tan_leaf.v : network leaf beside one controller
// =============================================================================

module hb_tan_leaf #(
    parameter integer LEAF_ID        = 0,
    parameter integer FUSE_ADDR_BITS = 10
) (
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

    // controller status
    input wire ctrl_rst_n,
    input wire ctrl_irq,
    input wire ctrl_ready,

    // APB master
    output wire        m_apb_psel,
    output wire        m_apb_penable,
    output wire        m_apb_pwrite,
    output wire [11:0] m_apb_paddr,
    output wire [31:0] m_apb_pwdata,
    output wire [ 3:0] m_apb_pstrb,
    output wire [ 2:0] m_apb_pprot,
    input  wire [31:0] m_apb_prdata,
    input  wire        m_apb_pready,
    input  wire        m_apb_pslverr,

    // fuse slave
    input  wire                      s_fuse_read,
    input  wire [FUSE_ADDR_BITS-6:0] s_fuse_addr,
    output wire [              31:0] s_fuse_rdata,
    input  wire                      s_fuse_prog,
    input  wire [FUSE_ADDR_BITS-1:0] s_fuse_prog_addr,
    output wire                      s_fuse_wait
);

  // Packet codes, only some used here.
  // verilator lint_off UNUSEDPARAM
  `include "hb_tan_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [TAN_ID_BITS-1:0] ID = LEAF_ID[TAN_ID_BITS-1:0];
  localparam integer WORD_BITS = FUSE_ADDR_BITS - 5;
  localparam integer OFFSET_BITS = 12;
  localparam integer STRB_BITS = 4;
  localparam integer DATA_BITS = 32;
  localparam integer HEADER_FLAG = TAN_PKT_FLAG - TAN_FLIT_BITS;
  localparam integer HEADER_TYPE_LSB = TAN_PKT_TYPE_LSB - TAN_FLIT_BITS;

  localparam [1:0] APB_IDLE = 2'd0;
  localparam [1:0] APB_PENDING = 2'd1;
  localparam [1:0] APB_SETUP = 2'd2;
  localparam [1:0] APB_ACCESS = 2'd3;

  localparam [1:0] FUSE_IDLE = 2'd0;
  localparam [1:0] FUSE_WAIT = 2'd1;
  localparam [1:0] FUSE_STALE = 2'd2;
  localparam [1:0] FUSE_PRESENT = 2'd3;

  // ---------------------------------------------------------------- link
  wire                      tx_valid;
  reg  [  TAN_PKT_BITS-1:0] tx_packet;
  wire                      tx_ready;
  wire                      rx_valid;
  wire [ TAN_FLIT_BITS-1:0] rx_flit;
  wire [TAN_INDEX_BITS-1:0] rx_index;
  wire                      rx_last;

  // The leaf takes its fields flit by flit. The assembled packet is left
  // unused, so synthesis removes its flops.
  // verilator lint_off UNUSEDSIGNAL
  wire [   TAN_CLASSES-1:0] tx_credit;
  wire                      rx_packet_valid;
  wire [  TAN_PKT_BITS-1:0] rx_packet;
  // verilator lint_on UNUSEDSIGNAL

  hb_tan_link_child u_link (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_dn_valid     (s_dn_valid),
      .s_dn_flit      (s_dn_flit),
      .s_up_valid     (s_up_valid),
      .s_up_flit      (s_up_flit),
      .s_up_credit    (s_up_credit),
      .s_irq          (s_irq),
      .s_ready        (s_ready),
      .tx_valid       (tx_valid),
      .tx_packet      (tx_packet),
      .tx_ready       (tx_ready),
      .tx_credit      (tx_credit),
      .rx_valid       (rx_valid),
      .rx_flit        (rx_flit),
      .rx_index       (rx_index),
      .rx_last        (rx_last),
      .rx_packet_valid(rx_packet_valid),
      .rx_packet      (rx_packet),
      .irq            (ctrl_irq),
      .ready          (ctrl_ready)
  );

  // ---------------------------------------------------------------- down header
  reg  [  TAN_ID_BITS-1:0] rx_id_reg;
  reg                      rx_match_reg;
  reg                      rx_fuse_reg;

  reg  [              1:0] apb_state_reg;
  wire                     apb_idle = (apb_state_reg == APB_IDLE);

  wire                     rx_first = rx_valid && (rx_index == 3'd0);
  wire                     rx_header = rx_valid && (rx_index == 3'd1);
  wire [TAN_PKT_FLITS-1:0] flit_select = {{(TAN_PKT_FLITS - 1) {1'b0}}, rx_valid} << rx_index;
  wire [ TAN_PKT_BITS-1:0] flit_copies = {TAN_PKT_FLITS{rx_flit}};

  // The identifier is kept for the answer, so it only follows the link while
  // no register request is open.
  always @(posedge clk) begin
    if (rx_first) begin
      rx_match_reg <= (rx_flit == ID);
    end
    if (rx_first && apb_idle) begin
      rx_id_reg <= rx_flit;
    end
    if (rx_header) begin
      rx_fuse_reg <= (rx_flit[HEADER_TYPE_LSB+:2] == TAN_FUSE_RSP);
    end
  end

  // ---------------------------------------------------------------- request fields
  reg                       pwrite_reg;
  reg     [OFFSET_BITS-1:0] paddr_reg;
  reg     [  STRB_BITS-1:0] pstrb_reg;
  reg     [  DATA_BITS-1:0] pwdata_reg;
  reg                       foreign_reg;

  wire                      request_load = apb_idle && !rx_fuse_reg;
  wire                      request_done = request_load && rx_last;
  integer                   bit_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      pwrite_reg <= 1'b0;
    end else if (rx_header && apb_idle && rx_flit[HEADER_TYPE_LSB+:2] == TAN_REG_REQ) begin
      pwrite_reg <= rx_flit[HEADER_FLAG];
    end
    for (bit_index = 0; bit_index < OFFSET_BITS; bit_index = bit_index + 1) begin
      if (request_load && flit_select[(TAN_PKT_OFFSET_LSB+bit_index)/TAN_FLIT_BITS]) begin
        paddr_reg[bit_index] <= flit_copies[TAN_PKT_OFFSET_LSB+bit_index];
      end
    end
    for (bit_index = 0; bit_index < STRB_BITS; bit_index = bit_index + 1) begin
      if (request_load && flit_select[(TAN_PKT_STRB_LSB+bit_index)/TAN_FLIT_BITS]) begin
        pstrb_reg[bit_index] <= flit_copies[TAN_PKT_STRB_LSB+bit_index] && pwrite_reg;
      end
    end
    for (bit_index = 0; bit_index < DATA_BITS; bit_index = bit_index + 1) begin
      if (request_load && flit_select[(TAN_PKT_WDATA_LSB+bit_index)/TAN_FLIT_BITS]) begin
        pwdata_reg[bit_index] <= flit_copies[TAN_PKT_WDATA_LSB+bit_index];
      end
    end
    if (request_done) begin
      foreign_reg <= (rx_id_reg != ID) && (rx_id_reg != TAN_ID_BROADCAST);
    end
  end

  // ---------------------------------------------------------------- APB master
  // The answer is handed to the link in the completion cycle, with PRDATA
  // straight from the bus. A transfer only starts while the link can take the
  // answer, and no fuse request is sent until it ends, so the link is still
  // ready then.
  reg [1:0] apb_state_next;
  reg       answer_valid;
  reg       answer_error;
  reg       answer_prdata;

  always @(*) begin
    apb_state_next = apb_state_reg;
    answer_valid   = 1'b0;
    answer_error   = 1'b1;
    answer_prdata  = 1'b0;
    case (apb_state_reg)
      APB_IDLE: begin
        if (request_done) begin
          apb_state_next = APB_PENDING;
        end
      end
      APB_PENDING: begin
        if (foreign_reg || !ctrl_rst_n) begin
          answer_valid = 1'b1;
          if (tx_ready) begin
            apb_state_next = APB_IDLE;
          end
        end else if (tx_ready) begin
          apb_state_next = APB_SETUP;
        end
      end
      APB_SETUP: begin
        if (!ctrl_rst_n) begin
          answer_valid   = 1'b1;
          apb_state_next = APB_IDLE;
        end else begin
          apb_state_next = APB_ACCESS;
        end
      end
      default: begin
        if (!ctrl_rst_n) begin
          answer_valid   = 1'b1;
          apb_state_next = APB_IDLE;
        end else if (m_apb_pready) begin
          answer_valid   = 1'b1;
          answer_error   = m_apb_pslverr;
          answer_prdata  = !pwrite_reg;
          apb_state_next = APB_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_state_reg <= APB_IDLE;
    end else begin
      apb_state_reg <= apb_state_next;
    end
  end

  // Both resets end a transfer in the cycle they are seen.
  assign m_apb_psel    = apb_state_reg[1] && ctrl_rst_n && rst_n;
  assign m_apb_penable = (apb_state_reg == APB_ACCESS) && ctrl_rst_n && rst_n;
  assign m_apb_pwrite  = pwrite_reg;
  assign m_apb_paddr   = paddr_reg;
  assign m_apb_pwdata  = pwdata_reg;
  assign m_apb_pstrb   = pstrb_reg;
  assign m_apb_pprot   = 3'd0;

  // ---------------------------------------------------------------- fuse slave
  reg [1:0] fuse_state_reg;
  reg [1:0] fuse_state_next;
  reg armed_reg;
  reg wait_reg;
  reg [DATA_BITS-1:0] rdata_reg;
  integer response_bit;

  // A controller in reset has no request, whatever its port shows.
  wire fuse_request = (s_fuse_read || s_fuse_prog) && ctrl_rst_n;
  wire fuse_offer = apb_idle && (fuse_state_reg == FUSE_IDLE) && armed_reg && fuse_request;
  wire fuse_start = fuse_offer && tx_ready;
  wire response_load = (fuse_state_reg == FUSE_WAIT) && rx_fuse_reg && rx_match_reg;
  wire response_done = rx_last && rx_fuse_reg && rx_match_reg;

  // A request that drops before its answer is shown was cut by a controller
  // reset. Its answer is still awaited and then dropped, so that only one
  // request is ever in flight.
  always @(*) begin
    fuse_state_next = fuse_state_reg;
    case (fuse_state_reg)
      FUSE_IDLE: begin
        if (fuse_start) begin
          fuse_state_next = FUSE_WAIT;
        end
      end
      FUSE_WAIT: begin
        if (response_done) begin
          fuse_state_next = fuse_request ? FUSE_PRESENT : FUSE_IDLE;
        end else if (!fuse_request) begin
          fuse_state_next = FUSE_STALE;
        end
      end
      FUSE_STALE: begin
        if (response_done) begin
          fuse_state_next = FUSE_IDLE;
        end
      end
      default: begin
        if (!fuse_request) begin
          fuse_state_next = FUSE_IDLE;
        end
      end
    endcase
  end

  // Armed after a cycle with both requests low, and also out of reset, so a
  // request held through a network reset is issued again.
  always @(posedge clk) begin
    if (!rst_n) begin
      fuse_state_reg <= FUSE_IDLE;
      armed_reg      <= 1'b1;
      wait_reg       <= 1'b1;
    end else begin
      fuse_state_reg <= fuse_state_next;
      armed_reg      <= !fuse_request || (armed_reg && !fuse_start);
      wait_reg       <= (fuse_state_next != FUSE_PRESENT);
    end
  end

  always @(posedge clk) begin
    for (response_bit = 0; response_bit < DATA_BITS; response_bit = response_bit + 1) begin
      if (response_load && flit_select[(TAN_PKT_RDATA_LSB+response_bit)/TAN_FLIT_BITS]) begin
        rdata_reg[response_bit] <= flit_copies[TAN_PKT_RDATA_LSB+response_bit];
      end
    end
  end

  assign s_fuse_rdata = rdata_reg;
  assign s_fuse_wait  = wait_reg || !rst_n;

  // ---------------------------------------------------------------- up packets
  reg [TAN_FADDR_BITS-1:0] fuse_address;

  always @(*) begin
    fuse_address = {TAN_FADDR_BITS{1'b0}};
    if (s_fuse_prog) begin
      fuse_address[FUSE_ADDR_BITS-1:0] = s_fuse_prog_addr;
    end else begin
      fuse_address[WORD_BITS-1:0] = s_fuse_addr;
    end
  end

  always @(*) begin
    tx_packet = {TAN_PKT_BITS{1'b0}};
    if (apb_idle) begin
      tx_packet[TAN_PKT_ID_LSB+:TAN_ID_BITS]       = ID;
      tx_packet[TAN_PKT_TYPE_LSB+:2]               = TAN_FUSE_REQ;
      tx_packet[TAN_PKT_FLAG]                      = s_fuse_prog;
      tx_packet[TAN_PKT_FADDR_LSB+:TAN_FADDR_BITS] = fuse_address;
    end else begin
      tx_packet[TAN_PKT_ID_LSB+:TAN_ID_BITS]  = rx_id_reg;
      tx_packet[TAN_PKT_TYPE_LSB+:2]          = TAN_REG_RSP;
      tx_packet[TAN_PKT_FLAG]                 = answer_error;
      tx_packet[TAN_PKT_RDATA_LSB+:DATA_BITS] = answer_prdata ? m_apb_prdata : {DATA_BITS{1'b0}};
    end
  end

  assign tx_valid = apb_idle ? fuse_offer : answer_valid;

endmodule

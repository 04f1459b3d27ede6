// =============================================================================
// hb_tan_hub.v : access network hub
// =============================================================================

module hb_tan_hub #(
    parameter integer               PORTS     = 4,
    parameter         [PORTS*8-1:0] PORT_LOW  = 32'h0302_0100,
    parameter         [PORTS*8-1:0] PORT_HIGH = 32'h0302_0100
) (
    input wire clk,
    input wire rst_n,

    // parent link
    input  wire       s_dn_valid,
    input  wire [7:0] s_dn_flit,
    output wire       s_up_valid,
    output wire [7:0] s_up_flit,
    input  wire [1:0] s_up_credit,
    output wire       s_irq,
    output wire       s_ready,

    // child links
    output wire [  PORTS-1:0] m_dn_valid,
    output wire [PORTS*8-1:0] m_dn_flit,
    input  wire [  PORTS-1:0] m_up_valid,
    input  wire [PORTS*8-1:0] m_up_flit,
    output wire [PORTS*2-1:0] m_up_credit,
    input  wire [  PORTS-1:0] m_irq,
    input  wire [  PORTS-1:0] m_ready
);

  // verilator lint_off UNUSEDPARAM
  // Shared codes, several unused here.
  `include "hb_tan_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // ---------------------------------------------------------------- sizes
  localparam integer SOURCES = 2 * PORTS + 1;
  localparam integer MERGED = 2 * PORTS;
  localparam integer ID_BITS = TAN_ID_BITS;
  localparam integer REQ_BITS = TAN_REQ_BITS;
  localparam integer RSP_BITS = TAN_RSP_BITS;
  localparam [TAN_INDEX_BITS-1:0] INDEX_ID = 0;
  localparam [TAN_INDEX_BITS-1:0] INDEX_HEADER = 1;
  localparam [PORTS-1:0] ALL_PORTS = {PORTS{1'b1}};

  // A port count outside 2 to 8 instantiates a module that does not exist,
  // so elaboration stops.
  generate
    if ((PORTS < 2) || (PORTS > 8)) begin : g_ports_check
      hb_tan_hub_ports_out_of_range u_ports_out_of_range ();
    end
  endgenerate

  // ---------------------------------------------------------------- parent end
  wire                      rx_valid;
  wire [ TAN_FLIT_BITS-1:0] rx_flit;
  wire [TAN_INDEX_BITS-1:0] rx_index;
  // verilator lint_off UNUSEDSIGNAL
  // Down packets are forwarded flit by flit, so the assembled packet is
  // left unused and is removed in synthesis.
  wire                      rx_last;
  wire                      rx_packet_valid;
  wire [  TAN_PKT_BITS-1:0] rx_packet;
  // verilator lint_on UNUSEDSIGNAL
  wire                      tx_valid;
  wire                      tx_ready;
  wire [  TAN_PKT_BITS-1:0] tx_packet;
  wire [   TAN_CLASSES-1:0] tx_credit;
  wire                      irq_any;
  wire                      ready_all;

  hb_tan_link_child u_parent (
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
      .irq            (irq_any),
      .ready          (ready_all)
  );

  // ---------------------------------------------------------------- child ends
  wire [         PORTS-1:0] dn_valid;
  wire [         PORTS-1:0] req_valid;
  wire [PORTS*REQ_BITS-1:0] req_packet;
  wire [         PORTS-1:0] req_pop;
  wire [         PORTS-1:0] rsp_valid;
  wire [PORTS*RSP_BITS-1:0] rsp_packet;
  wire [         PORTS-1:0] rsp_pop;
  wire [         PORTS-1:0] child_irq;
  wire [         PORTS-1:0] child_ready;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      hb_tan_link_parent u_child (
          .clk          (clk),
          .rst_n        (rst_n),
          .m_dn_valid   (m_dn_valid[p]),
          .m_dn_flit    (m_dn_flit[p*TAN_FLIT_BITS+:TAN_FLIT_BITS]),
          .m_up_valid   (m_up_valid[p]),
          .m_up_flit    (m_up_flit[p*TAN_FLIT_BITS+:TAN_FLIT_BITS]),
          .m_up_credit  (m_up_credit[p*TAN_CLASSES+:TAN_CLASSES]),
          .m_irq        (m_irq[p]),
          .m_ready      (m_ready[p]),
          .tx_valid     (dn_valid[p]),
          .tx_flit      (rx_flit),
          .rx_req_valid (req_valid[p]),
          .rx_req_packet(req_packet[p*REQ_BITS+:REQ_BITS]),
          .rx_req_pop   (req_pop[p]),
          .rx_rsp_valid (rsp_valid[p]),
          .rx_rsp_packet(rsp_packet[p*RSP_BITS+:RSP_BITS]),
          .rx_rsp_pop   (rsp_pop[p]),
          .irq          (child_irq[p]),
          .ready        (child_ready[p])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- sidebands
  assign irq_any   = |child_irq;
  assign ready_all = &child_ready;

  // ---------------------------------------------------------------- down routing
  // The port set is decoded from flit 0 and held for the rest of the packet.
  // Every port gets the same flit and only its valid is steered.
  reg  [PORTS-1:0] route_reg;
  reg              broadcast_reg;
  wire [PORTS-1:0] route_hit;
  wire             flit_id = rx_valid && (rx_index == INDEX_ID);
  wire             id_broadcast = (rx_flit == TAN_ID_BROADCAST);
  wire [PORTS-1:0] route_first = id_broadcast ? ALL_PORTS : route_hit;
  wire [PORTS-1:0] route = (rx_index == INDEX_ID) ? route_first : route_reg;

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_route
      if (PORT_LOW[p*ID_BITS+:ID_BITS] == {ID_BITS{1'b0}}) begin : g_from_zero
        assign route_hit[p] = (rx_flit <= PORT_HIGH[p*ID_BITS+:ID_BITS]);
      end else begin : g_range
        assign route_hit[p] = (rx_flit >= PORT_LOW[p*ID_BITS+:ID_BITS]) &&
            (rx_flit <= PORT_HIGH[p*ID_BITS+:ID_BITS]);
      end
    end
  endgenerate

  assign dn_valid = {PORTS{rx_valid}} & route;

  always @(posedge clk) begin
    if (!rst_n) begin
      route_reg     <= {PORTS{1'b0}};
      broadcast_reg <= 1'b0;
    end else if (flit_id) begin
      route_reg     <= route_first;
      broadcast_reg <= id_broadcast;
    end
  end

  // ---------------------------------------------------------------- broadcast merge
  // A broadcast REG_RSP from a child is popped here and never offered upward.
  reg [PORTS-1:0] pending_reg;
  reg [PORTS-1:0] pending_next;
  reg merged_valid_reg;
  reg merged_error_reg;
  wire [PORTS-1:0] consume;
  wire [PORTS-1:0] consume_error;
  wire merged_taken;

  wire             broadcast_request = rx_valid && (rx_index == INDEX_HEADER) && broadcast_reg &&
      (rx_flit[TAN_PKT_TYPE_LSB-TAN_FLIT_BITS+:2] == TAN_REG_REQ);

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_consume
      assign consume[p] = rsp_valid[p] &&
          (rsp_packet[p*RSP_BITS+TAN_PKT_ID_LSB+:ID_BITS] == TAN_ID_BROADCAST);
      assign consume_error[p] = consume[p] && rsp_packet[p*RSP_BITS+TAN_PKT_FLAG];
    end
  endgenerate

  always @* begin
    if (broadcast_request) begin
      pending_next = ALL_PORTS;
    end else begin
      pending_next = pending_reg & ~consume;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg      <= {PORTS{1'b0}};
      merged_valid_reg <= 1'b0;
      merged_error_reg <= 1'b0;
    end else begin
      pending_reg <= pending_next;
      if (merged_taken) begin
        merged_valid_reg <= 1'b0;
      end else if ((pending_reg != {PORTS{1'b0}}) && (pending_next == {PORTS{1'b0}})) begin
        merged_valid_reg <= 1'b1;
      end
      if (broadcast_request) begin
        merged_error_reg <= 1'b0;
      end else begin
        merged_error_reg <= merged_error_reg | (|consume_error);
      end
    end
  end

  // ---------------------------------------------------------------- up sources
  // Each class has its own round-robin pointer, and the classes alternate
  // when both have a packet, so a request waits for at most one packet from
  // every other port and the responses between them. Source 2p is port p's
  // request buffer, 2p+1 its response buffer, and the last source is the
  // merged broadcast response.
  wire [PORTS-1:0] req_eligible = req_valid & {PORTS{tx_credit[TAN_CLASS_REQ]}};
  wire [  PORTS:0] rsp_eligible = {merged_valid_reg, rsp_valid & ~consume} &
      {(PORTS + 1) {tx_credit[TAN_CLASS_RSP]}};

  // ---------------------------------------------------------------- round robin
  // The offer is held while the parent end is busy, so tx_packet is stable
  // from the first offer to the handshake. The held source stays eligible
  // because its buffer and its class credit only go at the handshake.
  reg [PORTS-1:0] req_above_reg;
  reg [PORTS:0] rsp_above_reg;
  reg last_request_reg;
  reg hold_reg;
  reg [SOURCES-1:0] hold_grant_reg;
  reg [PORTS-1:0] req_above_next;
  reg [PORTS:0] rsp_above_next;
  wire [PORTS-1:0] req_masked = req_eligible & req_above_reg;
  wire [PORTS:0] rsp_masked = rsp_eligible & rsp_above_reg;
  wire [PORTS-1:0] req_first_above = req_masked & (~req_masked + 1'b1);
  wire [PORTS-1:0] req_first_any = req_eligible & (~req_eligible + 1'b1);
  wire [PORTS:0] rsp_first_above = rsp_masked & (~rsp_masked + 1'b1);
  wire [PORTS:0] rsp_first_any = rsp_eligible & (~rsp_eligible + 1'b1);
  wire [PORTS-1:0] req_pick = (req_masked != {PORTS{1'b0}}) ? req_first_above : req_first_any;
  wire [PORTS:0] rsp_pick = (rsp_masked != {(PORTS + 1) {1'b0}}) ? rsp_first_above : rsp_first_any;
  wire req_any = (req_eligible != {PORTS{1'b0}});
  wire rsp_any = (rsp_eligible != {(PORTS + 1) {1'b0}});
  wire pick_response = rsp_any && (!req_any || last_request_reg);
  wire [SOURCES-1:0] pick;
  wire [SOURCES-1:0] grant = hold_reg ? hold_grant_reg : pick;
  wire [PORTS-1:0] req_grant;
  wire [PORTS:0] rsp_grant;
  wire take = tx_valid && tx_ready;
  integer s;

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_pick
      assign pick[2*p]    = !pick_response && req_pick[p];
      assign pick[2*p+1]  = pick_response && rsp_pick[p];
      assign req_grant[p] = grant[2*p];
      assign rsp_grant[p] = grant[2*p+1];
    end
  endgenerate

  assign pick[MERGED]     = pick_response && rsp_pick[PORTS];
  assign rsp_grant[PORTS] = grant[MERGED];
  assign tx_valid         = req_any || rsp_any;

  always @* begin
    req_above_next[0] = 1'b0;
    for (s = 1; s < PORTS; s = s + 1) begin
      req_above_next[s] = req_above_next[s-1] | req_grant[s-1];
    end
    rsp_above_next[0] = 1'b0;
    for (s = 1; s <= PORTS; s = s + 1) begin
      rsp_above_next[s] = rsp_above_next[s-1] | rsp_grant[s-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_above_reg    <= {PORTS{1'b0}};
      rsp_above_reg    <= {(PORTS + 1) {1'b0}};
      last_request_reg <= 1'b0;
      hold_reg         <= 1'b0;
      hold_grant_reg   <= {SOURCES{1'b0}};
    end else begin
      if (take && (req_grant != {PORTS{1'b0}})) begin
        req_above_reg    <= req_above_next;
        last_request_reg <= 1'b1;
      end
      if (take && (rsp_grant != {(PORTS + 1) {1'b0}})) begin
        rsp_above_reg    <= rsp_above_next;
        last_request_reg <= 1'b0;
      end
      hold_reg       <= tx_valid && !tx_ready;
      hold_grant_reg <= grant;
    end
  end

  // ---------------------------------------------------------------- packet mux
  // One AND-OR over the buffers, at the response width because requests are
  // shorter and the merged response carries zero data.
  reg     [RSP_BITS-1:0] packet_any;
  integer                k;

  always @* begin
    packet_any = {RSP_BITS{1'b0}};
    for (k = 0; k < PORTS; k = k + 1) begin
      packet_any = packet_any |
          ({RSP_BITS{grant[2*k]}} & {{(RSP_BITS - REQ_BITS) {1'b0}},
                                     req_packet[k*REQ_BITS+:REQ_BITS]}) |
          ({RSP_BITS{grant[2*k+1]}} & rsp_packet[k*RSP_BITS+:RSP_BITS]);
    end
    packet_any[TAN_PKT_ID_LSB+:ID_BITS] = packet_any[TAN_PKT_ID_LSB+:ID_BITS] |
        ({ID_BITS{grant[MERGED]}} & TAN_ID_BROADCAST);
    packet_any[TAN_PKT_TYPE_LSB+:2] = packet_any[TAN_PKT_TYPE_LSB+:2] |
        ({2{grant[MERGED]}} & TAN_REG_RSP);
    packet_any[TAN_PKT_FLAG] = packet_any[TAN_PKT_FLAG] | (grant[MERGED] & merged_error_reg);
  end

  assign tx_packet = {{(TAN_PKT_BITS - RSP_BITS) {1'b0}}, packet_any};

  // ---------------------------------------------------------------- pops
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_pop
      assign req_pop[p] = take && grant[2*p];
      assign rsp_pop[p] = (take && grant[2*p+1]) || consume[p];
    end
  endgenerate

  assign merged_taken = take && grant[MERGED];

endmodule

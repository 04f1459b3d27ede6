// =============================================================================
// hb_tan_hub_checker.sv : hub routing, credit and merge assertions
// =============================================================================

module hb_tan_hub_checker #(
    parameter int                 PORTS     = 4,
    parameter logic [PORTS*8-1:0] PORT_LOW  = 32'h0302_0100,
    parameter logic [PORTS*8-1:0] PORT_HIGH = 32'h0302_0100
) (
    input logic clk,
    input logic rst_n,

    // parent link
    input logic       s_up_valid,
    input logic [7:0] s_up_flit,
    input logic [1:0] s_up_credit,
    input logic       s_irq,
    input logic       s_ready,

    // child links
    input logic [  PORTS-1:0] m_dn_valid,
    input logic [PORTS*8-1:0] m_dn_flit,
    input logic [  PORTS-1:0] m_up_valid,
    // Only the type bits of flit 1 are followed on the child links.
    // verilator lint_off UNUSEDSIGNAL
    input logic [PORTS*8-1:0] m_up_flit,
    // verilator lint_on UNUSEDSIGNAL
    input logic [PORTS*2-1:0] m_up_credit,
    input logic [  PORTS-1:0] m_irq,
    input logic [  PORTS-1:0] m_ready,

    // routing, merge and arbitration inside hb_tan_hub
    input logic             rx_valid,
    input logic [      7:0] rx_flit,
    input logic [      2:0] rx_index,
    input logic [PORTS-1:0] dn_valid,
    input logic [PORTS-1:0] req_valid,
    input logic [PORTS-1:0] req_pop,
    input logic [PORTS-1:0] rsp_valid,
    input logic [PORTS-1:0] rsp_pop,
    input logic [PORTS-1:0] consume,
    input logic [PORTS-1:0] pending_reg,
    input logic             merged_valid_reg,
    input logic             merged_taken,
    input logic             broadcast_request,
    input logic             tx_valid,
    input logic             tx_ready,
    input logic [     63:0] tx_packet,
    input logic [      1:0] tx_credit,
    input logic [PORTS-1:0] req_eligible,
    input logic [  PORTS:0] rsp_eligible,
    input logic [2*PORTS:0] grant,
    input logic             take
);

  localparam int SOURCES = 2 * PORTS + 1;
  localparam int MERGED = 2 * PORTS;
  localparam logic [7:0] ID_BROADCAST = 8'd254;
  localparam logic [1:0] TYPE_FUSE_REQ = 2'd2;
  localparam int LEN_FUSE_REQ = 4;
  localparam int LEN_REG_RSP = 6;

  logic [SOURCES-1:0] eligible;

  for (genvar s = 0; s < PORTS; s++) begin : g_eligible
    assign eligible[2*s]   = req_eligible[s];
    assign eligible[2*s+1] = rsp_eligible[s];
  end

  assign eligible[MERGED] = rsp_eligible[PORTS];

  function automatic logic [PORTS-1:0] ports_of(input logic [7:0] id);
    for (int p = 0; p < PORTS; p++) begin
      ports_of[p] = (id == ID_BROADCAST) || ((id >= PORT_LOW[p*8+:8]) && (id <= PORT_HIGH[p*8+:8]));
    end
  endfunction

  function automatic int up_length(input logic [1:0] packet_type);
    return (packet_type == TYPE_FUSE_REQ) ? LEN_FUSE_REQ : LEN_REG_RSP;
  endfunction

  // ---------------------------------------------------------------- down routing
  logic [PORTS-1:0] route_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_seen_reg <= '0;
    end else if (rx_valid && rx_index == 3'd0) begin
      route_seen_reg <= ports_of(rx_flit);
    end
  end

  a_dn_route_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_valid && rx_index == 3'd0) |-> (dn_valid == ports_of(
      rx_flit
  )));

  a_dn_route_rest :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_index != 3'd0) |-> (dn_valid == (rx_valid ? route_seen_reg : '0)));

  for (genvar p = 0; p < PORTS; p++) begin : g_dn
    a_dn_forward :
    assert property (@(posedge clk) disable iff (!rst_n)
        dn_valid[p] |=> (m_dn_valid[p] && m_dn_flit[p*8+:8] == $past(
        rx_flit
    )));

    a_dn_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) !dn_valid[p] |=> !m_dn_valid[p]);
  end

  // ---------------------------------------------------------------- child buffers and credits
  // A class is outstanding from flit 1 of a packet on a child link until the
  // hub returns that class's credit.
  for (genvar p = 0; p < PORTS; p++) begin : g_child
    logic [2:0] index_reg;
    logic [2:0] length_reg;
    logic [1:0] outstanding_reg;
    logic       header;
    logic       header_class;

    assign header = m_up_valid[p] && index_reg == 3'd1;
    assign header_class = m_up_flit[p*8];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        index_reg  <= 3'd0;
        length_reg <= 3'd4;
      end else if (m_up_valid[p]) begin
        if (index_reg == 3'd1) begin
          length_reg <= 3'(up_length(m_up_flit[p*8+:2]));
          index_reg  <= 3'd2;
        end else if (index_reg != 3'd0 && index_reg == length_reg - 3'd1) begin
          index_reg <= 3'd0;
        end else begin
          index_reg <= index_reg + 3'd1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding_reg <= 2'b00;
      end else begin
        for (int c = 0; c < 2; c++) begin
          if (header && header_class == 1'(c)) begin
            outstanding_reg[c] <= 1'b1;
          end else if (m_up_credit[p*2+c]) begin
            outstanding_reg[c] <= 1'b0;
          end
        end
      end
    end

    a_child_up_type :
    assert property (@(posedge clk) disable iff (!rst_n) header |-> m_up_flit[p*8+1]);

    a_child_holds_credit :
    assert property (@(posedge clk) disable iff (!rst_n) header |-> !outstanding_reg[header_class]);

    a_req_credit_earned :
    assert property (@(posedge clk) disable iff (!rst_n) m_up_credit[p*2] |-> outstanding_reg[0]);

    a_rsp_credit_earned :
    assert property (@(posedge clk) disable iff (!rst_n) m_up_credit[p*2+1] |-> outstanding_reg[1]);

    a_req_credit_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) m_up_credit[p*2] |=> !m_up_credit[p*2]);

    a_rsp_credit_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_up_credit[p*2+1] |=> !m_up_credit[p*2+1]);

    a_req_buffer_owned :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[p] |-> outstanding_reg[0]);

    a_rsp_buffer_owned :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[p] |-> outstanding_reg[1]);

    a_req_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) req_pop[p] |-> req_valid[p]);

    a_rsp_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_pop[p] |-> rsp_valid[p]);

    a_rsp_pop_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(consume[p] && take && grant[2*p+1]));

    // -------------------------------------------------------------- merge bits
    a_pending_set :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        pending_reg[p]
    ) |-> $past(
        broadcast_request
    ));

    a_pending_clear :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        pending_reg[p]
    ) |-> $past(
        consume[p] || !rst_n
    ));

    a_consume_pending :
    assert property (@(posedge clk) disable iff (!rst_n) consume[p] |-> pending_reg[p]);
  end

  // ---------------------------------------------------------------- merge
  a_broadcast_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      broadcast_request |-> (pending_reg == '0 && !merged_valid_reg));

  a_merged_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      merged_valid_reg
  ) |-> (pending_reg == '0 && $past(
      pending_reg != '0
  )));

  a_merged_once :
  assert property (@(posedge clk) disable iff (!rst_n) merged_taken |=> !merged_valid_reg);

  a_broadcast_not_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take && tx_packet[7:0] == ID_BROADCAST) |-> grant[MERGED]);

  // ---------------------------------------------------------------- arbitration
  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> ($onehot(
      grant
  ) && (grant & eligible) != '0));

  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_valid && !tx_ready) |=> (tx_valid && $stable(
      grant
  ) && $stable(
      tx_packet
  )));

  a_up_type :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> tx_packet[9]);

  // A buffer that holds a packet is granted before every other source of
  // its class has gone twice.
  for (genvar s = 0; s < SOURCES; s++) begin : g_fair
    localparam logic SOURCE_CLASS = (s == MERGED) ? 1'b1 : 1'(s % 2);
    localparam int CLASS_SOURCES = SOURCE_CLASS ? PORTS + 1 : PORTS;
    logic [7:0] passed_reg;
    logic       waiting;

    assign waiting = (s == MERGED) ? merged_valid_reg :
        (s % 2 == 0) ? req_valid[s/2] : (rsp_valid[s/2] && !consume[s/2]);

    always_ff @(posedge clk) begin
      if (!rst_n || !waiting || (take && grant[s])) begin
        passed_reg <= 8'd0;
      end else if (take && tx_packet[8] == SOURCE_CLASS) begin
        passed_reg <= passed_reg + 8'd1;
      end
    end

    a_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n) passed_reg < 8'(CLASS_SOURCES));
  end

  // ---------------------------------------------------------------- parent credits
  logic [1:0] up_outstanding_reg;
  logic       take_class;

  assign take_class = tx_packet[8];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_outstanding_reg <= 2'b00;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (take && take_class == 1'(c)) begin
          up_outstanding_reg[c] <= 1'b1;
        end else if (s_up_credit[c]) begin
          up_outstanding_reg[c] <= 1'b0;
        end
      end
    end
  end

  a_take_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> (tx_credit[take_class] && !up_outstanding_reg[take_class]));

  a_parent_credit_earned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_up_credit & ~up_outstanding_reg) == 2'b00);

  // ---------------------------------------------------------------- up link stream
  // Every packet taken goes out whole, flit by flit in consecutive cycles,
  // before the next one starts.
  logic        taken_reg;
  logic [47:0] taken_packet_reg;
  logic        sending_reg;
  logic [47:0] sending_packet_reg;
  logic [ 2:0] sending_index_reg;
  logic [ 2:0] sending_last_reg;
  logic [ 7:0] expected_flit;

  assign expected_flit = sending_reg ? sending_packet_reg[sending_index_reg*8+:8] :
      taken_packet_reg[7:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_reg   <= 1'b0;
      sending_reg <= 1'b0;
    end else begin
      if (s_up_valid && !sending_reg) begin
        sending_reg        <= 1'b1;
        sending_packet_reg <= taken_packet_reg;
        sending_index_reg  <= 3'd1;
        sending_last_reg   <= 3'(up_length(taken_packet_reg[9:8]) - 1);
      end else if (s_up_valid) begin
        sending_reg       <= (sending_index_reg != sending_last_reg);
        sending_index_reg <= sending_index_reg + 3'd1;
      end
      if (take) begin
        taken_reg        <= 1'b1;
        taken_packet_reg <= tx_packet[47:0];
      end else if (s_up_valid && !sending_reg) begin
        taken_reg <= 1'b0;
      end
    end
  end

  a_take_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> (!taken_reg && (!sending_reg || sending_index_reg == sending_last_reg)));

  a_up_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (s_up_valid && !sending_reg) |-> taken_reg);

  a_up_flit :
  assert property (@(posedge clk) disable iff (!rst_n) s_up_valid |-> (s_up_flit == expected_flit));

  a_up_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) sending_reg |-> s_up_valid);

  // ---------------------------------------------------------------- sidebands
  logic [1:0] settle_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_reg <= 2'd0;
    end else if (settle_reg != 2'd3) begin
      settle_reg <= settle_reg + 2'd1;
    end
  end

  a_irq_or :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_reg == 2'd3) |-> (s_irq == $past(
      |m_irq, 2
  )));

  a_ready_and :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_reg == 2'd3) |-> (s_ready == $past(
      &m_ready, 2
  )));

  // ---------------------------------------------------------------- cover
  c_broadcast_merged :
  cover property (@(posedge clk) disable iff (!rst_n) merged_taken);

  c_both_classes_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready && (req_valid != '0) && (rsp_valid != '0));

endmodule

bind hb_tan_hub hb_tan_hub_checker #(
    .PORTS    (PORTS),
    .PORT_LOW (PORT_LOW),
    .PORT_HIGH(PORT_HIGH)
) u_hb_tan_hub_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_up_valid       (s_up_valid),
    .s_up_flit        (s_up_flit),
    .s_up_credit      (s_up_credit),
    .s_irq            (s_irq),
    .s_ready          (s_ready),
    .m_dn_valid       (m_dn_valid),
    .m_dn_flit        (m_dn_flit),
    .m_up_valid       (m_up_valid),
    .m_up_flit        (m_up_flit),
    .m_up_credit      (m_up_credit),
    .m_irq            (m_irq),
    .m_ready          (m_ready),
    .rx_valid         (rx_valid),
    .rx_flit          (rx_flit),
    .rx_index         (rx_index),
    .dn_valid         (dn_valid),
    .req_valid        (req_valid),
    .req_pop          (req_pop),
    .rsp_valid        (rsp_valid),
    .rsp_pop          (rsp_pop),
    .consume          (consume),
    .pending_reg      (pending_reg),
    .merged_valid_reg (merged_valid_reg),
    .merged_taken     (merged_taken),
    .broadcast_request(broadcast_request),
    .tx_valid         (tx_valid),
    .tx_ready         (tx_ready),
    .tx_packet        (tx_packet),
    .tx_credit        (tx_credit),
    .req_eligible     (req_eligible),
    .rsp_eligible     (rsp_eligible),
    .grant            (grant),
    .take             (take)
);

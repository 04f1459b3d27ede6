// =============================================================================
// hb_tan_link_parent_checker.sv : link parent end assertions
// =============================================================================

module hb_tan_link_parent_checker (
    input logic clk,
    input logic rst_n,

    // Every port of the unit is brought in, and not all of them are checked.
    // verilator lint_off UNUSEDSIGNAL
    input logic       m_dn_valid,
    input logic [7:0] m_dn_flit,
    input logic       m_up_valid,
    input logic [7:0] m_up_flit,
    input logic [1:0] m_up_credit,
    input logic       m_irq,
    input logic       m_ready,

    input logic        tx_valid,
    input logic [ 7:0] tx_flit,
    input logic        rx_req_valid,
    input logic [31:0] rx_req_packet,
    input logic        rx_req_pop,
    input logic        rx_rsp_valid,
    input logic [47:0] rx_rsp_packet,
    input logic        rx_rsp_pop,
    input logic        irq,
    input logic        ready
    // verilator lint_on UNUSEDSIGNAL
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_tan_defs.vh"
  // verilator lint_on UNUSEDPARAM

  function automatic logic [2:0] final_index(input logic [2:0] header);
    case (header[1:0])
      TAN_REG_REQ:  return header[2] ? 3'd7 : 3'd3;
      TAN_FUSE_RSP: return 3'd5;
      TAN_FUSE_REQ: return 3'd3;
      default:      return 3'd5;
    endcase
  endfunction

  // ---------------------------------------------------------------- down monitor
  logic [2:0] dn_index_reg;
  logic [2:0] dn_final_reg;
  logic       dn_last;
  logic       dn_header;

  assign dn_header = m_dn_valid && (dn_index_reg == 3'd1);
  assign dn_last   = m_dn_valid && (dn_index_reg > 3'd1) && (dn_index_reg == dn_final_reg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn_index_reg <= 3'd0;
    end else begin
      dn_index_reg <= (!m_dn_valid || dn_last) ? 3'd0 : dn_index_reg + 3'd1;
    end
    if (dn_header) dn_final_reg <= final_index(m_dn_flit[2:0]);
  end

  a_dn_packet_type :
  assert property (@(posedge clk) disable iff (!rst_n) dn_header |-> !m_dn_flit[1]);

  a_dn_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) (m_dn_valid && !dn_last) |=> m_dn_valid);

  a_dn_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (m_dn_valid == $past(
      tx_valid
  )) && (!m_dn_valid || m_dn_flit == $past(
      tx_flit
  )));

  // ---------------------------------------------------------------- up monitor
  logic [2:0] up_index_reg;
  logic [2:0] up_final_reg;
  logic [1:0] model_credit_reg;
  logic       up_last;
  logic       up_header;
  logic       up_class;

  assign up_header = m_up_valid && (up_index_reg == 3'd1);
  assign up_class  = m_up_flit[0];
  assign up_last   = m_up_valid && (up_index_reg > 3'd1) && (up_index_reg == up_final_reg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_index_reg     <= 3'd0;
      model_credit_reg <= 2'b11;
    end else begin
      up_index_reg <= (!m_up_valid || up_last) ? 3'd0 : up_index_reg + 3'd1;
      for (int c = 0; c < 2; c++) begin
        if (up_header && up_class == c[0]) model_credit_reg[c] <= 1'b0;
        if (m_up_credit[c]) model_credit_reg[c] <= 1'b1;
      end
    end
    if (up_header) up_final_reg <= final_index(m_up_flit[2:0]);
  end

  a_up_start_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) up_header |-> model_credit_reg[up_class]);

  a_up_packet_type :
  assert property (@(posedge clk) disable iff (!rst_n) up_header |-> m_up_flit[1]);

  a_up_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) (m_up_valid && !up_last) |=> m_up_valid);

  // ---------------------------------------------------------------- credits
  a_credit_at_most_one_0 :
  assert property (@(posedge clk) disable iff (!rst_n) m_up_credit[0] |-> !model_credit_reg[0]);

  a_credit_at_most_one_1 :
  assert property (@(posedge clk) disable iff (!rst_n) m_up_credit[1] |-> !model_credit_reg[1]);

  a_credit_pulse_0 :
  assert property (@(posedge clk) disable iff (!rst_n) m_up_credit[0] |-> $past(
      rx_req_pop && rx_req_valid
  ));

  a_credit_pulse_1 :
  assert property (@(posedge clk) disable iff (!rst_n) m_up_credit[1] |-> $past(
      rx_rsp_pop && rx_rsp_valid
  ));

  // ---------------------------------------------------------------- buffers
  a_req_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rx_req_pop |-> rx_req_valid);

  a_rsp_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rx_rsp_pop |-> rx_rsp_valid);

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_req_valid && $past(
      rx_req_valid && !rx_req_pop
  )) |-> $stable(
      rx_req_packet
  ));

  a_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_rsp_valid && $past(
      rx_rsp_valid && !rx_rsp_pop
  )) |-> $stable(
      rx_rsp_packet
  ));

  // A packet of a class reaches the input flop only while its buffer is free.
  a_req_arrives_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (up_header && up_class == 1'b0) |-> !rx_req_valid);

  a_rsp_arrives_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (up_header && up_class == 1'b1) |-> !rx_rsp_valid);

  a_req_packet_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_req_valid |-> rx_req_packet[9:8] == TAN_FUSE_REQ);

  a_rsp_packet_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_rsp_valid |-> rx_rsp_packet[9:8] == TAN_REG_RSP);

  // ---------------------------------------------------------------- sidebands
  a_sidebands_captured :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (irq == $past(
      m_irq
  )) && (ready == $past(
      m_ready
  )));

  // ---------------------------------------------------------------- cover
  c_both_buffers_full :
  cover property (@(posedge clk) disable iff (!rst_n) rx_req_valid && rx_rsp_valid);

  c_up_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) up_last ##1 m_up_valid);

endmodule

bind hb_tan_link_parent hb_tan_link_parent_checker u_hb_tan_link_parent_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_dn_valid   (m_dn_valid),
    .m_dn_flit    (m_dn_flit),
    .m_up_valid   (m_up_valid),
    .m_up_flit    (m_up_flit),
    .m_up_credit  (m_up_credit),
    .m_irq        (m_irq),
    .m_ready      (m_ready),
    .tx_valid     (tx_valid),
    .tx_flit      (tx_flit),
    .rx_req_valid (rx_req_valid),
    .rx_req_packet(rx_req_packet),
    .rx_req_pop   (rx_req_pop),
    .rx_rsp_valid (rx_rsp_valid),
    .rx_rsp_packet(rx_rsp_packet),
    .rx_rsp_pop   (rx_rsp_pop),
    .irq          (irq),
    .ready        (ready)
);

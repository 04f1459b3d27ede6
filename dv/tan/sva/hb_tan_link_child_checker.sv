// =============================================================================
// hb_tan_link_child_checker.sv : link child end assertions
// =============================================================================

module hb_tan_link_child_checker (
    input logic clk,
    input logic rst_n,

    // Every port of the unit is brought in, and not all of them are checked.
    // verilator lint_off UNUSEDSIGNAL
    input logic       s_dn_valid,
    input logic [7:0] s_dn_flit,
    input logic       s_up_valid,
    input logic [7:0] s_up_flit,
    input logic [1:0] s_up_credit,
    input logic       s_irq,
    input logic       s_ready,

    input logic        tx_valid,
    input logic [63:0] tx_packet,
    input logic        tx_ready,
    input logic [ 1:0] tx_credit,
    input logic        rx_valid,
    input logic [ 7:0] rx_flit,
    input logic [ 2:0] rx_index,
    input logic        rx_last,
    input logic        rx_packet_valid,
    input logic [63:0] rx_packet,
    input logic        irq,
    input logic        ready,

    // credits inside the end
    input logic [1:0] credit_reg,
    input logic [1:0] returned_reg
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

  // ---------------------------------------------------------------- up monitor
  logic [2:0] up_index_reg;
  logic [2:0] up_final_reg;
  logic [1:0] model_credit_reg;
  logic       up_last;
  logic       up_header;
  logic       up_class;

  assign up_header = s_up_valid && (up_index_reg == 3'd1);
  assign up_class  = s_up_flit[0];
  assign up_last   = s_up_valid && (up_index_reg > 3'd1) && (up_index_reg == up_final_reg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_index_reg     <= 3'd0;
      model_credit_reg <= 2'b11;
    end else begin
      up_index_reg <= (!s_up_valid || up_last) ? 3'd0 : up_index_reg + 3'd1;
      for (int c = 0; c < 2; c++) begin
        if (up_header && up_class == c[0]) model_credit_reg[c] <= 1'b0;
        if (s_up_credit[c]) model_credit_reg[c] <= 1'b1;
      end
    end
    if (up_header) up_final_reg <= final_index(s_up_flit[2:0]);
  end

  // a packet starts only with its class credit, whole and in consecutive cycles
  a_up_start_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) up_header |-> model_credit_reg[up_class]);

  a_up_packet_type :
  assert property (@(posedge clk) disable iff (!rst_n) up_header |-> s_up_flit[1]);

  a_up_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) (s_up_valid && !up_last) |=> s_up_valid);

  // ---------------------------------------------------------------- credits
  a_credit_return_when_used_0 :
  assert property (@(posedge clk) disable iff (!rst_n) s_up_credit[0] |-> !model_credit_reg[0]);

  a_credit_return_when_used_1 :
  assert property (@(posedge clk) disable iff (!rst_n) s_up_credit[1] |-> !model_credit_reg[1]);

  a_credit_at_most_one :
  assert property (@(posedge clk) disable iff (!rst_n) (returned_reg & credit_reg) == 2'b00);

  a_credit_matches_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s_up_valid |-> (tx_credit == model_credit_reg));

  a_tx_up_packet :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> tx_packet[9]);

  // ---------------------------------------------------------------- down
  a_dn_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_valid && !rx_last) |=> rx_valid);

  a_dn_index_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_valid && !rx_last) |=> (rx_index == $past(
      rx_index
  ) + 3'd1));

  a_dn_packet_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) rx_packet_valid |-> $past(rx_last));

  a_dn_packet_flit :
  assert property (@(posedge clk) disable iff (!rst_n) rx_packet_valid |-> (rx_packet[$past(
      rx_index
  )*8+:8] == $past(
      rx_flit
  )));

  // ---------------------------------------------------------------- sidebands
  a_sidebands_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (s_irq == $past(
      irq
  )) && (s_ready == $past(
      ready
  )));

  // ---------------------------------------------------------------- cover
  c_up_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) up_last ##1 s_up_valid);

  c_dn_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) rx_last ##1 rx_valid);

endmodule

bind hb_tan_link_child hb_tan_link_child_checker u_hb_tan_link_child_checker (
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
    .irq            (irq),
    .ready          (ready),
    .credit_reg     (credit_reg),
    .returned_reg   (returned_reg)
);

// =============================================================================
// hb_tan_leaf_checker.sv : leaf APB and fuse port assertions
// =============================================================================

module hb_tan_leaf_checker #(
    parameter int LEAF_ID        = 0,
    parameter int FUSE_ADDR_BITS = 10
) (
    input logic clk,
    input logic rst_n,

    // Every port of the unit is brought in, and not all of them are checked.
    // verilator lint_off UNUSEDSIGNAL
    input logic       s_dn_valid,
    input logic [7:0] s_dn_flit,
    input logic       s_up_valid,
    input logic [7:0] s_up_flit,
    input logic [1:0] s_up_credit,

    input logic ctrl_rst_n,

    input logic        m_apb_psel,
    input logic        m_apb_penable,
    input logic        m_apb_pwrite,
    input logic [11:0] m_apb_paddr,
    input logic [31:0] m_apb_pwdata,
    input logic [ 3:0] m_apb_pstrb,
    input logic [ 2:0] m_apb_pprot,
    input logic [31:0] m_apb_prdata,
    input logic        m_apb_pready,
    input logic        m_apb_pslverr,

    input logic                      s_fuse_read,
    input logic [FUSE_ADDR_BITS-6:0] s_fuse_addr,
    input logic [              31:0] s_fuse_rdata,
    input logic                      s_fuse_prog,
    input logic [FUSE_ADDR_BITS-1:0] s_fuse_prog_addr,
    input logic                      s_fuse_wait,

    // register side state, fuse arming and link readiness inside the leaf
    input logic [1:0] apb_state_reg,
    input logic       armed_reg,
    input logic       tx_ready
    // verilator lint_on UNUSEDSIGNAL
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_tan_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam logic [7:0] ID = 8'(LEAF_ID);

  function automatic logic [2:0] final_index(input logic [2:0] header);
    case (header[1:0])
      TAN_REG_REQ:  return header[2] ? 3'd7 : 3'd3;
      TAN_FUSE_RSP: return 3'd5;
      TAN_FUSE_REQ: return 3'd3;
      default:      return 3'd5;
    endcase
  endfunction

  // ---------------------------------------------------------------- link monitors
  logic [2:0] dn_index_reg;
  logic [2:0] dn_final_reg;
  logic [7:0] dn_id_reg;
  logic [1:0] dn_type_reg;
  logic       dn_last;
  logic [2:0] up_index_reg;
  logic [2:0] up_final_reg;
  logic       up_last;
  logic       up_header;

  assign dn_last   = s_dn_valid && (dn_index_reg > 3'd1) && (dn_index_reg == dn_final_reg);
  assign up_header = s_up_valid && (up_index_reg == 3'd1);
  assign up_last   = s_up_valid && (up_index_reg > 3'd1) && (up_index_reg == up_final_reg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn_index_reg <= 3'd0;
      up_index_reg <= 3'd0;
    end else begin
      dn_index_reg <= (!s_dn_valid || dn_last) ? 3'd0 : dn_index_reg + 3'd1;
      up_index_reg <= (!s_up_valid || up_last) ? 3'd0 : up_index_reg + 3'd1;
    end
    if (s_dn_valid && dn_index_reg == 3'd0) dn_id_reg <= s_dn_flit;
    if (s_dn_valid && dn_index_reg == 3'd1) begin
      dn_final_reg <= final_index(s_dn_flit[2:0]);
      dn_type_reg  <= s_dn_flit[1:0];
    end
    if (up_header) up_final_reg <= final_index(s_up_flit[2:0]);
  end

  // ---------------------------------------------------------------- fuse requests
  logic fuse_flight_reg;
  logic fuse_sent;
  logic fuse_answered;

  assign fuse_sent = up_header && (s_up_flit[1:0] == TAN_FUSE_REQ);
  assign fuse_answered = dn_last && (dn_type_reg == TAN_FUSE_RSP) && (dn_id_reg == ID);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fuse_flight_reg <= 1'b0;
    end else if (fuse_sent) begin
      fuse_flight_reg <= 1'b1;
    end else if (fuse_answered) begin
      fuse_flight_reg <= 1'b0;
    end
  end

  a_one_fuse_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_sent |-> !fuse_flight_reg);

  a_fuse_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_answered |-> fuse_flight_reg);

  a_fuse_request_identifier :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_sent |-> $past(s_up_flit) == ID);

  // ---------------------------------------------------------------- fuse port
  logic fuse_request;

  assign fuse_request = (s_fuse_read || s_fuse_prog) && ctrl_rst_n;

  a_wait_in_reset :
  assert property (@(posedge clk) !rst_n |-> s_fuse_wait);

  // A controller reset counts as a dropped request.
  a_wait_low_only_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) !s_fuse_wait |-> $past(fuse_request));

  a_wait_low_until_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!s_fuse_wait && fuse_request) |=> !s_fuse_wait);

  // A request held through a network reset counts as a new access.
  a_request_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(!rst_n) |-> armed_reg);

  a_rdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (!s_fuse_wait && $past(
      !s_fuse_wait
  )) |-> $stable(
      s_fuse_rdata
  ));

  // ---------------------------------------------------------------- APB
  a_apb_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_apb_psel && !m_apb_penable);

  a_no_transfer_in_ctrl_reset :
  assert property (@(posedge clk) disable iff (!rst_n) m_apb_psel |-> ctrl_rst_n);

  a_setup_after_ctrl_reset :
  assert property (@(posedge clk) disable iff (!rst_n) (m_apb_psel && !m_apb_penable) |-> $past(
      ctrl_rst_n
  ));

  a_penable_with_psel :
  assert property (@(posedge clk) disable iff (!rst_n) m_apb_penable |-> m_apb_psel);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) (m_apb_penable && !$past(
      m_apb_penable
  )) |-> $past(
      m_apb_psel
  ));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_apb_psel && !m_apb_penable) |=> m_apb_penable || !ctrl_rst_n);

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_apb_penable && !m_apb_pready) |=> m_apb_penable || !ctrl_rst_n);

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_apb_penable && m_apb_pready) |=> !m_apb_psel);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_apb_penable |-> $stable(
      m_apb_paddr
  ) && $stable(
      m_apb_pwrite
  ) && $stable(
      m_apb_pwdata
  ) && $stable(
      m_apb_pstrb
  ));

  a_read_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_apb_psel && !m_apb_pwrite) |-> m_apb_pstrb == 4'd0);

  a_pprot :
  assert property (@(posedge clk) disable iff (!rst_n) m_apb_pprot == 3'd0);

  // The answer goes to the link in the completion cycle, so the link must be
  // ready through the whole transfer.
  a_answer_link_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_state_reg[1] |-> tx_ready);

  // ---------------------------------------------------------------- answers
  logic       request_open_reg;
  logic [7:0] request_id_reg;
  logic       request_seen;
  logic       answer_sent;

  assign request_seen = dn_last && (dn_type_reg == TAN_REG_REQ);
  assign answer_sent  = up_header && (s_up_flit[1:0] == TAN_REG_RSP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_open_reg <= 1'b0;
    end else if (request_seen) begin
      request_open_reg <= 1'b1;
    end else if (answer_sent) begin
      request_open_reg <= 1'b0;
    end
    if (request_seen) request_id_reg <= dn_id_reg;
  end

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) answer_sent |-> request_open_reg);

  a_answer_identifier :
  assert property (@(posedge clk) disable iff (!rst_n) answer_sent |-> $past(
      s_up_flit
  ) == request_id_reg);

  a_no_transfer_without_request :
  assert property (@(posedge clk) disable iff (!rst_n) (m_apb_psel && !$past(
      m_apb_psel
  )) |-> request_open_reg);

  // ---------------------------------------------------------------- cover
  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) m_apb_penable && m_apb_pready && m_apb_pwrite);

  c_ctrl_reset_in_transfer :
  cover property (@(posedge clk) disable iff (!rst_n) $past(m_apb_psel) && !ctrl_rst_n);

  c_fuse_presented :
  cover property (@(posedge clk) disable iff (!rst_n) !s_fuse_wait);

endmodule

bind hb_tan_leaf hb_tan_leaf_checker #(
    .LEAF_ID       (LEAF_ID),
    .FUSE_ADDR_BITS(FUSE_ADDR_BITS)
) u_hb_tan_leaf_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_dn_valid      (s_dn_valid),
    .s_dn_flit       (s_dn_flit),
    .s_up_valid      (s_up_valid),
    .s_up_flit       (s_up_flit),
    .s_up_credit     (s_up_credit),
    .ctrl_rst_n      (ctrl_rst_n),
    .m_apb_psel      (m_apb_psel),
    .m_apb_penable   (m_apb_penable),
    .m_apb_pwrite    (m_apb_pwrite),
    .m_apb_paddr     (m_apb_paddr),
    .m_apb_pwdata    (m_apb_pwdata),
    .m_apb_pstrb     (m_apb_pstrb),
    .m_apb_pprot     (m_apb_pprot),
    .m_apb_prdata    (m_apb_prdata),
    .m_apb_pready    (m_apb_pready),
    .m_apb_pslverr   (m_apb_pslverr),
    .s_fuse_read     (s_fuse_read),
    .s_fuse_addr     (s_fuse_addr),
    .s_fuse_rdata    (s_fuse_rdata),
    .s_fuse_prog     (s_fuse_prog),
    .s_fuse_prog_addr(s_fuse_prog_addr),
    .s_fuse_wait     (s_fuse_wait),
    .apb_state_reg   (apb_state_reg),
    .armed_reg       (armed_reg),
    .tx_ready        (tx_ready)
);

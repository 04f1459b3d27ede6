// =============================================================================
// hb_scr_chain_mux_checker.sv : chain sharing, grant and reload-required
// =============================================================================

module hb_scr_chain_mux_checker #(
    parameter int L = 16
) (
    input logic clk,
    input logic rst_n,

    input logic ctrl_ready,
    input logic c_shift,
    input logic c_si,
    input logic c_update,
    input logic c_so,

    input logic e_request,
    input logic e_grant,
    input logic e_shift,
    input logic e_si,
    input logic e_update,
    input logic e_so,

    input logic m_chain_shift,
    input logic m_chain_si,
    input logic m_chain_update,
    input logic s_chain_so,

    input logic reload_required
);

  // ------------------------------------------------------------ engine shifts
  int   count_q;
  logic ready_seen_low_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !ctrl_ready) begin
      count_q <= 0;
    end else if (e_grant && e_shift) begin
      count_q <= (count_q + 1) % (L + 1);
    end

    if (!rst_n || !reload_required) begin
      ready_seen_low_q <= 1'b0;
    end else if (!ctrl_ready) begin
      ready_seen_low_q <= 1'b1;
    end
  end

  // ------------------------------------------------------------ grant
  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      e_grant
  ) |-> $past(
      e_request && ctrl_ready && !reload_required
  ));

  // The grant falls only after the request, except at the controller's reset.
  a_grant_falls_after_request :
  assert property (@(posedge clk) $fell(e_grant) |-> $past(!e_request || !ctrl_ready || !rst_n));

  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      e_grant && e_request && ctrl_ready |=> e_grant || !rst_n);

  a_grant_in_reset :
  assert property (@(posedge clk) !rst_n |=> !e_grant);

  // ------------------------------------------------------------ reload required
  a_reload_set_mid_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      reload_required
  ) |-> $past(
      e_grant && !e_request && ctrl_ready && count_q != 0
  ));

  a_reload_after_mid_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      e_grant && !e_request && ctrl_ready && count_q != 0 |=> reload_required || !rst_n);

  // The flag falls after the controller's reload has ended, or with the
  // controller's own reset, which starts that reload.
  a_reload_cleared_by_controller :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      reload_required
  ) |-> $past(
      !rst_n || (ctrl_ready && ready_seen_low_q)
  ));

  // ------------------------------------------------------------ routing
  a_route_shift :
  assert property (@(posedge clk) m_chain_shift == (e_grant ? e_shift : c_shift));

  a_route_si :
  assert property (@(posedge clk) m_chain_si == (e_grant ? e_si : c_si));

  a_route_update :
  assert property (@(posedge clk) m_chain_update == (e_grant ? e_update : c_update));

  a_engine_output :
  assert property (@(posedge clk) e_so == (e_grant && s_chain_so));

  a_controller_output :
  assert property (@(posedge clk) c_so == (!e_grant && s_chain_so));

endmodule

bind hb_scr_chain_mux hb_scr_chain_mux_checker #(
    .L(L)
) u_hb_scr_chain_mux_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctrl_ready     (ctrl_ready),
    .c_shift        (c_shift),
    .c_si           (c_si),
    .c_update       (c_update),
    .c_so           (c_so),
    .e_request      (e_request),
    .e_grant        (e_grant),
    .e_shift        (e_shift),
    .e_si           (e_si),
    .e_update       (e_update),
    .e_so           (e_so),
    .m_chain_shift  (m_chain_shift),
    .m_chain_si     (m_chain_si),
    .m_chain_update (m_chain_update),
    .s_chain_so     (s_chain_so),
    .reload_required(reload_required)
);

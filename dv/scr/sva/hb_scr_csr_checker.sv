// =============================================================================
// hb_scr_csr_checker.sv : APB, request and interrupt assertions
// =============================================================================

module hb_scr_csr_checker #(
    parameter int MEMORIES = 16
) (
    input logic clk,
    input logic rst_n,

    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    // Only the word offset and the command bits are looked at.
    // verilator lint_off UNUSEDSIGNAL
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    // verilator lint_on UNUSEDSIGNAL
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        irq,

    input logic init_start,
    input logic clear,
    input logic log_pop,
    input logic sw_valid,
    input logic sw_accept,

    // interrupt registers inside the unit
    input logic [7:0] irq_status_reg,
    input logic [7:0] irq_enable_reg
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_scr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  wire [9:0] index = s_apb_paddr[11:2];
  wire mapped = (index <= SCR_REG_WALK_POSITION[11:2]) ||
      ((index >= SCR_REG_BAD_SPARES[11:2]) && (int'(index) < int'(SCR_REG_BAD_SPARES[11:2]) + MEMORIES));
  wire setup_phase = s_apb_psel && !s_apb_penable;
  wire transfer_end = s_apb_psel && s_apb_penable && s_apb_pready;

  // A transfer takes effect at the edge that ends its setup phase, or in the
  // first cycle after reset for an access phase held across the reset.
  wire takes_effect = s_apb_psel && (!s_apb_penable || !s_apb_pready);
  wire log_read = !s_apb_pwrite && (index == SCR_REG_LOG_DATA[11:2]);
  wire go_write = s_apb_pwrite && (index == SCR_REG_REPAIR_REQ[11:2]) && s_apb_pwdata[31];

  // ------------------------------------------------------------ effects per transfer
  // Every completed read of LOG_DATA pops once, and nothing else pops. A
  // command bit written to CTRL gives one pulse per transfer. The flags live
  // from the pulse to the end of its transfer.
  wire ctrl_write = s_apb_pwrite && (index == SCR_REG_CTRL[11:2]);
  logic pops_reg;
  logic inits_reg;
  logic clears_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || transfer_end) begin
      pops_reg   <= 1'b0;
      inits_reg  <= 1'b0;
      clears_reg <= 1'b0;
    end else begin
      if (log_pop) pops_reg <= 1'b1;
      if (init_start) inits_reg <= 1'b1;
      if (clear) clears_reg <= 1'b1;
    end
  end

  // ------------------------------------------------------------ APB
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  a_pready_after_reset :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> s_apb_pready);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup_phase |=> s_apb_psel && s_apb_penable);

  a_unmapped_error :
  assert property (@(posedge clk) disable iff (!rst_n) transfer_end |-> s_apb_pslverr == !mapped);

  a_refused_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer_end && !s_apb_pwrite && s_apb_pslverr |-> s_apb_prdata == 32'd0);

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) log_pop |-> !pops_reg);

  a_pop_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) log_pop |-> takes_effect && log_read);

  a_read_pops :
  assert property (@(posedge clk) disable iff (!rst_n) transfer_end && log_read |-> pops_reg);

  // ------------------------------------------------------------ commands
  a_one_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_start |-> !inits_reg);

  a_init_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_start |-> takes_effect && ctrl_write && s_apb_pwdata[CTRL_INIT_CHAIN]);

  a_one_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !clears_reg);

  a_clear_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> takes_effect && ctrl_write && s_apb_pwdata[CTRL_CLEAR]);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) sw_valid && !sw_accept |=> sw_valid);

  a_request_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) sw_valid && sw_accept |=> !sw_valid);

  a_request_written :
  assert property (@(posedge clk) disable iff (!rst_n) !sw_valid ##1 sw_valid |-> $past(
      s_apb_psel && go_write
  ));

  a_accept_pending :
  assert property (@(posedge clk) disable iff (!rst_n) sw_accept |-> sw_valid);

  // ------------------------------------------------------------ interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> irq == |(irq_status_reg & irq_enable_reg));

endmodule

bind hb_scr_csr hb_scr_csr_checker #(
    .MEMORIES(MEMORIES)
) u_hb_scr_csr_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_paddr   (s_apb_paddr),
    .s_apb_pwdata  (s_apb_pwdata),
    .s_apb_prdata  (s_apb_prdata),
    .s_apb_pready  (s_apb_pready),
    .s_apb_pslverr (s_apb_pslverr),
    .irq           (irq),
    .init_start    (init_start),
    .clear         (clear),
    .log_pop       (log_pop),
    .sw_valid      (sw_valid),
    .sw_accept     (sw_accept),
    .irq_status_reg(irq_status_reg),
    .irq_enable_reg(irq_enable_reg)
);

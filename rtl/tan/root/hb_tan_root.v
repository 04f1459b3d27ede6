// =============================================================================
// hb_tan_root.v : access network root with host port and fuse server
// =============================================================================

module hb_tan_root #(
    parameter integer                 LEAVES             = 16,
    parameter integer                 FUSE_BOX_BITS      = 65536,
    parameter         [LEAVES*32-1:0] WIN_BASE           = {LEAVES{32'd0}},
    parameter         [LEAVES*32-1:0] WIN_SIZE           = {LEAVES{32'd0}},
    parameter integer                 READ_CYCLES_RESET  = 16,
    parameter integer                 PULSE_CYCLES_RESET = 64
) (
    input wire clk,
    input wire rst_n,

    output wire irq,
    output wire ready,

    // host APB
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [19:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    // PPROT is ignored by definition.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ 2:0] s_apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // child link
    output wire       m_dn_valid,
    output wire [7:0] m_dn_flit,
    input  wire       m_up_valid,
    input  wire [7:0] m_up_flit,
    output wire [1:0] m_up_credit,
    input  wire       m_irq,
    input  wire       m_ready,

    // fuse box
    output wire                             m_fuse_read,
    output wire [$clog2(FUSE_BOX_BITS)-6:0] m_fuse_addr,
    input  wire [                     31:0] s_fuse_rdata,
    output wire                             m_fuse_prog,
    output wire [$clog2(FUSE_BOX_BITS)-1:0] m_fuse_prog_addr
);

  // ------------------------------------------------------------ link end
  wire        tx_valid;
  wire [ 7:0] tx_flit;
  wire        rx_req_valid;
  wire [31:0] rx_req_packet;
  wire        rx_req_pop;
  wire        rx_rsp_valid;
  wire [47:0] rx_rsp_packet;
  wire        rx_rsp_pop;
  wire        leaf_irq;
  wire        leaf_ready;

  hb_tan_link_parent u_link (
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
      .irq          (leaf_irq),
      .ready        (leaf_ready)
  );

  // ------------------------------------------------------------ host port
  wire        reg_select;
  wire [31:0] reg_read_data;
  wire        reg_error;
  wire        request_valid;
  wire [63:0] request_packet;
  wire [ 3:0] request_length;
  wire        request_taken;

  hb_tan_root_host #(
      .LEAVES(LEAVES)
  ) u_host (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .reg_select     (reg_select),
      .reg_read_data  (reg_read_data),
      .reg_error      (reg_error),
      .request_valid  (request_valid),
      .request_packet (request_packet),
      .request_length (request_length),
      .request_taken  (request_taken),
      .response_valid (rx_rsp_valid),
      .response_packet(rx_rsp_packet),
      .response_pop   (rx_rsp_pop)
  );

  // ------------------------------------------------------------ registers
  wire [ 4:0] read_cycles;
  wire [15:0] pulse_cycles;
  wire        read_event;
  wire        pulse_event;
  wire        refuse_event;
  wire [ 7:0] refuse_id;

  hb_tan_root_regs #(
      .LEAVES            (LEAVES),
      .FUSE_BOX_BITS     (FUSE_BOX_BITS),
      .READ_CYCLES_RESET (READ_CYCLES_RESET),
      .PULSE_CYCLES_RESET(PULSE_CYCLES_RESET)
  ) u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .select      (reg_select),
      .write       (s_apb_pwrite),
      .offset      (s_apb_paddr[11:0]),
      .write_data  (s_apb_pwdata),
      .strobe      (s_apb_pstrb),
      .read_data   (reg_read_data),
      .error       (reg_error),
      .read_cycles (read_cycles),
      .pulse_cycles(pulse_cycles),
      .read_event  (read_event),
      .pulse_event (pulse_event),
      .refuse_event(refuse_event),
      .refuse_id   (refuse_id),
      .leaf_irq    (leaf_irq),
      .leaf_ready  (leaf_ready),
      .irq         (irq)
  );

  assign ready = leaf_ready;

  // ------------------------------------------------------------ fuse server
  wire        response_valid;
  wire [ 7:0] response_id;
  wire        response_refused;
  wire [31:0] response_data;
  wire        response_taken;

  hb_tan_root_fuse #(
      .LEAVES       (LEAVES),
      .FUSE_BOX_BITS(FUSE_BOX_BITS),
      .WIN_BASE     (WIN_BASE),
      .WIN_SIZE     (WIN_SIZE)
  ) u_fuse (
      .clk             (clk),
      .rst_n           (rst_n),
      .request_valid   (rx_req_valid),
      .request_packet  (rx_req_packet),
      .request_pop     (rx_req_pop),
      .read_cycles     (read_cycles),
      .pulse_cycles    (pulse_cycles),
      .response_valid  (response_valid),
      .response_id     (response_id),
      .response_refused(response_refused),
      .response_data   (response_data),
      .response_taken  (response_taken),
      .read_event      (read_event),
      .pulse_event     (pulse_event),
      .refuse_event    (refuse_event),
      .refuse_id       (refuse_id),
      .m_fuse_read     (m_fuse_read),
      .m_fuse_addr     (m_fuse_addr),
      .s_fuse_rdata    (s_fuse_rdata),
      .m_fuse_prog     (m_fuse_prog),
      .m_fuse_prog_addr(m_fuse_prog_addr)
  );

  // ------------------------------------------------------------ down sender
  hb_tan_root_send u_send (
      .clk             (clk),
      .rst_n           (rst_n),
      .request_valid   (request_valid),
      .request_packet  (request_packet),
      .request_length  (request_length),
      .request_taken   (request_taken),
      .response_valid  (response_valid),
      .response_id     (response_id),
      .response_refused(response_refused),
      .response_data   (response_data),
      .response_taken  (response_taken),
      .tx_valid        (tx_valid),
      .tx_flit         (tx_flit)
  );

endmodule

// =============================================================================
// hb_tan_root_checker.sv : root host, link and fuse box assertions
// =============================================================================

module hb_tan_root_checker #(
    parameter int                   LEAVES        = 16,
    parameter int                   FUSE_BOX_BITS = 65536,
    parameter logic [LEAVES*32-1:0] WIN_BASE      = '0,
    parameter logic [LEAVES*32-1:0] WIN_SIZE      = '0
) (
    input logic clk,
    input logic rst_n,

    // host APB
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [19:0] s_apb_paddr,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,

    // down link
    input logic       m_dn_valid,
    input logic [7:0] m_dn_flit,

    // link buffers
    input logic        rx_req_valid,
    input logic [31:0] rx_req_packet,
    input logic        rx_req_pop,
    input logic        rx_rsp_valid,
    input logic [47:0] rx_rsp_packet,
    input logic        rx_rsp_pop,

    // fuse box
    input logic                             m_fuse_read,
    input logic [$clog2(FUSE_BOX_BITS)-6:0] m_fuse_addr,
    input logic [                     31:0] s_fuse_rdata,
    input logic                             m_fuse_prog,
    input logic [$clog2(FUSE_BOX_BITS)-1:0] m_fuse_prog_addr,

    // FUSE_TIMING as written
    input logic [ 4:0] timing_read,
    input logic [15:0] timing_pulse
);

  localparam int BIT_BITS = $clog2(FUSE_BOX_BITS);
  localparam int WORD_BITS = BIT_BITS - 5;
  localparam logic [1:0] TYPE_REG_REQ = 2'd0;
  localparam logic [1:0] TYPE_FUSE_RSP = 2'd1;
  localparam logic [7:0] ID_BROADCAST = 8'd254;
  localparam logic [7:0] ID_ROOT = 8'd255;

  // ------------------------------------------------------------ parameters
  initial begin
    for (int i = 0; i < LEAVES; i++) begin
      a_window_aligned : assert ((WIN_BASE[i*32+:5] == 5'd0) && (WIN_SIZE[i*32+:5] == 5'd0));
      a_window_in_box :
      assert (64'(WIN_BASE[i*32+:32]) + 64'(WIN_SIZE[i*32+:32]) <= 64'(FUSE_BOX_BITS));
    end
  end

  // ------------------------------------------------------------ down link framing
  logic [2:0] dn_index_reg;
  logic [3:0] dn_length_reg;
  logic [7:0] dn_id_reg;
  logic dn_fuse_reg;

  wire header = m_dn_valid && (dn_index_reg == 3'd1);
  wire [3:0] header_length = (m_dn_flit[1:0] == TYPE_FUSE_RSP) ? 4'd6 : (m_dn_flit[2] ? 4'd8 : 4'd4);
  wire [3:0] length = header ? header_length : dn_length_reg;
  wire dn_last = m_dn_valid && (dn_index_reg >= 3'd1) && ({1'b0, dn_index_reg} + 4'd1 == length);

  wire reg_req_header = header && (m_dn_flit[1:0] == TYPE_REG_REQ);
  wire fuse_rsp_header = header && (m_dn_flit[1:0] == TYPE_FUSE_RSP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn_index_reg  <= 3'd0;
      dn_length_reg <= 4'd8;
    end else if (m_dn_valid) begin
      dn_index_reg <= dn_last ? 3'd0 : dn_index_reg + 3'd1;
      if (header) dn_length_reg <= header_length;
    end
    if (m_dn_valid && dn_index_reg == 3'd0) dn_id_reg <= m_dn_flit;
    if (header) dn_fuse_reg <= (m_dn_flit[1:0] == TYPE_FUSE_RSP);
  end

  // ------------------------------------------------------------ host accesses
  wire  [ 7:0] target = s_apb_paddr[19:12];
  wire         setup = s_apb_psel && !s_apb_penable;
  wire         access_end = s_apb_psel && s_apb_penable && s_apb_pready;
  wire         to_network = (32'(target) < LEAVES) || ((target == ID_BROADCAST) && s_apb_pwrite);
  wire         refused_target = (target != ID_ROOT) && !to_network;

  logic        open_reg;
  logic        sent_reg;
  logic        answered_reg;
  logic        answer_error_reg;
  logic [31:0] answer_data_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg     <= 1'b0;
      sent_reg     <= 1'b0;
      answered_reg <= 1'b0;
    end else begin
      if (access_end) begin
        open_reg     <= 1'b0;
        sent_reg     <= 1'b0;
        answered_reg <= 1'b0;
      end else begin
        if (setup) open_reg <= 1'b1;
        if (reg_req_header) sent_reg <= 1'b1;
        if (rx_rsp_pop) answered_reg <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_rsp_pop) begin
      answer_error_reg <= rx_rsp_packet[10];
      answer_data_reg  <= rx_rsp_packet[16+:32];
    end
  end

  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pready |-> s_apb_psel && s_apb_penable);

  a_pready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |=> !s_apb_pready);

  // The host side of the protocol, which the root relies on.
  a_host_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> s_apb_psel && s_apb_penable);

  a_host_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !(s_apb_penable && s_apb_pready) |=>
      !s_apb_psel || !s_apb_penable || ($stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  )));

  // An access phase held across a network reset is refused at once.
  a_orphan_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !open_reg && !s_apb_pready |=>
      s_apb_pready && s_apb_pslverr && !sent_reg);

  a_refused_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_end && refused_target |-> s_apb_pslverr && (s_apb_prdata == 32'd0) && !sent_reg);

  a_network_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_end && open_reg && to_network |-> answered_reg && sent_reg);

  a_network_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_end && open_reg && to_network |-> s_apb_pslverr == answer_error_reg);

  a_network_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_end && open_reg && to_network && !s_apb_pwrite |-> s_apb_prdata == answer_data_reg);

  // ------------------------------------------------------------ one request in flight
  logic outstanding_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 1'b0;
    end else if (reg_req_header) begin
      outstanding_reg <= 1'b1;
    end else if (rx_rsp_pop) begin
      outstanding_reg <= 1'b0;
    end
  end

  a_request_for_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req_header |->
      !outstanding_reg && open_reg && !sent_reg && to_network);

  a_response_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) rx_rsp_valid |-> outstanding_reg);

  a_response_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_rsp_valid |-> rx_rsp_packet[7:0] == target);

  a_response_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_rsp_valid |-> (rx_rsp_packet[9:8] == 2'd3) && (rx_rsp_packet[15:11] == 5'd0));

  a_request_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_req_valid |-> (rx_req_packet[9:8] == 2'd2) && (rx_req_packet[15:11] == 5'd0));

  a_rsp_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rx_rsp_pop |-> rx_rsp_valid);

  a_req_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rx_req_pop |-> rx_req_valid);

  // ------------------------------------------------------------ down packets
  a_packet_whole :
  assert property (@(posedge clk) disable iff (!rst_n) m_dn_valid && !dn_last |=> m_dn_valid);

  a_down_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      header |-> (m_dn_flit[1:0] == TYPE_REG_REQ) || (m_dn_flit[1:0] == TYPE_FUSE_RSP));

  a_reg_req_matches_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req_header |->
      open_reg && (dn_id_reg == target) && (m_dn_flit[2] == s_apb_pwrite));

  // ------------------------------------------------------------ window table
  function automatic logic [31:0] window_base(input logic [7:0] id);
    return (32'(id) < LEAVES) ? WIN_BASE[32'(id)*32+:32] : 32'd0;
  endfunction

  function automatic logic [31:0] window_size(input logic [7:0] id);
    return (32'(id) < LEAVES) ? WIN_SIZE[32'(id)*32+:32] : 32'd0;
  endfunction

  wire  [ 7:0] req_id = rx_req_packet[7:0];
  wire         req_prog = rx_req_packet[10];
  wire  [15:0] req_addr = rx_req_packet[16+:16];
  wire  [31:0] req_offset = req_prog ? 32'(req_addr) : (32'(req_addr) << 5);
  wire         req_inside = (32'(req_id) < LEAVES) && (req_offset < window_size(req_id));

  // ------------------------------------------------------------ service
  logic        popped_reg;
  logic        served_inside_reg;
  logic        served_prog_reg;
  logic [ 7:0] served_id_reg;
  logic [15:0] served_addr_reg;
  logic        read_past_reg;
  logic        prog_past_reg;
  logic [31:0] rdata_past_reg;
  logic [ 4:0] read_setting_reg;
  logic [15:0] pulse_setting_reg;

  wire  [ 4:0] read_setting = (timing_read == 5'd0 || timing_read > 5'd16) ? 5'd16 : timing_read;
  wire  [15:0] pulse_setting = (timing_pulse == 16'd0) ? 16'd1 : timing_pulse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      popped_reg    <= 1'b0;
      read_past_reg <= 1'b0;
      prog_past_reg <= 1'b0;
    end else begin
      popped_reg    <= rx_req_pop;
      read_past_reg <= m_fuse_read;
      prog_past_reg <= m_fuse_prog;
    end
    if (rx_req_pop) begin
      served_inside_reg <= req_inside;
      served_prog_reg   <= req_prog;
      served_id_reg     <= req_id;
      served_addr_reg   <= req_addr;
    end
    rdata_past_reg    <= s_fuse_rdata;
    read_setting_reg  <= read_setting;
    pulse_setting_reg <= pulse_setting;
  end

  wire [31:0] served_base = window_base(served_id_reg);
  wire [31:0] served_size = window_size(served_id_reg);
  wire [WORD_BITS-1:0] expected_word = WORD_BITS'((served_base >> 5) + 32'(served_addr_reg));
  wire [31:0] pulse_bit = 32'(m_fuse_prog_addr);
  wire read_rise = m_fuse_read && !read_past_reg;
  wire prog_rise = m_fuse_prog && !prog_past_reg;
  wire read_fall = !m_fuse_read && read_past_reg;
  wire prog_fall = !m_fuse_prog && prog_past_reg;

  // The access starts in the cycle after the pop, and only for a request
  // inside its window.
  a_start_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      popped_reg && served_inside_reg |->
      (served_prog_reg ? prog_rise : read_rise));

  a_refusal_no_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      popped_reg && !served_inside_reg |-> !read_rise && !prog_rise);

  a_rise_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) read_rise || prog_rise |-> popped_reg);

  a_read_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fuse_read |-> served_inside_reg && !served_prog_reg && (m_fuse_addr == expected_word));

  a_pulse_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fuse_prog |-> served_prog_reg && (pulse_bit == served_base + 32'(served_addr_reg)));

  a_pulse_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fuse_prog |-> (32'(served_id_reg) < LEAVES) && (pulse_bit >= served_base) &&
      (pulse_bit < served_base + served_size));

  // ------------------------------------------------------------ fuse box port
  a_read_or_program :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_fuse_read && m_fuse_prog));

  a_low_before_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_rise |-> !prog_past_reg);

  a_low_before_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) prog_rise |-> !read_past_reg);

  a_read_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_fuse_read && read_past_reg |-> $stable(
      m_fuse_addr
  ));

  a_pulse_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_fuse_prog && prog_past_reg |-> $stable(
      m_fuse_prog_addr
  ));

  logic [ 4:0] read_width_reg;
  logic [ 4:0] read_count_reg;
  logic [15:0] pulse_width_reg;
  logic [16:0] pulse_count_reg;

  // The width is the setting of the start cycle, the one before the rise.
  wire  [ 4:0] read_width = read_rise ? read_setting_reg : read_width_reg;
  wire  [15:0] pulse_width = prog_rise ? pulse_setting_reg : pulse_width_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_width_reg  <= 5'd1;
      read_count_reg  <= 5'd0;
      pulse_width_reg <= 16'd1;
      pulse_count_reg <= 17'd0;
    end else begin
      read_width_reg  <= read_width;
      read_count_reg  <= m_fuse_read ? read_count_reg + 5'd1 : 5'd0;
      pulse_width_reg <= pulse_width;
      pulse_count_reg <= m_fuse_prog ? pulse_count_reg + 17'd1 : 17'd0;
    end
  end

  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fuse_read && (read_count_reg + 5'd1 < read_width) |=> m_fuse_read);

  a_read_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fuse_read && (read_count_reg + 5'd1 == read_width) |=> !m_fuse_read);

  a_pulse_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fuse_prog && (pulse_count_reg + 17'd1 < 17'(pulse_width)) |=> m_fuse_prog);

  a_pulse_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fuse_prog && (pulse_count_reg + 17'd1 == 17'(pulse_width)) |=> !m_fuse_prog);

  // ------------------------------------------------------------ responses
  // Each served request leaves one expected FUSE_RSP, in service order: a
  // refusal in the cycle after its pop, an access when the port falls.
  localparam int DEPTH = 4;

  logic [40:0] expect_reg[DEPTH];
  logic [1:0] expect_head_reg;
  logic [1:0] expect_tail_reg;
  logic [2:0] expect_count_reg;

  wire refusal_done = popped_reg && !served_inside_reg;
  wire push = refusal_done || read_fall || prog_fall;
  wire [40:0] push_entry = {refusal_done, read_fall ? rdata_past_reg : 32'd0, served_id_reg};
  wire [40:0] head_entry = expect_reg[expect_head_reg];
  wire pop = m_dn_valid && dn_fuse_reg && (dn_index_reg == 3'd5);
  wire [2:0] data_byte = dn_index_reg - 3'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_head_reg  <= 2'd0;
      expect_tail_reg  <= 2'd0;
      expect_count_reg <= 3'd0;
    end else begin
      if (push) begin
        expect_reg[expect_tail_reg] <= push_entry;
        expect_tail_reg <= expect_tail_reg + 2'd1;
      end
      if (pop) expect_head_reg <= expect_head_reg + 2'd1;
      expect_count_reg <= expect_count_reg + 3'(push) - 3'(pop);
    end
  end

  a_expect_bound :
  assert property (@(posedge clk) disable iff (!rst_n) expect_count_reg < 3'(DEPTH));

  a_fuse_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_rsp_header |-> expect_count_reg != 0);

  a_fuse_rsp_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      fuse_rsp_header |-> (dn_id_reg == head_entry[7:0]) && (m_dn_flit[2] == head_entry[40]));

  a_fuse_rsp_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dn_valid && dn_fuse_reg && (dn_index_reg >= 3'd2) |->
      m_dn_flit == head_entry[8+8*data_byte+:8]);

  // ------------------------------------------------------------ cover
  c_refusal :
  cover property (@(posedge clk) disable iff (!rst_n) refusal_done);

  c_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) prog_rise);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) read_rise && $past(read_fall));

  c_orphan :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !open_reg && !s_apb_pready);

endmodule

bind hb_tan_root hb_tan_root_checker #(
    .LEAVES       (LEAVES),
    .FUSE_BOX_BITS(FUSE_BOX_BITS),
    .WIN_BASE     (WIN_BASE),
    .WIN_SIZE     (WIN_SIZE)
) u_hb_tan_root_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_apb_psel      (s_apb_psel),
    .s_apb_penable   (s_apb_penable),
    .s_apb_pwrite    (s_apb_pwrite),
    .s_apb_paddr     (s_apb_paddr),
    .s_apb_prdata    (s_apb_prdata),
    .s_apb_pready    (s_apb_pready),
    .s_apb_pslverr   (s_apb_pslverr),
    .m_dn_valid      (m_dn_valid),
    .m_dn_flit       (m_dn_flit),
    .rx_req_valid    (rx_req_valid),
    .rx_req_packet   (rx_req_packet),
    .rx_req_pop      (rx_req_pop),
    .rx_rsp_valid    (rx_rsp_valid),
    .rx_rsp_packet   (rx_rsp_packet),
    .rx_rsp_pop      (rx_rsp_pop),
    .m_fuse_read     (m_fuse_read),
    .m_fuse_addr     (m_fuse_addr),
    .s_fuse_rdata    (s_fuse_rdata),
    .m_fuse_prog     (m_fuse_prog),
    .m_fuse_prog_addr(m_fuse_prog_addr),
    .timing_read     (u_regs.read_cycles_reg),
    .timing_pulse    (u_regs.pulse_cycles_reg)
);

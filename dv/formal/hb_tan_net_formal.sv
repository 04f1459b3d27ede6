// =============================================================================
// hb_tan_net_formal.sv : formal harness of the two-leaf network
// =============================================================================

module hb_tan_net_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [19:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [ 3:0] s_apb_pstrb,
    input wire [ 2:0] s_apb_pprot,
    input wire [31:0] s_fuse_rdata,
    input wire [ 1:0] ctrl_rst_n,
    input wire [ 1:0] ctrl_irq,
    input wire [ 1:0] ctrl_ready,
    input wire [63:0] m_apb_prdata,
    input wire [ 1:0] m_apb_pready,
    input wire [ 1:0] m_apb_pslverr,
    input wire [ 1:0] s_ctrl_fuse_read,
    input wire [ 5:0] s_ctrl_fuse_addr,
    input wire [ 1:0] s_ctrl_fuse_prog,
    input wire [15:0] s_ctrl_fuse_prog_addr
);

  localparam int LEAVES = 2;
  localparam int LINKS = 3;
  localparam int WORD_BITS = 3;
  localparam int BOX_ADDR_BITS = 8;
  localparam int FUSE_ADDR_BITS = 8;
  localparam logic [1:0] TYPE_FUSE_RSP = 2'd1;

  // ---------------------------------------------------------------- network
  wire                     irq;
  wire                     ready;
  wire [             31:0] s_apb_prdata;
  wire                     s_apb_pready;
  wire                     s_apb_pslverr;
  wire                     m_fuse_read;
  wire [    WORD_BITS-1:0] m_fuse_addr;
  wire                     m_fuse_prog;
  wire [BOX_ADDR_BITS-1:0] m_fuse_prog_addr;
  wire [       LEAVES-1:0] m_apb_psel;
  wire [       LEAVES-1:0] m_apb_penable;
  wire [       LEAVES-1:0] m_apb_pwrite;
  wire [    LEAVES*12-1:0] m_apb_paddr;
  wire [    LEAVES*32-1:0] m_apb_pwdata;
  wire [     LEAVES*4-1:0] m_apb_pstrb;
  wire [     LEAVES*3-1:0] m_apb_pprot;
  wire [    LEAVES*32-1:0] s_ctrl_fuse_rdata;
  wire [       LEAVES-1:0] s_ctrl_fuse_wait;

  hb_tan_formal u_net (
      .clk                  (clk),
      .rst_n                (rst_n),
      .irq                  (irq),
      .ready                (ready),
      .s_apb_psel           (s_apb_psel),
      .s_apb_penable        (s_apb_penable),
      .s_apb_pwrite         (s_apb_pwrite),
      .s_apb_paddr          (s_apb_paddr),
      .s_apb_pwdata         (s_apb_pwdata),
      .s_apb_pstrb          (s_apb_pstrb),
      .s_apb_pprot          (s_apb_pprot),
      .s_apb_prdata         (s_apb_prdata),
      .s_apb_pready         (s_apb_pready),
      .s_apb_pslverr        (s_apb_pslverr),
      .m_fuse_read          (m_fuse_read),
      .m_fuse_addr          (m_fuse_addr),
      .s_fuse_rdata         (s_fuse_rdata),
      .m_fuse_prog          (m_fuse_prog),
      .m_fuse_prog_addr     (m_fuse_prog_addr),
      .ctrl_rst_n           (ctrl_rst_n),
      .ctrl_irq             (ctrl_irq),
      .ctrl_ready           (ctrl_ready),
      .m_apb_psel           (m_apb_psel),
      .m_apb_penable        (m_apb_penable),
      .m_apb_pwrite         (m_apb_pwrite),
      .m_apb_paddr          (m_apb_paddr),
      .m_apb_pwdata         (m_apb_pwdata),
      .m_apb_pstrb          (m_apb_pstrb),
      .m_apb_pprot          (m_apb_pprot),
      .m_apb_prdata         (m_apb_prdata),
      .m_apb_pready         (m_apb_pready),
      .m_apb_pslverr        (m_apb_pslverr),
      .s_ctrl_fuse_read     (s_ctrl_fuse_read),
      .s_ctrl_fuse_addr     (s_ctrl_fuse_addr),
      .s_ctrl_fuse_rdata    (s_ctrl_fuse_rdata),
      .s_ctrl_fuse_prog     (s_ctrl_fuse_prog),
      .s_ctrl_fuse_prog_addr(s_ctrl_fuse_prog_addr),
      .s_ctrl_fuse_wait     (s_ctrl_fuse_wait)
  );

  // ================================================================ environment
  // network reset in the first cycle, free afterwards, and both controller
  // resets free in every cycle
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @* begin
    if (first_reg) assume (!rst_n);
  end

  // ---------------------------------------------------------------- host
  // APB4: an access phase follows its setup phase or an access phase still
  // waiting, and the transfer is held until PREADY. The host does not see
  // the network reset, so it holds a transfer across it.
  reg        host_open_reg = 1'b0;
  reg        host_write_reg;
  reg [19:0] host_addr_reg;
  reg [31:0] host_wdata_reg;
  reg [ 3:0] host_strb_reg;

  always @(posedge clk) begin
    host_open_reg  <= s_apb_psel && !(s_apb_penable && s_apb_pready);
    host_write_reg <= s_apb_pwrite;
    host_addr_reg  <= s_apb_paddr;
    host_wdata_reg <= s_apb_pwdata;
    host_strb_reg  <= s_apb_pstrb;
  end

  always @* begin
    if (s_apb_penable) assume (s_apb_psel && host_open_reg);
    if (host_open_reg) begin
      assume (s_apb_psel && s_apb_penable);
      assume (s_apb_pwrite == host_write_reg && s_apb_paddr == host_addr_reg);
      assume (s_apb_pwdata == host_wdata_reg && s_apb_pstrb == host_strb_reg);
    end
  end

  // ---------------------------------------------------------------- requesters
  // A request is held with its address until wait is low and then dropped
  // for at least a cycle. A controller reset may drop it at any time.
  reg  [                   LEAVES-1:0] hold_reg = '0;
  reg  [                   LEAVES-1:0] served_reg = '0;
  reg  [                   LEAVES-1:0] read_reg;
  reg  [                   LEAVES-1:0] prog_reg;
  reg  [LEAVES*(FUSE_ADDR_BITS-5)-1:0] word_reg;
  reg  [    LEAVES*FUSE_ADDR_BITS-1:0] bit_reg;
  wire [                   LEAVES-1:0] request = (s_ctrl_fuse_read | s_ctrl_fuse_prog) & ctrl_rst_n;

  always @(posedge clk) begin
    hold_reg   <= request & s_ctrl_fuse_wait;
    served_reg <= request & ~s_ctrl_fuse_wait;
    read_reg   <= s_ctrl_fuse_read;
    prog_reg   <= s_ctrl_fuse_prog;
    word_reg   <= s_ctrl_fuse_addr;
    bit_reg    <= s_ctrl_fuse_prog_addr;
  end

  genvar leaf;
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_requester
      always @* begin
        if (hold_reg[leaf] && ctrl_rst_n[leaf]) begin
          assume (s_ctrl_fuse_read[leaf] == read_reg[leaf]);
          assume (s_ctrl_fuse_prog[leaf] == prog_reg[leaf]);
          assume (s_ctrl_fuse_addr[leaf*3+:3] == word_reg[leaf*3+:3] || !read_reg[leaf]);
          assume (s_ctrl_fuse_prog_addr[leaf*8+:8] == bit_reg[leaf*8+:8] || !prog_reg[leaf]);
        end
        if (served_reg[leaf]) assume (!request[leaf]);
      end
    end
  endgenerate

`ifdef HB_PROVE_ANSWER
  `define HB_TAN_LINK_LEMMAS
`endif
`ifdef HB_PROVE_CREDIT
  `define HB_TAN_LINK_LEMMAS
`endif

`ifdef HB_PROVE_WINDOW
  // ================================================================ window
  // The requester of the access is the identifier of the FUSE_REQ popped
  // from the root's buffer. Every pulse and every read must lie in that
  // leaf's window, (64, 64) for leaf 0 and (128, 128) for leaf 1.
  reg        owner_valid_reg;
  reg  [7:0] owner_reg;
  wire       pop = u_net.u_root.rx_req_pop;
  wire [7:0] pop_id = u_net.u_root.rx_req_packet[7:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_valid_reg <= 1'b0;
    end else if (pop) begin
      owner_valid_reg <= 1'b1;
      owner_reg       <= pop_id;
    end
  end

  wire [8:0] window_base = (owner_reg == 8'd0) ? 9'd64 : 9'd128;
  wire [8:0] window_end = (owner_reg == 8'd0) ? 9'd128 : 9'd256;
  wire [8:0] pulse_bit = {1'b0, m_fuse_prog_addr};
  wire [8:0] read_bit = {1'b0, m_fuse_addr, 5'd0};
  wire owner_known = owner_valid_reg && owner_reg < LEAVES;

  a_pulse_in_window :
  assert property (@(posedge clk) !m_fuse_prog ||
      (owner_known && pulse_bit >= window_base && pulse_bit < window_end));

  a_read_in_window :
  assert property (@(posedge clk) !m_fuse_read ||
      (owner_known && read_bit >= window_base && read_bit < window_end));
`endif

`ifdef HB_TAN_LINK_LEMMAS
  // ================================================================ credits
  // Link 0 joins the root to the hub, links 1 and 2 join hub ports 0 and 1
  // to leaves 0 and 1. A packet is in flight from the cycle the child end
  // takes it to the cycle its last flit is captured at the parent end.
  wire [  LINKS-1:0] child_take;
  wire [  LINKS-1:0] child_class;
  wire [2*LINKS-1:0] child_credit;
  wire [2*LINKS-1:0] child_returned;
  wire [2*LINKS-1:0] parent_pulse;
  wire [2*LINKS-1:0] parent_full;
  wire [  LINKS-1:0] parent_valid;
  wire [3*LINKS-1:0] parent_index;
  wire [  LINKS-1:0] parent_last;
  wire [  LINKS-1:0] parent_class;

  assign child_take = {
    u_net.g_leaf[1].u_leaf.u_link.take,
    u_net.g_leaf[0].u_leaf.u_link.take,
    u_net.u_hub.u_parent.take
  };
  assign child_class = {
    u_net.g_leaf[1].u_leaf.u_link.tx_class,
    u_net.g_leaf[0].u_leaf.u_link.tx_class,
    u_net.u_hub.u_parent.tx_class
  };
  assign child_credit = {
    u_net.g_leaf[1].u_leaf.u_link.credit_reg,
    u_net.g_leaf[0].u_leaf.u_link.credit_reg,
    u_net.u_hub.u_parent.credit_reg
  };
  assign child_returned = {
    u_net.g_leaf[1].u_leaf.u_link.returned_reg,
    u_net.g_leaf[0].u_leaf.u_link.returned_reg,
    u_net.u_hub.u_parent.returned_reg
  };
  assign parent_pulse = {
    u_net.u_hub.g_port[1].u_child.credit_reg,
    u_net.u_hub.g_port[0].u_child.credit_reg,
    u_net.u_root.u_link.credit_reg
  };
  assign parent_full = {
    u_net.u_hub.g_port[1].u_child.rsp_valid_reg,
    u_net.u_hub.g_port[1].u_child.req_valid_reg,
    u_net.u_hub.g_port[0].u_child.rsp_valid_reg,
    u_net.u_hub.g_port[0].u_child.req_valid_reg,
    u_net.u_root.u_link.rsp_valid_reg,
    u_net.u_root.u_link.req_valid_reg
  };
  assign parent_valid = {
    u_net.u_hub.g_port[1].u_child.rx_valid,
    u_net.u_hub.g_port[0].u_child.rx_valid,
    u_net.u_root.u_link.rx_valid
  };
  assign parent_index = {
    u_net.u_hub.g_port[1].u_child.rx_index,
    u_net.u_hub.g_port[0].u_child.rx_index,
    u_net.u_root.u_link.rx_index
  };
  assign parent_last = {
    u_net.u_hub.g_port[1].u_child.rx_last,
    u_net.u_hub.g_port[0].u_child.rx_last,
    u_net.u_root.u_link.rx_last
  };
  assign parent_class = {
    u_net.u_hub.g_port[1].u_child.packet_class,
    u_net.u_hub.g_port[0].u_child.packet_class,
    u_net.u_root.u_link.packet_class
  };

  genvar link;
  genvar class_index;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_link
      for (class_index = 0; class_index < 2; class_index = class_index + 1) begin : g_class
        localparam int SLOT = 2 * link + class_index;
        reg [1:0] flight_reg;
        wire sent = child_take[link] && child_class[link] == class_index;
        wire arrived = parent_last[link] && parent_class[link] == class_index;
        wire in_packet = parent_valid[link] && parent_index[link*3+:3] != 3'd0 &&
            parent_class[link] == class_index;
        wire [2:0] total = {2'd0, child_credit[SLOT]} + {2'd0, child_returned[SLOT]} +
            {2'd0, parent_pulse[SLOT]} + {1'b0, flight_reg} + {2'd0, parent_full[SLOT]};

        always @(posedge clk) begin
          if (!rst_n) begin
            flight_reg <= 2'd0;
          end else begin
            flight_reg <= flight_reg + {1'b0, sent} - {1'b0, arrived};
          end
        end

        a_no_write_when_full :
        assert property (@(posedge clk) first_reg || !in_packet || !parent_full[SLOT]);
        a_credit_at_most_one :
        assert property (@(posedge clk) first_reg || !child_credit[SLOT] || !child_returned[SLOT]);
        a_conservation :
        assert property (@(posedge clk) first_reg || total == 3'd1);
      end
    end
  endgenerate
`endif

`ifdef HB_PROVE_ANSWER
  // ================================================================ answers
  // A request is counted when the leaf's link takes its FUSE_REQ, and an
  // answer when the last flit of a FUSE_RSP is captured at the leaf's
  // input. A network reset clears every request in flight.
  wire [LEAVES-1:0] sent;
  wire [LEAVES-1:0] answered;
  wire [LEAVES-1:0] answer_id_ok;

  // ---------------------------------------------------------------- lemmas
  // Inductive helpers, each proved with the properties above. A flit's
  // position is carried along the down path from the root's sender and
  // along every up link from the child end, because the position counters
  // of the receivers cannot tell a shifted packet train from a right one.
  localparam logic [1:0] STATE_WAIT = 2'd1;
  localparam logic [1:0] FUSE_WAIT = 2'd1;
  localparam logic [1:0] FUSE_STALE = 2'd2;

  // down path, root sender to hub and hub to leaf
  wire [2:0] send_index = u_net.u_root.u_send.go_idle ? 3'd0 : u_net.u_root.u_send.index_reg;
  wire [3:0] send_length = u_net.u_root.u_send.go_idle ?
      (u_net.u_root.u_send.pick_fuse ? 4'd6 : u_net.u_root.u_send.request_length) :
      u_net.u_root.u_send.length;
  reg [3:0][2:0] down_index_reg;
  reg [3:0][2:0] down_final_reg;

  wire       send_fuse = u_net.u_root.u_send.go_idle ? u_net.u_root.u_send.pick_fuse :
      u_net.u_root.u_send.fuse_reg;
  wire [7:0] send_id = u_net.u_root.u_send.go_idle ? u_net.u_root.u_send.response_id :
      u_net.u_root.u_send.copy_id_reg;
  reg [3:0] down_fuse_reg;
  reg [3:0][7:0] down_id_reg;

  always @(posedge clk) begin
    down_fuse_reg <= {down_fuse_reg[2:0], send_fuse};
    down_id_reg   <= {down_id_reg[2:0], send_id};
  end

  always @(posedge clk) begin
    down_index_reg[0] <= send_index;
    down_final_reg[0] <= send_length[2:0] - 3'd1;
    down_index_reg[1] <= down_index_reg[0];
    down_final_reg[1] <= down_final_reg[0];
    down_index_reg[2] <= down_index_reg[1];
    down_final_reg[2] <= down_final_reg[1];
    down_index_reg[3] <= down_index_reg[2];
    down_final_reg[3] <= down_final_reg[2];
  end

  wire       hub_rx_valid = u_net.u_hub.u_parent.u_rx.valid_reg;
  wire [2:0] hub_rx_index = u_net.u_hub.u_parent.u_rx.index_reg;
  wire [2:0] hub_rx_final = u_net.u_hub.u_parent.u_rx.final_reg;
  wire       send_busy = u_net.u_root.u_send.sending_reg;
  wire       send_register = send_busy && !u_net.u_root.u_send.fuse_reg;

  l_send_index :
  assert property (@(posedge clk) first_reg ||
      (send_busy ? {1'b0, u_net.u_root.u_send.index_reg} < u_net.u_root.u_send.length :
       u_net.u_root.u_send.index_reg == 3'd0));
  l_send_held :
  assert property (@(posedge clk) first_reg || !send_register ||
      (u_net.u_root.u_host.state_reg == STATE_WAIT && host_open_reg));
  l_hub_position :
  assert property (@(posedge clk) first_reg || !hub_rx_valid ||
      (hub_rx_index == down_index_reg[1] && (hub_rx_index < 3'd2 ||
       hub_rx_final == down_final_reg[1])));

  // the root only holds requests of its own leaves
  wire [7:0] root_id = u_net.u_root.u_link.req_buffer_reg[7:0];

  l_hub_types :
  assert property (@(posedge clk) first_reg ||
      ((!u_net.u_hub.req_valid[0] || u_net.u_hub.req_packet[9:8] == 2'd2) &&
       (!u_net.u_hub.req_valid[1] || u_net.u_hub.req_packet[41:40] == 2'd2) &&
       (!u_net.u_hub.rsp_valid[0] || u_net.u_hub.rsp_packet[9:8] == 2'd3) &&
       (!u_net.u_hub.rsp_valid[1] || u_net.u_hub.rsp_packet[57:56] == 2'd3)));
  l_server_one :
  assert property (@(posedge clk) first_reg ||
      !(u_net.u_root.u_fuse.busy && u_net.u_root.u_fuse.response_valid_reg));
  l_root_ids :
  assert property (@(posedge clk) first_reg ||
      ((!u_net.u_root.u_link.req_valid_reg || root_id < LEAVES) &&
       (!u_net.u_root.u_fuse.busy || u_net.u_root.u_fuse.access_id_reg < LEAVES) &&
       (!u_net.u_root.u_fuse.response_valid_reg || u_net.u_root.u_fuse.response_id_reg < LEAVES)));

  // the hub's held grant names exactly one source that still has a packet
  wire [4:0] hub_held = u_net.u_hub.hold_grant_reg;
  wire [4:0] hub_sources = {
    u_net.u_hub.merged_valid_reg,
    u_net.u_hub.rsp_valid[1],
    u_net.u_hub.req_valid[1],
    u_net.u_hub.rsp_valid[0],
    u_net.u_hub.req_valid[0]
  };

  l_hub_hold :
  assert property (@(posedge clk) first_reg || !u_net.u_hub.hold_reg ||
      (hub_held != 5'd0 && (hub_held & (hub_held - 5'd1)) == 5'd0 &&
       (hub_held & hub_sources) == hub_held));

  // Broadcast writes are left out of this proof, so a register access holds
  // exactly one place while the host waits and none otherwise.
  always @* begin
    if (s_apb_psel) assume (s_apb_paddr[19:12] != 8'd254);
  end

  reg register_down_reg;
  wire host_waiting = u_net.u_root.u_host.state_reg == STATE_WAIT;
  wire leaf0_request = g_answer[0].type_reg == 2'd0;
  wire leaf1_request = g_answer[1].type_reg == 2'd0;
  wire register_captured = (u_net.g_leaf[0].u_leaf.u_link.rx_last && leaf0_request) ||
      (u_net.g_leaf[1].u_leaf.u_link.rx_last && leaf1_request);
  wire [3:0] leaf_apb_state = {
    u_net.g_leaf[1].u_leaf.apb_state_reg, u_net.g_leaf[0].u_leaf.apb_state_reg
  };
  wire [3:0] register_places = {3'd0, u_net.u_root.u_host.pending_reg || register_down_reg} +
      {3'd0, leaf_apb_state[1:0] != 2'd0} + {3'd0, leaf_apb_state[3:2] != 2'd0} +
      {2'd0, g_link[1].g_class[1].flight_reg} + {2'd0, g_link[2].g_class[1].flight_reg} +
      {3'd0, u_net.u_hub.rsp_valid[0]} + {3'd0, u_net.u_hub.rsp_valid[1]} +
      {2'd0, g_link[0].g_class[1].flight_reg} + {3'd0, u_net.u_root.u_link.rsp_valid_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      register_down_reg <= 1'b0;
    end else if (u_net.u_root.u_send.request_taken) begin
      register_down_reg <= 1'b1;
    end else if (register_captured) begin
      register_down_reg <= 1'b0;
    end
  end

  wire port_valid = u_net.u_hub.g_port[0].u_child.dn_valid_reg ||
      u_net.u_hub.g_port[1].u_child.dn_valid_reg;
  wire leaf_valid = u_net.g_leaf[0].u_leaf.u_link.u_rx.valid_reg ||
      u_net.g_leaf[1].u_leaf.u_link.u_rx.valid_reg;
  wire request_moving = send_register ||
      (u_net.u_root.u_link.dn_valid_reg && !down_fuse_reg[0]) ||
      (hub_rx_valid && !down_fuse_reg[1]) || (port_valid && !down_fuse_reg[2]) ||
      (leaf_valid && !down_fuse_reg[3]);

  l_request_moving :
  assert property (@(posedge clk) first_reg || !request_moving || register_down_reg);
  l_register_ids :
  assert property (@(posedge clk) first_reg ||
      ((leaf_apb_state[1:0] == 2'd0 || u_net.g_leaf[0].u_leaf.rx_id_reg == 8'd0) &&
       (leaf_apb_state[3:2] == 2'd0 || u_net.g_leaf[1].u_leaf.rx_id_reg == 8'd1) &&
       (!u_net.u_hub.rsp_valid[0] || u_net.u_hub.rsp_packet[7:0] == 8'd0) &&
       (!u_net.u_hub.rsp_valid[1] || u_net.u_hub.rsp_packet[55:48] == 8'd1)));
  l_host_wait :
  assert property (@(posedge clk) first_reg || !host_waiting || host_open_reg);
  l_register_places :
  assert property (@(posedge clk) first_reg || register_places == {3'd0, host_waiting});
  l_register_sending :
  assert property (@(posedge clk) first_reg || !send_register ||
      (!u_net.u_root.u_host.pending_reg && register_down_reg));
  l_no_merge :
  assert property (@(posedge clk) first_reg ||
      (u_net.u_hub.pending_reg == 2'd0 && !u_net.u_hub.merged_valid_reg));

  // up links, child end to parent end
  wire [  LINKS-1:0] up_take;
  wire [  LINKS-1:0] up_class;
  wire [  LINKS-1:0] up_valid;
  wire [3*LINKS-1:0] up_remaining;
  wire [  LINKS-1:0] rx_valid_link;
  wire [3*LINKS-1:0] rx_index_link;
  wire [3*LINKS-1:0] rx_final_link;
  wire [  LINKS-1:0] rx_class_link;

  assign up_take = child_take;
  assign up_class = child_class;
  assign up_valid = {
    u_net.g_leaf[1].u_leaf.u_link.up_valid_reg,
    u_net.g_leaf[0].u_leaf.u_link.up_valid_reg,
    u_net.u_hub.u_parent.up_valid_reg
  };
  assign up_remaining = {
    u_net.g_leaf[1].u_leaf.u_link.remaining_reg,
    u_net.g_leaf[0].u_leaf.u_link.remaining_reg,
    u_net.u_hub.u_parent.remaining_reg
  };
  assign rx_valid_link = parent_valid;
  assign rx_index_link = parent_index;
  assign rx_final_link = {
    u_net.u_hub.g_port[1].u_child.u_rx.final_reg,
    u_net.u_hub.g_port[0].u_child.u_rx.final_reg,
    u_net.u_root.u_link.u_rx.final_reg
  };
  assign rx_class_link = {
    u_net.u_hub.g_port[1].u_child.class_reg,
    u_net.u_hub.g_port[0].u_child.class_reg,
    u_net.u_root.u_link.class_reg
  };

  genvar up;
  generate
    for (up = 0; up < LINKS; up = up + 1) begin : g_up
      reg        class_reg;
      reg  [2:0] wire_index_reg;
      reg  [2:0] rx_index_reg;
      reg  [2:0] rx_final_reg;
      reg        rx_class_reg;
      wire [2:0] last_index = class_reg ? 3'd5 : 3'd3;

      always @(posedge clk) begin
        if (up_take[up]) begin
          class_reg      <= up_class[up];
          wire_index_reg <= 3'd0;
        end else begin
          wire_index_reg <= wire_index_reg + 3'd1;
        end
        rx_index_reg <= wire_index_reg;
        rx_final_reg <= last_index;
        rx_class_reg <= class_reg;
      end

      wire [1:0] wire_flight = class_reg ? g_link[up].g_class[1].flight_reg :
          g_link[up].g_class[0].flight_reg;
      wire [1:0] rx_flight = rx_class_reg ? g_link[up].g_class[1].flight_reg :
          g_link[up].g_class[0].flight_reg;

      l_up_counted :
      assert property (@(posedge clk) first_reg ||
          ((!up_valid[up] || wire_flight != 2'd0) && (!rx_valid_link[up] || rx_flight != 2'd0)));
      l_up_remaining :
      assert property (@(posedge clk) first_reg ||
          (up_remaining[up*3+:3] == 3'd0 || up_valid[up]) && up_remaining[up*3+:3] <= last_index);
      l_up_wire :
      assert property (@(posedge clk) first_reg || !up_valid[up] ||
          wire_index_reg == last_index - up_remaining[up*3+:3]);
      l_up_position :
      assert property (@(posedge clk) first_reg || !rx_valid_link[up] ||
          (rx_index_link[up*3+:3] == rx_index_reg && (rx_index_reg < 3'd2 ||
           (rx_final_link[up*3+:3] == rx_final_reg && rx_class_link[up] == rx_class_reg))));
    end
  endgenerate

  // requests between the hub and the root, by hub port
  reg [1:0] root_flight_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      root_flight_reg <= 2'b00;
    end else begin
      if (u_net.u_hub.take && u_net.u_hub.grant[0]) root_flight_reg[0] <= 1'b1;
      else if (g_link[0].g_class[0].arrived) root_flight_reg[0] <= 1'b0;
      if (u_net.u_hub.take && u_net.u_hub.grant[2]) root_flight_reg[1] <= 1'b1;
      else if (g_link[0].g_class[0].arrived) root_flight_reg[1] <= 1'b0;
    end
  end

  l_root_flight :
  assert property (@(posedge clk) first_reg ||
      {1'b0, root_flight_reg[0]} + {1'b0, root_flight_reg[1]} == g_link[0].g_class[0].flight_reg);

  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_answer
      reg  [7:0] id_reg;
      reg  [1:0] type_reg;
      reg  [1:0] flight_reg;
      reg        down_reg;
      wire       rx_valid = u_net.g_leaf[leaf].u_leaf.u_link.rx_valid;
      wire [2:0] rx_index = u_net.g_leaf[leaf].u_leaf.u_link.rx_index;
      wire [7:0] rx_flit = u_net.g_leaf[leaf].u_leaf.u_link.rx_flit;
      wire       rx_last = u_net.g_leaf[leaf].u_leaf.u_link.rx_last;

      always @(posedge clk) begin
        if (rx_valid && rx_index == 3'd0) id_reg <= rx_flit;
        if (rx_valid && rx_index == 3'd1) type_reg <= rx_flit[1:0];
      end

      assign sent[leaf] = u_net.g_leaf[leaf].u_leaf.u_link.take &&
          !u_net.g_leaf[leaf].u_leaf.u_link.tx_class;
      assign answered[leaf] = rx_last && type_reg == TYPE_FUSE_RSP;
      assign answer_id_ok[leaf] = id_reg == leaf;

      always @(posedge clk) begin
        if (!rst_n) begin
          flight_reg <= 2'd0;
        end else begin
          flight_reg <= flight_reg + {1'b0, sent[leaf]} - {1'b0, answered[leaf]};
        end
      end

      // where the request is: on the leaf's link, in the hub's buffer,
      // between hub and root, in the root's buffer, at the server, or on
      // its way down as a FUSE_RSP
      wire leaf_link = g_link[leaf+1].g_class[0].flight_reg != 2'd0;
      wire hub_buffer = u_net.u_hub.g_port[leaf].u_child.req_valid_reg;
      wire [7:0] hub_id = u_net.u_hub.g_port[leaf].u_child.req_buffer_reg[7:0];
      wire root_link = root_flight_reg[leaf];
      wire       root_buffer = u_net.u_root.u_link.req_valid_reg &&
          u_net.u_root.u_link.req_buffer_reg[7:0] == leaf;
      wire access = u_net.u_root.u_fuse.busy && u_net.u_root.u_fuse.access_id_reg == leaf;
      wire       response = u_net.u_root.u_fuse.response_valid_reg &&
          u_net.u_root.u_fuse.response_id_reg == leaf;
      wire [2:0] places = {2'd0, leaf_link} + {2'd0, hub_buffer} + {2'd0, root_link} +
          {2'd0, root_buffer} + {2'd0, access} + {2'd0, response} + {2'd0, down_reg};
      wire [1:0] leaf_state = u_net.g_leaf[leaf].u_leaf.fuse_state_reg;
      wire response_sent = u_net.u_root.u_send.response_taken &&
          u_net.u_root.u_send.response_id == leaf;

      always @(posedge clk) begin
        if (!rst_n) begin
          down_reg <= 1'b0;
        end else if (response_sent) begin
          down_reg <= 1'b1;
        end else if (answered[leaf]) begin
          down_reg <= 1'b0;
        end
      end

      wire response_moving = (send_busy && u_net.u_root.u_send.fuse_reg &&
                              u_net.u_root.u_send.copy_id_reg == leaf) ||
          (u_net.u_root.u_link.dn_valid_reg && down_fuse_reg[0] && down_id_reg[0] == leaf) ||
          (hub_rx_valid && down_fuse_reg[1] && down_id_reg[1] == leaf) ||
          (u_net.u_hub.g_port[leaf].u_child.dn_valid_reg && down_fuse_reg[2] &&
           down_id_reg[2] == leaf) ||
          (u_net.g_leaf[leaf].u_leaf.u_link.u_rx.valid_reg && down_fuse_reg[3] &&
           down_id_reg[3] == leaf);

      l_response_moving :
      assert property (@(posedge clk) first_reg || !response_moving || down_reg);
      l_places :
      assert property (@(posedge clk) first_reg || places == {1'b0, flight_reg});
      l_hub_id :
      assert property (@(posedge clk) first_reg || !hub_buffer || hub_id == leaf);
      l_leaf_state :
      assert property (@(posedge clk) first_reg ||
          ((leaf_state == FUSE_WAIT || leaf_state == FUSE_STALE) == (flight_reg == 2'd1)));
      l_leaf_position :
      assert property (@(posedge clk) first_reg ||
          !u_net.g_leaf[leaf].u_leaf.u_link.u_rx.valid_reg ||
          (rx_index == down_index_reg[3] && (rx_index < 3'd2 ||
           u_net.g_leaf[leaf].u_leaf.u_link.u_rx.final_reg == down_final_reg[3])));

      a_flight_at_most_one :
      assert property (@(posedge clk) first_reg || flight_reg <= 2'd1);
      a_no_second_request :
      assert property (@(posedge clk) !rst_n || !sent[leaf] || flight_reg == 2'd0);
      a_answer_expected :
      assert property (@(posedge clk) !rst_n || !answered[leaf] || flight_reg == 2'd1);
      a_answer_to_requester :
      assert property (@(posedge clk) !rst_n || !answered[leaf] || answer_id_ok[leaf]);
    end
  endgenerate

`endif

`ifdef HB_TAN_COVER
  // ================================================================ covers
  // Used with HB_PROVE_ANSWER in a BMC run, to show from reset that every
  // property is exercised.
  wire settled = !first_reg && rst_n;

  c_pulse_leaf0 :
  cover property (@(posedge clk) m_fuse_prog && m_fuse_prog_addr < 8'd128);
  c_pulse_leaf1 :
  cover property (@(posedge clk) m_fuse_prog && m_fuse_prog_addr >= 8'd128);
  c_refused :
  cover property (@(posedge clk) settled && u_net.u_root.u_fuse.start_refuse);
  c_answer_leaf0 :
  cover property (@(posedge clk) settled && answered[0]);
  c_answer_leaf1 :
  cover property (@(posedge clk) settled && answered[1]);
  c_register_answer :
  cover property (@(posedge clk) settled && u_net.u_root.u_host.answer);
  c_both_classes :
  cover property (@(posedge clk) settled && u_net.u_hub.req_valid[0] && u_net.u_hub.rsp_valid[1]);
`endif

endmodule

// =============================================================================
// hb_tan_net_checker.sv : network window, answer and credit assertions
// =============================================================================

module hb_tan_net_checker #(
    parameter int                   LEAVES        = 4,
    parameter int                   LINKS         = 6,
    parameter int                   BOX_ADDR_BITS = 13,
    parameter logic [LEAVES*32-1:0] WIN_BASE      = '0,
    parameter logic [LEAVES*32-1:0] WIN_SIZE      = '0
) (
    input logic clk,
    input logic rst_n,

    // fuse server of the root
    input logic                     request_pop,
    input logic [              7:0] request_id,
    input logic                     m_fuse_read,
    input logic [BOX_ADDR_BITS-6:0] m_fuse_addr,
    input logic                     m_fuse_prog,
    input logic [BOX_ADDR_BITS-1:0] m_fuse_prog_addr,

    // leaf k is the leaf with identifier k
    input logic [  LEAVES-1:0] leaf_sent,
    input logic [  LEAVES-1:0] leaf_rx_valid,
    input logic [LEAVES*3-1:0] leaf_rx_index,
    input logic [LEAVES*8-1:0] leaf_rx_flit,
    input logic [  LEAVES-1:0] leaf_rx_last,

    // both ends of every link
    input logic [  LINKS-1:0] child_take,
    input logic [  LINKS-1:0] child_class,
    input logic [LINKS*2-1:0] child_credit,
    input logic [LINKS*2-1:0] child_returned,
    input logic [LINKS*2-1:0] parent_pulse,
    input logic [LINKS*2-1:0] parent_full,
    input logic [  LINKS-1:0] parent_valid,
    input logic [LINKS*3-1:0] parent_index,
    input logic [  LINKS-1:0] parent_last,
    input logic [  LINKS-1:0] parent_class
);

  localparam logic [1:0] TYPE_FUSE_RSP = 2'd1;

  // ---------------------------------------------------------------- window
  // The requester is the identifier of the FUSE_REQ last popped from the
  // root's buffer.
  logic        owner_valid_reg;
  logic [ 7:0] owner_reg;
  logic        owner_known;
  logic [31:0] window_base;
  logic [31:0] window_end;
  logic [31:0] pulse_bit;
  logic [31:0] read_bit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_valid_reg <= 1'b0;
    end else if (request_pop) begin
      owner_valid_reg <= 1'b1;
      owner_reg       <= request_id;
    end
  end

  assign owner_known = owner_valid_reg && (32'(owner_reg) < LEAVES);
  assign window_base = owner_known ? WIN_BASE[owner_reg*32+:32] : '0;
  assign window_end  = owner_known ? window_base + WIN_SIZE[owner_reg*32+:32] : '0;
  assign pulse_bit   = 32'(m_fuse_prog_addr);
  assign read_bit    = 32'(m_fuse_addr) << 5;

  a_net_pulse_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fuse_prog |-> owner_known && (pulse_bit >= window_base) && (pulse_bit < window_end));

  a_net_read_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fuse_read |-> owner_known && (read_bit >= window_base) && (read_bit < window_end));

  // ---------------------------------------------------------------- answers
  // A request counts from the cycle its leaf's link takes the FUSE_REQ to
  // the cycle the last flit of its FUSE_RSP is captured at the leaf.
  for (genvar k = 0; k < LEAVES; k++) begin : g_leaf
    logic [7:0] id_reg;
    logic [1:0] type_reg;
    logic [1:0] flight_reg;
    logic       answered;

    always_ff @(posedge clk) begin
      if (leaf_rx_valid[k] && (leaf_rx_index[k*3+:3] == 3'd0)) begin
        id_reg <= leaf_rx_flit[k*8+:8];
      end
      if (leaf_rx_valid[k] && (leaf_rx_index[k*3+:3] == 3'd1)) begin
        type_reg <= leaf_rx_flit[k*8+:2];
      end
    end

    assign answered = leaf_rx_last[k] && (type_reg == TYPE_FUSE_RSP);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flight_reg <= 2'd0;
      end else begin
        flight_reg <= flight_reg + 2'(leaf_sent[k]) - 2'(answered);
      end
    end

    a_net_one_request :
    assert property (@(posedge clk) disable iff (!rst_n) leaf_sent[k] |-> (flight_reg == 2'd0));

    a_net_answer_expected :
    assert property (@(posedge clk) disable iff (!rst_n) answered |-> (flight_reg == 2'd1));

    a_net_answer_to_requester :
    assert property (@(posedge clk) disable iff (!rst_n) answered |-> (id_reg == 8'(k)));
  end

  // ---------------------------------------------------------------- credits
  // A packet is in flight from the cycle the child end takes it to the cycle
  // its last flit is captured at the parent end. Per link and class, the
  // held credit, the returned credit, the pulse on the wire, the packet in
  // flight and the buffered packet add up to one.
  for (genvar link = 0; link < LINKS; link++) begin : g_link
    for (genvar c = 0; c < 2; c++) begin : g_class
      localparam int Bit = 2 * link + c;
      logic [1:0] flight_reg;
      logic       sent;
      logic       arrived;
      logic       in_packet;
      logic [2:0] total;

      assign sent = child_take[link] && (child_class[link] == c[0]);
      assign arrived = parent_last[link] && (parent_class[link] == c[0]);
      assign in_packet = parent_valid[link] && (parent_index[link*3+:3] != 3'd0) &&
          (parent_class[link] == c[0]);
      assign total = 3'(child_credit[Bit]) + 3'(child_returned[Bit]) + 3'(parent_pulse[Bit]) +
          3'(flight_reg) + 3'(parent_full[Bit]);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          flight_reg <= 2'd0;
        end else begin
          flight_reg <= flight_reg + 2'(sent) - 2'(arrived);
        end
      end

      a_net_no_write_when_full :
      assert property (@(posedge clk) disable iff (!rst_n) in_packet |-> !parent_full[Bit]);

      a_net_credit_at_most_one :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(child_credit[Bit] && child_returned[Bit]));

      a_net_conservation :
      assert property (@(posedge clk) disable iff (!rst_n) total == 3'd1);
    end
  end

endmodule

// ---------------------------------------------------------------- binds
// The test build wraps hb_tan_stress, so this one bind serves both network
// benches. Link 0 joins the root to hub A, link 1 hub A port 0 to hub B,
// links 2 and 3 hub A ports 1 and 2 to leaves 2 and 3, and links 4 and 5
// hub B ports 0 and 1 to leaves 0 and 1.

bind hb_tan_stress hb_tan_net_checker #(
    .LEAVES       (LEAVES),
    .LINKS        (6),
    .BOX_ADDR_BITS(BOX_ADDR_BITS),
    .WIN_BASE     (WIN_BASE),
    .WIN_SIZE     (WIN_SIZE)
) u_hb_tan_net_checker (
    .clk(clk),
    .rst_n(rst_n),
    .request_pop(u_root.rx_req_pop),
    .request_id(u_root.rx_req_packet[7:0]),
    .m_fuse_read(m_fuse_read),
    .m_fuse_addr(m_fuse_addr),
    .m_fuse_prog(m_fuse_prog),
    .m_fuse_prog_addr(m_fuse_prog_addr),
    .leaf_sent({
      g_leaf[3].u_leaf.u_link.take && !g_leaf[3].u_leaf.u_link.tx_class,
      g_leaf[2].u_leaf.u_link.take && !g_leaf[2].u_leaf.u_link.tx_class,
      g_leaf[1].u_leaf.u_link.take && !g_leaf[1].u_leaf.u_link.tx_class,
      g_leaf[0].u_leaf.u_link.take && !g_leaf[0].u_leaf.u_link.tx_class
    }),
    .leaf_rx_valid({
      g_leaf[3].u_leaf.u_link.rx_valid,
      g_leaf[2].u_leaf.u_link.rx_valid,
      g_leaf[1].u_leaf.u_link.rx_valid,
      g_leaf[0].u_leaf.u_link.rx_valid
    }),
    .leaf_rx_index({
      g_leaf[3].u_leaf.u_link.rx_index,
      g_leaf[2].u_leaf.u_link.rx_index,
      g_leaf[1].u_leaf.u_link.rx_index,
      g_leaf[0].u_leaf.u_link.rx_index
    }),
    .leaf_rx_flit({
      g_leaf[3].u_leaf.u_link.rx_flit,
      g_leaf[2].u_leaf.u_link.rx_flit,
      g_leaf[1].u_leaf.u_link.rx_flit,
      g_leaf[0].u_leaf.u_link.rx_flit
    }),
    .leaf_rx_last({
      g_leaf[3].u_leaf.u_link.rx_last,
      g_leaf[2].u_leaf.u_link.rx_last,
      g_leaf[1].u_leaf.u_link.rx_last,
      g_leaf[0].u_leaf.u_link.rx_last
    }),
    .child_take({
      g_leaf[1].u_leaf.u_link.take,
      g_leaf[0].u_leaf.u_link.take,
      g_leaf[3].u_leaf.u_link.take,
      g_leaf[2].u_leaf.u_link.take,
      u_hub_b.u_parent.take,
      u_hub_a.u_parent.take
    }),
    .child_class({
      g_leaf[1].u_leaf.u_link.tx_class,
      g_leaf[0].u_leaf.u_link.tx_class,
      g_leaf[3].u_leaf.u_link.tx_class,
      g_leaf[2].u_leaf.u_link.tx_class,
      u_hub_b.u_parent.tx_class,
      u_hub_a.u_parent.tx_class
    }),
    .child_credit({
      g_leaf[1].u_leaf.u_link.credit_reg,
      g_leaf[0].u_leaf.u_link.credit_reg,
      g_leaf[3].u_leaf.u_link.credit_reg,
      g_leaf[2].u_leaf.u_link.credit_reg,
      u_hub_b.u_parent.credit_reg,
      u_hub_a.u_parent.credit_reg
    }),
    .child_returned({
      g_leaf[1].u_leaf.u_link.returned_reg,
      g_leaf[0].u_leaf.u_link.returned_reg,
      g_leaf[3].u_leaf.u_link.returned_reg,
      g_leaf[2].u_leaf.u_link.returned_reg,
      u_hub_b.u_parent.returned_reg,
      u_hub_a.u_parent.returned_reg
    }),
    .parent_pulse({
      u_hub_b.g_port[1].u_child.credit_reg,
      u_hub_b.g_port[0].u_child.credit_reg,
      u_hub_a.g_port[2].u_child.credit_reg,
      u_hub_a.g_port[1].u_child.credit_reg,
      u_hub_a.g_port[0].u_child.credit_reg,
      u_root.u_link.credit_reg
    }),
    .parent_full({
      u_hub_b.g_port[1].u_child.rsp_valid_reg,
      u_hub_b.g_port[1].u_child.req_valid_reg,
      u_hub_b.g_port[0].u_child.rsp_valid_reg,
      u_hub_b.g_port[0].u_child.req_valid_reg,
      u_hub_a.g_port[2].u_child.rsp_valid_reg,
      u_hub_a.g_port[2].u_child.req_valid_reg,
      u_hub_a.g_port[1].u_child.rsp_valid_reg,
      u_hub_a.g_port[1].u_child.req_valid_reg,
      u_hub_a.g_port[0].u_child.rsp_valid_reg,
      u_hub_a.g_port[0].u_child.req_valid_reg,
      u_root.u_link.rsp_valid_reg,
      u_root.u_link.req_valid_reg
    }),
    .parent_valid({
      u_hub_b.g_port[1].u_child.rx_valid,
      u_hub_b.g_port[0].u_child.rx_valid,
      u_hub_a.g_port[2].u_child.rx_valid,
      u_hub_a.g_port[1].u_child.rx_valid,
      u_hub_a.g_port[0].u_child.rx_valid,
      u_root.u_link.rx_valid
    }),
    .parent_index({
      u_hub_b.g_port[1].u_child.rx_index,
      u_hub_b.g_port[0].u_child.rx_index,
      u_hub_a.g_port[2].u_child.rx_index,
      u_hub_a.g_port[1].u_child.rx_index,
      u_hub_a.g_port[0].u_child.rx_index,
      u_root.u_link.rx_index
    }),
    .parent_last({
      u_hub_b.g_port[1].u_child.rx_last,
      u_hub_b.g_port[0].u_child.rx_last,
      u_hub_a.g_port[2].u_child.rx_last,
      u_hub_a.g_port[1].u_child.rx_last,
      u_hub_a.g_port[0].u_child.rx_last,
      u_root.u_link.rx_last
    }),
    .parent_class({
      u_hub_b.g_port[1].u_child.packet_class,
      u_hub_b.g_port[0].u_child.packet_class,
      u_hub_a.g_port[2].u_child.packet_class,
      u_hub_a.g_port[1].u_child.packet_class,
      u_hub_a.g_port[0].u_child.packet_class,
      u_root.u_link.packet_class
    })
);


// =============================================================================
// hb_tan_coverage.svh : covergroups of the network's cover points
// =============================================================================

// ---------------------------------------------------------------- link kinds
localparam int TAN_LINK_ROOT     = 0;
localparam int TAN_LINK_HUB_HUB  = 1;
localparam int TAN_LINK_HUB_LEAF = 2;

// ------------------------------------------------------------ leaf states
localparam int TAN_LEAF_IDLE      = 0;
localparam int TAN_LEAF_REGISTER  = 1;
localparam int TAN_LEAF_FUSE      = 2;
localparam int TAN_LEAF_PRESENTED = 3;

// ---------------------------------------------------------------- refusals
localparam int TAN_REFUSE_FUSE_READ      = 0;
localparam int TAN_REFUSE_FUSE_PROGRAM   = 1;
localparam int TAN_REFUSE_UNKNOWN_READ   = 2;
localparam int TAN_REFUSE_UNKNOWN_WRITE  = 3;
localparam int TAN_REFUSE_BROADCAST_READ = 4;

// ------------------------------------------------------- held host accesses
localparam int TAN_HELD_UNICAST_READ   = 0;
localparam int TAN_HELD_UNICAST_WRITE  = 1;
localparam int TAN_HELD_BROADCAST      = 2;
localparam int TAN_HELD_ROOT           = 3;
localparam int TAN_HELD_REFUSED        = 4;

// One up packet waiting in a hub, from the cycle after its last flit on the
// child link until its first flit on the parent link. Port PORTS stands for
// the merged broadcast response.
class hb_tan_cover_source;
  int     port;
  int     klass;
  longint whole_cycle;
  longint out_cycle;
endclass

class hb_tan_coverage;
  localparam int LEAVES = 4;
  localparam int LINKS  = 2 + LEAVES;
  localparam int HUBS   = 2;

  // Links are numbered root (0), hub A to hub B (1), then leaf k at 2 + k.
  // Hub A has ports hub B, leaf 2 and leaf 3, hub B leaves 0 and 1.
  int                 link_kind[LINKS] = '{TAN_LINK_ROOT, TAN_LINK_HUB_HUB, TAN_LINK_HUB_LEAF,
                                           TAN_LINK_HUB_LEAF, TAN_LINK_HUB_LEAF,
                                           TAN_LINK_HUB_LEAF};
  int                 link_hub[LINKS]  = '{-1, 0, 1, 1, 0, 0};
  int                 link_port[LINKS] = '{-1, 0, 0, 1, 1, 2};
  int                 hub_ports[HUBS]  = '{3, 2};

  hb_tan_ref          model;

  // sampled values
  int                 link;
  int                 kind;
  int                 klass;
  int                 broadcast;
  int                 refusal;
  int                 hub;
  int                 conflict;
  int                 reset;
  int                 state;
  int                 held;

  // packet framing per link and direction, 0 down and 1 up
  int                 position[LINKS][2];
  int                 length[LINKS][2];
  bit [7:0]           identifier[LINKS][2];
  bit [1:0]           packet_type[LINKS][2];
  bit                 flag[LINKS][2];

  // credits of each child end, as the cycle from which it is held again
  longint             credit_back[LINKS][2];
  bit                 credit_spent[LINKS][2];

  // packets waiting at each child end
  hb_tan_cover_source sources[HUBS][$];
  bit [7:0]           merge_pending[HUBS];
  bit                 leaf_request_waiting[LEAVES];
  bit                 leaf_response_waiting[LEAVES];
  bit                 leaf_program[LEAVES];
  bit                 previous_request[LEAVES];

  // leaf ports of the last cycle
  bit [LEAVES-1:0]    last_transfer;
  bit [LEAVES-1:0]    last_request;
  bit [LEAVES-1:0]    last_wait;

  // resets and host port
  bit                 previous_rst_n;
  bit [LEAVES-1:0]    previous_ctrl_rst_n;
  bit                 held_armed;
  int                 held_kind;
  longint             cycle;

  // ---------------------------------------------------------------- packets
  covergroup cg_tan_packet;
    cp_link: coverpoint link {
      bins root = {TAN_LINK_ROOT}; bins hub_hub = {TAN_LINK_HUB_HUB};
      bins hub_leaf = {TAN_LINK_HUB_LEAF};
    }
    cp_type: coverpoint kind {
      bins reg_req = {0}; bins fuse_rsp = {1}; bins fuse_req = {2}; bins reg_rsp = {3};
    }
    x_link_type: cross cp_link, cp_type;
  endgroup

  covergroup cg_tan_broadcast;
    cp_link: coverpoint link {
      bins root = {TAN_LINK_ROOT}; bins hub_hub = {TAN_LINK_HUB_HUB};
      bins hub_leaf = {TAN_LINK_HUB_LEAF};
    }
    cp_packet: coverpoint broadcast {bins request = {0}; bins response = {1}; bins error = {2};}
    x_link_packet: cross cp_link, cp_packet;
  endgroup

  covergroup cg_tan_refusal;
    cp_refusal: coverpoint refusal {
      bins fuse_read = {TAN_REFUSE_FUSE_READ}; bins fuse_program = {TAN_REFUSE_FUSE_PROGRAM};
      bins unknown_read = {TAN_REFUSE_UNKNOWN_READ};
      bins unknown_write = {TAN_REFUSE_UNKNOWN_WRITE};
      bins broadcast_read = {TAN_REFUSE_BROADCAST_READ};
    }
  endgroup

  // ------------------------------------------------------------ flow control
  covergroup cg_tan_credit;
    cp_link: coverpoint link {
      bins root = {TAN_LINK_ROOT}; bins hub_hub = {TAN_LINK_HUB_HUB};
      bins hub_leaf = {TAN_LINK_HUB_LEAF};
    }
    cp_class: coverpoint klass {bins request = {0}; bins response = {1};}
    x_link_class: cross cp_link, cp_class;
  endgroup

  covergroup cg_tan_arbiter;
    cp_hub: coverpoint hub {bins hub_a = {0}; bins hub_b = {1};}
    cp_conflict: coverpoint conflict {bins ports = {0}; bins classes = {1};}
    x_hub_conflict: cross cp_hub, cp_conflict;
  endgroup

  // ------------------------------------------------------------------ resets
  covergroup cg_tan_reset;
    cp_reset: coverpoint reset {bins network = {0}; bins controller = {1};}
    cp_state: coverpoint state {
      bins idle = {TAN_LEAF_IDLE}; bins register_transfer = {TAN_LEAF_REGISTER};
      bins fuse_in_flight = {TAN_LEAF_FUSE}; bins response_presented = {TAN_LEAF_PRESENTED};
    }
    x_reset_state: cross cp_reset, cp_state;
  endgroup

  covergroup cg_tan_held;
    cp_access: coverpoint held {
      bins unicast_read = {TAN_HELD_UNICAST_READ}; bins unicast_write = {TAN_HELD_UNICAST_WRITE};
      bins broadcast_write = {TAN_HELD_BROADCAST}; bins root = {TAN_HELD_ROOT};
      bins refused = {TAN_HELD_REFUSED};
    }
  endgroup

  function new();
    cg_tan_packet    = new();
    cg_tan_broadcast = new();
    cg_tan_refusal   = new();
    cg_tan_credit    = new();
    cg_tan_arbiter   = new();
    cg_tan_reset     = new();
    cg_tan_held      = new();
    model            = new(LEAVES, 8192, 6, 12);
    previous_rst_n   = 1'b1;
    previous_ctrl_rst_n = '1;
    clear_links();
  endfunction

  // ---------------------------------------------------------------- monitor
  // Called at every falling edge with the port values that the next rising
  // edge samples. Link vectors hold link l at bit l (flits at 8 l).
  function void clock(bit rst_n, bit [LINKS-1:0] dn_valid, bit [LINKS*8-1:0] dn_flit,
                      bit [LINKS-1:0] up_valid, bit [LINKS*8-1:0] up_flit,
                      bit [LINKS*2-1:0] up_credit, bit [LEAVES-1:0] ctrl_rst_n,
                      bit [LEAVES-1:0] apb_psel, bit [LEAVES-1:0] apb_penable,
                      bit [LEAVES-1:0] apb_pready, bit [LEAVES-1:0] fuse_request,
                      bit [LEAVES-1:0] fuse_wait, bit psel, bit penable, bit pwrite,
                      bit [19:0] paddr, bit pready, bit pslverr);
    cycle++;

    // Either reset forces the leaf's PSEL low and the network reset its wait
    // high at once, so the leaf state comes from the cycle before the reset.
    // A transfer in its last access cycle has ended by then.
    if (!rst_n) begin
      if (previous_rst_n) begin
        reset = 0;
        for (int leaf = 0; leaf < LEAVES; leaf++) leaf_state(leaf);
        held_armed = psel;
        held_kind  = held_access(pwrite, paddr);
      end
      if (!psel) held_armed = 1'b0;
      previous_ctrl_rst_n = ctrl_rst_n;
      clear_links();
      previous_rst_n = rst_n;
      keep_leaf_ports(apb_psel, apb_penable, apb_pready, fuse_request, fuse_wait);
      return;
    end
    if (!previous_rst_n && held_armed && psel) begin
      held = held_kind;
      cg_tan_held.sample();
    end
    held_armed     = 1'b0;
    previous_rst_n = rst_n;

    // controller resets
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      if (previous_ctrl_rst_n[leaf] && !ctrl_rst_n[leaf]) begin
        reset = 1;
        leaf_state(leaf);
      end
      previous_ctrl_rst_n[leaf] = ctrl_rst_n[leaf];
    end

    // fuse accesses waiting at the leaves
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      if (fuse_request[leaf] && !previous_request[leaf] && ctrl_rst_n[leaf])
        leaf_request_waiting[leaf] = 1'b1;
      previous_request[leaf] = fuse_request[leaf];
    end

    // host refusals
    if (psel && penable && pready && pslverr &&
        model.host_kind(pwrite, paddr) == TAN_HOST_REFUSED) begin
      if (paddr[19:12] == TAN_ID_BROADCAST) refusal = TAN_REFUSE_BROADCAST_READ;
      else refusal = pwrite ? TAN_REFUSE_UNKNOWN_WRITE : TAN_REFUSE_UNKNOWN_READ;
      cg_tan_refusal.sample();
    end

    // credit pulses, taken back two cycles after they are on the link
    for (int l = 0; l < LINKS; l++)
      for (int c = 0; c < 2; c++)
        if (up_credit[2*l+c]) credit_back[l][c] = cycle + 2;

    for (int l = 0; l < LINKS; l++) begin
      frame(l, 0, dn_valid[l], dn_flit[8*l+:8]);
      frame(l, 1, up_valid[l], up_flit[8*l+:8]);
    end

    credits();
    for (int h = 0; h < HUBS; h++) arbiter(h);
    keep_leaf_ports(apb_psel, apb_penable, apb_pready, fuse_request, fuse_wait);
  endfunction

  function void keep_leaf_ports(bit [LEAVES-1:0] apb_psel, bit [LEAVES-1:0] apb_penable,
                                bit [LEAVES-1:0] apb_pready, bit [LEAVES-1:0] fuse_request,
                                bit [LEAVES-1:0] fuse_wait);
    last_transfer = apb_psel & ~(apb_penable & apb_pready);
    last_request  = fuse_request;
    last_wait     = fuse_wait;
  endfunction

  function void clear_links();
    foreach (position[l, d]) begin
      position[l][d]     = 0;
      credit_spent[l][d] = 1'b0;
    end
    foreach (sources[h]) begin
      sources[h].delete();
      merge_pending[h] = '0;
    end
    // A request held across a network reset is sent again as a new access.
    foreach (leaf_request_waiting[leaf]) begin
      leaf_request_waiting[leaf]  = 1'b0;
      leaf_response_waiting[leaf] = 1'b0;
      previous_request[leaf]      = 1'b0;
    end
  endfunction

  function int held_access(bit write, bit [19:0] address);
    case (model.host_kind(write, address))
      TAN_HOST_ROOT:      return TAN_HELD_ROOT;
      TAN_HOST_UNICAST:   return write ? TAN_HELD_UNICAST_WRITE : TAN_HELD_UNICAST_READ;
      TAN_HOST_BROADCAST: return TAN_HELD_BROADCAST;
      default:            return TAN_HELD_REFUSED;
    endcase
  endfunction

  function void leaf_state(int leaf);
    bit any = 1'b0;
    if (last_transfer[leaf]) begin
      state = TAN_LEAF_REGISTER;
      cg_tan_reset.sample();
      any = 1'b1;
    end
    if (last_request[leaf]) begin
      state = last_wait[leaf] ? TAN_LEAF_FUSE : TAN_LEAF_PRESENTED;
      cg_tan_reset.sample();
      any = 1'b1;
    end
    if (!any) begin
      state = TAN_LEAF_IDLE;
      cg_tan_reset.sample();
    end
  endfunction

  // ------------------------------------------------------------------ links
  function void frame(int l, int direction, bit valid, bit [7:0] flit);
    if (!valid) begin
      position[l][direction] = 0;
      return;
    end
    case (position[l][direction])
      0: identifier[l][direction] = flit;
      1: begin
        packet_type[l][direction] = flit[1:0];
        flag[l][direction]        = flit[2];
        case (flit[1:0])
          TAN_REG_REQ:  length[l][direction] = flit[2] ? 8 : 4;
          TAN_FUSE_REQ: length[l][direction] = 4;
          default:      length[l][direction] = 6;
        endcase
        header(l, identifier[l][direction], flit[1:0], flit[2]);
      end
      default: ;
    endcase
    position[l][direction]++;
    if (position[l][direction] >= 2 && position[l][direction] == length[l][direction]) begin
      last(l, identifier[l][direction], packet_type[l][direction], flag[l][direction]);
      position[l][direction] = 0;
    end
  endfunction

  function int port_of(int h, bit [7:0] id);
    if (id == TAN_ID_BROADCAST) return hub_ports[h];
    if (h == 0) return id <= 1 ? 0 : id - 1;
    return id;
  endfunction

  // Header of a packet, one cycle after its first flit
  function void header(int l, bit [7:0] id, bit [1:0] code, bit packet_flag);
    link = link_kind[l];
    kind = code;
    cg_tan_packet.sample();
    if (id == TAN_ID_BROADCAST) begin
      broadcast = code == TAN_REG_REQ ? 0 : packet_flag ? 2 : 1;
      cg_tan_broadcast.sample();
    end

    // up packet leaving a child end
    if (code[1]) begin
      credit_spent[l][code[0]] = 1'b1;
      credit_back[l][code[0]]  = longint'(1) << 62;
      if (l >= 2) begin
        if (code == TAN_FUSE_REQ) begin
          leaf_request_waiting[l-2] = 1'b0;
          leaf_program[l-2]         = packet_flag;
        end else leaf_response_waiting[l-2] = 1'b0;
      end else begin
        int h = l;
        int port = port_of(h, id);
        foreach (sources[h][k])
          if (sources[h][k].out_cycle < 0 && sources[h][k].port == port &&
              sources[h][k].klass == code[0]) begin
            sources[h][k].out_cycle = cycle - 1;
            break;
          end
      end
    end

    // broadcast passing a hub
    if (code == TAN_REG_REQ && id == TAN_ID_BROADCAST && l <= 1)
      merge_pending[l] = 8'((1 << hub_ports[l]) - 1);

    // refused fuse response reaching its leaf
    if (code == TAN_FUSE_RSP && packet_flag && l >= 2) begin
      refusal = leaf_program[l-2] ? TAN_REFUSE_FUSE_PROGRAM : TAN_REFUSE_FUSE_READ;
      cg_tan_refusal.sample();
    end
  endfunction

  // Last flit of a packet
  function void last(int l, bit [7:0] id, bit [1:0] code, bit packet_flag);
    int h = link_hub[l];
    if (code == TAN_REG_REQ && l >= 2 && (id == l - 2 || id == TAN_ID_BROADCAST))
      leaf_response_waiting[l-2] = 1'b1;
    if (!code[1] || h < 0) return;

    // A merged response replaces the broadcast responses of every port.
    if (code == TAN_REG_RSP && id == TAN_ID_BROADCAST) begin
      merge_pending[h][link_port[l]] = 1'b0;
      if (merge_pending[h] == 0) add_source(h, hub_ports[h], 1, cycle + 1);
      return;
    end
    add_source(h, link_port[l], code[0], cycle);
  endfunction

  function void add_source(int h, int port, int source_class, longint whole);
    hb_tan_cover_source source = new();
    source.port        = port;
    source.klass       = source_class;
    source.whole_cycle = whole;
    source.out_cycle   = -1;
    sources[h].push_back(source);
  endfunction

  // ------------------------------------------------------------ flow control
  // A class credit of a child end is at zero while a packet of that class
  // waits there.
  function void credits();
    for (int l = 0; l < LINKS; l++)
      for (int c = 0; c < 2; c++) begin
        bit waiting = 1'b0;
        if (!credit_spent[l][c] || credit_back[l][c] <= cycle) continue;
        if (l >= 2) waiting = c == 0 ? leaf_request_waiting[l-2] : leaf_response_waiting[l-2];
        else
          foreach (sources[l][k])
            if (sources[l][k].klass == c && sources[l][k].out_cycle < 0 &&
                sources[l][k].whole_cycle <= cycle - 2)
              waiting = 1'b1;
        if (waiting) begin
          link  = link_kind[l];
          klass = c;
          cg_tan_credit.sample();
        end
      end
  endfunction

  // The hub decides at cycle d among packets whole since d - 2, and the one
  // it takes shows its first flit at d + 1 and its header at d + 2, so the
  // decision two cycles back is judged now.
  function void arbiter(int h);
    longint decision = cycle - 2;
    bit [8:0] ports = '0;
    bit [1:0] classes = '0;
    foreach (sources[h][k]) begin
      hb_tan_cover_source source = sources[h][k];
      if (source.whole_cycle <= decision - 2 &&
          (source.out_cycle < 0 || source.out_cycle >= decision + 1)) begin
        ports[source.port]    = 1'b1;
        classes[source.klass] = 1'b1;
      end
    end
    hub = h;
    if ($countones(ports) >= 2) begin
      conflict = 0;
      cg_tan_arbiter.sample();
    end
    if (classes == 2'b11) begin
      conflict = 1;
      cg_tan_arbiter.sample();
    end
    for (int k = sources[h].size() - 1; k >= 0; k--)
      if (sources[h][k].out_cycle >= 0 && sources[h][k].out_cycle < decision + 1)
        sources[h].delete(k);
  endfunction
endclass

// =============================================================================
// hb_tan_test_model_base.sv : leaf link log for the protocol model cases
// =============================================================================

class hb_tan_link_packet;
  int        leaf;
  bit        up;
  bit [ 7:0] id;
  bit [ 1:0] code;
  bit        flag;
  bit [63:0] bits;
  longint    first_cycle;  // edge that captured flit 0
  longint    last_cycle;   // edge that captured the last flit

  function int fuse_address();
    return int'(bits[31:16]);
  endfunction

  function bit [31:0] data();
    return bits[47:16];
  endfunction

  function string describe();
    string names[4] = '{"REG_REQ", "FUSE_RSP", "FUSE_REQ", "REG_RSP"};
    return $sformatf("leaf %0d %s %s id %0d flag %0d address %0d, cycles %0d to %0d", leaf,
                     up ? "up" : "down", names[code], id, flag, fuse_address(), first_cycle,
                     last_cycle);
  endfunction
endclass

virtual class hb_tan_test_model_base extends hb_tan_test_base;
  localparam int LEAVES = 4;

  // whole packets seen on each leaf link and on the up links of hub A and
  // hub B, oldest first
  hb_tan_link_packet packets[LEAVES][$];
  hb_tan_link_packet trunk_ups[2][$];
  int                framing_errors;

  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  // ------------------------------------------------------------ link log
  // The leaf links are read from the wires the testbench top gathers for
  // coverage, in the order root, hub B, leaves 0 to 3.
  function int packet_length(bit [1:0] code, bit flag);
    case (code)
      TAN_REG_REQ:  return flag ? 8 : 4;
      TAN_FUSE_REQ: return 4;
      default:      return 6;
    endcase
  endfunction

  function string link_name(int leaf);
    if (leaf == -2) return "hub A";
    if (leaf == -1) return "hub B";
    return $sformatf("leaf %0d", leaf);
  endfunction

  task watch_links();
    bit [63:0] word[LEAVES+2][2];
    int        index[LEAVES+2][2];
    int        length[LEAVES+2][2];
    longint    first[LEAVES+2][2];

    foreach (index[leaf, direction]) index[leaf][direction] = 0;
    forever begin
      bit [ 5:0] dn_valid;
      bit [47:0] dn_flit;
      bit [ 5:0] up_valid;
      bit [47:0] up_flit;

      @(negedge env.vhost.clk);
      dn_valid = tb_tan_stress.link_dn_valid;
      dn_flit  = tb_tan_stress.link_dn_flit;
      up_valid = tb_tan_stress.link_up_valid;
      up_flit  = tb_tan_stress.link_up_flit;

      // leaf -1 and -2 stand for the up links of hub B and hub A
      for (int leaf = -2; leaf < LEAVES; leaf++)
        for (int direction = leaf < 0 ? 1 : 0; direction < 2; direction++) begin
          int       slot = leaf < 0 ? LEAVES + leaf + 2 : leaf;
          bit       valid = direction ? up_valid[2+leaf] : dn_valid[2+leaf];
          bit [7:0] flit = direction ? up_flit[(2+leaf)*8+:8] : dn_flit[(2+leaf)*8+:8];
          longint   cycle = env.vhost.cycle + 1;

          // A reset edge clears both link ends, so a partial packet is lost.
          if (env.vhost.rst_n !== 1'b1) begin
            index[slot][direction] = 0;
            continue;
          end
          if (!valid) begin
            if (index[slot][direction] != 0) begin
              framing_errors++;
              void'(env.sb.check(0, $sformatf("%s %s link: packet cut after %0d flits at cycle %0d",
                                              link_name(leaf), direction ? "up" : "down",
                                              index[slot][direction], cycle)));
            end
            index[slot][direction] = 0;
            continue;
          end

          if (index[slot][direction] == 0) begin
            word[slot][direction]   = '0;
            first[slot][direction]  = cycle;
            length[slot][direction] = 8;
          end
          word[slot][direction][index[slot][direction]*8+:8] = flit;
          if (index[slot][direction] == 1) length[slot][direction] = packet_length(flit[1:0], flit[2]);
          index[slot][direction]++;

          if (index[slot][direction] == length[slot][direction]) begin
            hb_tan_link_packet packet = new();
            packet.leaf        = leaf;
            packet.up          = direction;
            packet.bits        = word[slot][direction];
            packet.id          = packet.bits[7:0];
            packet.code        = packet.bits[9:8];
            packet.flag        = packet.bits[10];
            packet.first_cycle = first[slot][direction];
            packet.last_cycle  = cycle;
            if (leaf < 0) trunk_ups[leaf+2].push_back(packet);
            else packets[leaf].push_back(packet);
            if (env.model.trace) $display("link %0d: %s", cycle, packet.describe());
            index[slot][direction] = 0;
          end
        end
    end
  endtask

  task start_links();
    fork
      watch_links();
    join_none
  endtask

  // ------------------------------------------------------------- queries
  // fuse packets of a leaf whose first flit lies in [from, to]
  function void fuse_packets(int leaf, bit up, longint from, longint to,
                             ref hb_tan_link_packet found[$]);
    found.delete();
    foreach (packets[leaf][k]) begin
      hb_tan_link_packet packet = packets[leaf][k];
      if (packet.up == up && packet.code == (up ? TAN_FUSE_REQ : TAN_FUSE_RSP) &&
          packet.first_cycle >= from && packet.first_cycle <= to)
        found.push_back(packet);
    end
  endfunction

  // box accesses on one word or bit that started in [from, to]
  function int box_accesses(bit pulse, int address, longint from, longint to);
    int count = 0;
    foreach (fuse_box.history[k]) begin
      hb_tan_box_access access = fuse_box.history[k];
      if (access.pulse == pulse && access.address == address && access.start_cycle >= from &&
          access.start_cycle <= to)
        count++;
    end
    return count;
  endfunction

  function int box_accesses_any(longint from, longint to);
    int count = 0;
    foreach (fuse_box.history[k])
      if (fuse_box.history[k].start_cycle >= from && fuse_box.history[k].start_cycle <= to) count++;
    return count;
  endfunction

  function int box_address(int leaf, bit pulse, int address);
    return pulse ? env.model.box_bit(leaf, address) : env.model.box_word(leaf, address);
  endfunction

  function bit inside_window(int leaf, bit pulse, int address);
    return pulse ? env.model.program_inside(leaf, address) : env.model.read_inside(leaf, address);
  endfunction

  // an address outside a leaf's window, which leaf 3 does not have
  function int outside_address(int leaf, bit pulse);
    if (pulse) return rng().range(env.win_size[leaf], (1 << env.fuse_addr_bits) - 1);
    return rng().range(env.win_size[leaf] / 32, (1 << (env.fuse_addr_bits - 5)) - 1);
  endfunction

  function int inside_address(int leaf, bit pulse);
    return pulse ? fresh_bit(leaf) : rng().below(env.win_size[leaf] / 32);
  endfunction

  // one root register read, checked against the model by the environment
  task read_root(bit [11:0] offset, output bit [31:0] data);
    env.read(tan_address(TAN_ID_ROOT, offset), data);
  endtask

  // Starts an access of a leaf one time unit after an edge, as soon as its
  // requester allows. Returns the edge that first sees the request.
  task raise(int leaf, bit pulse, int address, int count, output longint rise);
    env.requesters[leaf].claim_wait(20);
    env.stop_on_hang(env.requesters[leaf].busy && !env.requesters[leaf].requesting,
                     $sformatf("leaf %0d free to request at cycle %0d", leaf, env.now() + 1));
    fork
      env.requesters[leaf].run(pulse, address, count);
    join_none
    #0;
    rise = env.requesters[leaf].raise_cycle;
  endtask

  // Waits for a requester to finish, at most limit cycles.
  task finish(int leaf, int limit, string what);
    int waited = 0;
    while (env.requesters[leaf].busy && waited < limit) begin
      env.next_cycle();
      waited++;
    end
    env.stop_on_hang(!env.requesters[leaf].busy, $sformatf("%s: leaf %0d answered within %0d cycles",
                                                           what, leaf, limit));
  endtask

  // cycles from a leaf's request to its response on the down link, idle
  task calibrate(int leaf, bit pulse, output int to_request, output int to_response);
    longint            rise;
    hb_tan_link_packet found[$];
    int                address = inside_address(leaf, pulse);

    env.wait_quiet("calibration", 20);
    env.next_cycle();
    raise(leaf, pulse, address, 1, rise);
    finish(leaf, 2000, "calibration");
    env.cycles(10);
    fuse_packets(leaf, 1'b1, rise, env.now(), found);
    env.stop_on_hang(found.size() == 1, $sformatf("calibration: %0d FUSE_REQ of leaf %0d",
                                                  found.size(), leaf));
    to_request = int'(found[0].first_cycle - rise);
    void'(env.sb.compare(to_request, 1, $sformatf("calibration: leaf %0d request to first flit",
                                                  leaf)));
    fuse_packets(leaf, 1'b0, rise, env.now(), found);
    env.stop_on_hang(found.size() == 1, $sformatf("calibration: %0d FUSE_RSP to leaf %0d",
                                                  found.size(), leaf));
    to_response = int'(found[0].last_cycle - rise);
    env.sb.note($sformatf("leaf %0d idle %s: first flit of FUSE_REQ on %s, FUSE_RSP whole %0d cycles after the request",
                          leaf, pulse ? "program" : "read", hops(leaf, rise), to_response));
  endtask

  // cycles from a request to its first flit on each up link and to its box access
  function string hops(int leaf, longint rise);
    string             text = "";
    longint            last = rise;
    hb_tan_link_packet found[$];
    hb_tan_ref_request request = env.model.answered[env.model.answered.size()-1];

    fuse_packets(leaf, 1'b1, rise, rise + 1000, found);
    if (found.size() > 0) begin
      text = $sformatf("leaf link +%0d", found[0].first_cycle - rise);
      last = found[0].first_cycle;
    end
    for (int hub = 1; hub >= 0; hub--)
      foreach (trunk_ups[hub][k])
        if (trunk_ups[hub][k].code == TAN_FUSE_REQ && trunk_ups[hub][k].id == leaf &&
            trunk_ups[hub][k].first_cycle > last) begin
          text = {text, $sformatf(", %s link +%0d", hub ? "hub B" : "hub A",
                                  trunk_ups[hub][k].first_cycle - last)};
          last = trunk_ups[hub][k].first_cycle;
          break;
        end
    if (request.leaf == leaf && request.start_cycle > last)
      text = {text, $sformatf(", box access +%0d", request.start_cycle - last)};
    return text;
  endfunction
endclass

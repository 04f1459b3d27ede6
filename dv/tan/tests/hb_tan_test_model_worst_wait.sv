// =============================================================================
// hb_tan_test_model_worst_wait.sv : fuse wait with a register response ahead
// =============================================================================

class hb_tan_test_model_worst_wait extends hb_tan_test_model_base;
  int worst[LEAVES];
  int samples[LEAVES];
  int overlaps;

  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  // W <= (H + 1) D + 1 + (N - 2 + H) P + H Lr, with D = 6, G = 3 + D and
  // P = max(T + 1, G)
  function int wait_bound(int leaf);
    int levels   = env.hub_levels[leaf];
    int longest  = env.read_cycles_reset > env.pulse_cycles_reset ? env.read_cycles_reset :
                                                                    env.pulse_cycles_reset;
    int hop      = 6;
    int gap      = 3 + hop;
    int period   = longest + 1 > gap ? longest + 1 : gap;
    int response = 6;
    return (levels + 1) * hop + 1 + (LEAVES - 2 + levels) * period + levels * response;
  endfunction

  // Every leaf of the group requests in one cycle, and a host read of the
  // target leaf, or a broadcast write, starts offset cycles from it.
  task point(int group[$], int target, int offset);
    int                mark = env.model.answered.size();
    longint            rise[LEAVES];
    longint            latest = 0;
    bit [31:0]         data;
    bit                error;
    hb_tan_link_packet ups[$];
    string             what = $sformatf("leaves %p, host access to %0d at offset %0d", group,
                                        target, offset);

    env.next_cycle();
    fork
      begin
        repeat (offset < 0 ? -offset : 0) env.next_cycle();
        foreach (group[k]) begin
          bit pulse = rng().chance(75);
          raise(group[k], pulse, inside_address(group[k], pulse), 1, rise[group[k]]);
        end
      end
      begin
        repeat (offset > 0 ? offset : 0) env.next_cycle();
        if (target == TAN_ID_BROADCAST)
          env.host_access(1'b1, tan_address(target, plain_offset()), rng().next(), 4'hF, data,
                          error, 1);
        else env.host_access(1'b0, tan_address(target, plain_offset()), 0, 0, data, error, 1);
      end
    join
    foreach (group[k]) finish(group[k], 2000, what);
    env.cycles(12);

    foreach (group[k]) begin
      int                leaf = group[k];
      hb_tan_ref_request request = null;
      int                wait_cycles;

      void'(env.sb.compare(rise[leaf], rise[group[0]], $sformatf("%s: leaf %0d rise", what, leaf)));
      for (int n = mark; n < env.model.answered.size(); n++)
        if (env.model.answered[n].leaf == leaf) request = env.model.answered[n];
      fuse_packets(leaf, 1'b1, rise[leaf], env.now(), ups);
      if (!env.sb.compare(ups.size(), 1, $sformatf("%s: leaf %0d FUSE_REQ packets", what, leaf)))
        continue;
      if (!env.sb.check(request != null && request.start_cycle > ups[0].first_cycle,
                        $sformatf("%s: leaf %0d box access after its FUSE_REQ", what, leaf)))
        continue;

      // The host target's own REG_RSP can hold its up link when the read
      // starts first, so only the other leaves start at once.
      if ((leaf != target && target != TAN_ID_BROADCAST) || offset >= 0) begin
        void'(env.sb.compare(ups[0].first_cycle - rise[leaf], 1,
                             $sformatf("%s: leaf %0d request to first flit", what, leaf)));
      end
      wait_cycles = int'(request.start_cycle - ups[0].first_cycle);
      samples[leaf]++;
      if (wait_cycles > worst[leaf]) worst[leaf] = wait_cycles;
      if (request.start_cycle > latest) latest = request.start_cycle;
      void'(env.sb.check(wait_cycles <= wait_bound(leaf), $sformatf(
          "%s: leaf %0d waited %0d cycles from its first flit to its access, bound %0d", what,
          leaf, wait_cycles, wait_bound(leaf))));
    end

    // a register response on a group link while fuse requests wait
    foreach (group[k])
      foreach (packets[group[k]][n])
        if (packets[group[k]][n].up && packets[group[k]][n].code == TAN_REG_RSP &&
            packets[group[k]][n].first_cycle >= rise[group[0]] &&
            packets[group[k]][n].first_cycle < latest)
          overlaps++;
    env.wait_quiet(what, 20);
  endtask

  task body();
    // leaves 0 and 1 behind hub B, leaves 2 and 3 at hub A, then all four
    // with reads and with broadcast writes
    bit [3:0] groups[4] = '{4'b0011, 4'b1100, 4'b1111, 4'b1111};

    env.preload_box(50);
    start_links();
    env.wait_quiet("start", 20);

    foreach (groups[g]) begin
      int group[$];
      for (int leaf = 0; leaf < LEAVES; leaf++) if (groups[g][leaf]) group.push_back(leaf);
      for (int offset = -8; offset <= 31; offset++) begin
        int target = g < 2 ? group[(offset + 8) % 2] : g == 2 ? rng().below(LEAVES) :
                                                                TAN_ID_BROADCAST;
        point(group, target, offset);
      end
    end

    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      env.sb.measure($sformatf("rsp_ahead_worst_leaf%0d", leaf), worst[leaf]);
      env.sb.measure($sformatf("rsp_ahead_bound_leaf%0d", leaf), wait_bound(leaf));
      void'(env.sb.check(samples[leaf] >= 120, $sformatf("leaf %0d measured %0d waits", leaf,
                                                        samples[leaf])));
    end
    void'(env.sb.compare(wait_bound(0), 83, "bound of leaves 0 and 1"));
    void'(env.sb.compare(wait_bound(2), 58, "bound of leaves 2 and 3"));
    env.sb.measure("rsp_ahead_register_responses_amid_requests", overlaps);
    void'(env.sb.check(overlaps >= 40, $sformatf(
        "%0d register responses crossed a leaf link while fuse requests waited", overlaps)));
    void'(env.sb.compare(framing_errors, 0, "link framing errors"));
    env.check_root("after the sweep");
    env.check_box_image("after the sweep");
  endtask
endclass

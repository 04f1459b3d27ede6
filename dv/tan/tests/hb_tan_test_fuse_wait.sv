// =============================================================================
// hb_tan_test_fuse_wait.sv : worst fuse wait with every leaf reading
// =============================================================================

class hb_tan_test_fuse_wait extends hb_tan_test_base;
  int  rounds = 300;
  bit  running;

  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  task reader(int leaf);
    repeat (rounds) env.requesters[leaf].access(1'b0, rng().below(env.win_size[leaf] / 32), 1);
  endtask

  // register packets on the shared links while the leaves read
  task registers();
    bit [31:0] data;
    bit        error;
    while (running) begin
      if (rng().chance(50))
        env.host_access(1'b1, tan_address(TAN_ID_BROADCAST, plain_offset()), rng().next(), 4'hF,
                        data, error);
      else
        env.host_access(1'b0, tan_address(rng().below(4), plain_offset()), 0, 0, data, error);
    end
  endtask

  task body();
    int     leaves = 4;
    int     read_cycles = env.read_cycles_reset;
    longint idle_start[4];
    int     idle_wait[4];
    longint worst_start[4];
    int     gap_min = 1 << 30;
    int     gap_max = 0;
    int     base_answers;
    longint window_first;

    env.preload_box(50);

    // idle transits
    for (int leaf = 0; leaf < leaves; leaf++) begin
      int held;
      env.cycles(40);
      idle_read(leaf, 0, 1, idle_start[leaf], held);
      idle_wait[leaf] = env.requesters[leaf].wait_cycles;
      env.sb.note($sformatf("leaf %0d idle: %0d cycles to the box access, %0d to wait low",
                            leaf, idle_start[leaf], idle_wait[leaf]));
    end
    env.wait_quiet("idle reads", 40);

    // every leaf reads back to back
    base_answers = env.model.answered.size();
    fuse_box.clear_counts();
    window_first = env.now();
    running = 1'b1;
    for (int leaf = 0; leaf < leaves; leaf++) env.requesters[leaf].worst_wait = 0;
    fork
      begin
        fork
          reader(0);
          reader(1);
          reader(2);
          reader(3);
        join
        running = 1'b0;
      end
      registers();
    join
    env.wait_quiet("saturation", 60);

    // waits to the start of each box access
    foreach (worst_start[leaf]) worst_start[leaf] = 0;
    for (int k = base_answers; k < env.model.answered.size(); k++) begin
      hb_tan_ref_request request = env.model.answered[k];
      if (request.request_cycle >= 0 && request.start_cycle - request.request_cycle >
          worst_start[request.leaf])
        worst_start[request.leaf] = request.start_cycle - request.request_cycle;
    end

    // refill gap: port low between two accesses while the leaves keep reading
    for (int k = 1; k < fuse_box.history.size(); k++) begin
      int gap = int'(fuse_box.history[k].start_cycle - fuse_box.history[k-1].end_cycle) - 1;
      if (gap < gap_min) gap_min = gap;
      if (gap > gap_max) gap_max = gap;
    end
    env.sb.measure("fuse_refill_gap_min_cycles", gap_min);
    env.sb.measure("fuse_refill_gap_max_cycles", gap_max);

    // Two bounds per leaf, with T the larger of READ_CYCLES and
    // PULSE_CYCLES. The wait to the start of the box access is bounded by
    // (H + 1) D + (LEAVES - 2 + H) P + H Lr from the first flit of the
    // request, so the leaf's own idle delay up to that flit is added. The
    // wait to wait low is bounded by U + (LEAVES - 1 + H) (T + G) + T + D',
    // with U and D' the idle transits plus one register packet on every
    // link they cross.
    for (int leaf = 0; leaf < leaves; leaf++) begin
      int levels      = env.hub_levels[leaf];
      int longest     = read_cycles > env.pulse_cycles_reset ? read_cycles : env.pulse_cycles_reset;
      int hop         = 6;
      int gap         = 3 + hop;
      int period      = longest + 1 > gap ? longest + 1 : gap;
      int leaf_delay  = int'(idle_start[leaf]) - (levels + 1) * hop;
      int start_bound = leaf_delay + (levels + 1) * hop + (leaves - 2 + levels) * period +
                        levels * 6;
      int up          = int'(idle_start[leaf]) + 6 * (levels + 1);
      int down        = idle_wait[leaf] - int'(idle_start[leaf]) - read_cycles + 8;
      int bound       = up + (leaves - 1 + levels) * (longest + gap) + longest + down;
      env.sb.measure($sformatf("fuse_wait_worst_cycles_leaf%0d", leaf),
                     env.requesters[leaf].worst_wait);
      env.sb.measure($sformatf("fuse_wait_bound_cycles_leaf%0d", leaf), bound);
      env.sb.measure($sformatf("fuse_wait_to_start_worst_cycles_leaf%0d", leaf), worst_start[leaf]);
      env.sb.measure($sformatf("fuse_wait_to_start_bound_cycles_leaf%0d", leaf), start_bound);
      void'(env.sb.check(env.requesters[leaf].worst_wait <= bound, $sformatf(
          "leaf %0d worst wait %0d within the bound %0d", leaf, env.requesters[leaf].worst_wait,
          bound)));
      void'(env.sb.check(worst_start[leaf] <= start_bound, $sformatf(
          "leaf %0d worst wait to its access %0d within %0d", leaf, worst_start[leaf],
          start_bound)));
    end
    env.check_root("after saturation");
  endtask
endclass

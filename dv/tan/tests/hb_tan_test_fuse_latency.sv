// =============================================================================
// hb_tan_test_fuse_latency.sv : idle fuse read latency with 16-cycle access
// =============================================================================

class hb_tan_test_fuse_latency extends hb_tan_test_base;
  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  task body();
    longint to_start;
    int     held[4];
    int     worst = 0;

    env.preload_box(100);
    env.set_timing(16, env.pulse_cycles_reset);
    for (int leaf = 0; leaf < 4; leaf++) begin
      env.cycles(40);
      idle_read(leaf, rng().below(env.win_size[leaf] / 32), 1, to_start, held[leaf]);
      env.sb.measure($sformatf("fuse_read_latency_cycles_leaf%0d", leaf), held[leaf]);
    end
    repeat (5) begin
      int cycles;
      env.cycles(40);
      idle_read(0, rng().below(16), 1, to_start, cycles);
      if (cycles > worst) worst = cycles;
    end
    if (held[0] > worst) worst = held[0];
    env.sb.measure("fuse_read_latency_cycles", worst);
    void'(env.sb.check(worst <= 64, $sformatf("leaf 0 fuse read latency %0d within 64", worst)));
    env.wait_quiet("latency", 40);
    env.check_root("latency");
  endtask
endclass

// =============================================================================
// hb_test_group_all.sv : one session over the whole default group
// =============================================================================

class hb_test_group_all extends hb_test_group_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  // Faults that stay repairable whatever the spare assignment: pivots on
  // distinct lines, a must-repair row, a column cluster and spares made bad
  // on two lines, so a rerun must pass.
  function void place(int m);
    int sr = env.build.sr_m[m];
    int sc = env.build.sc_m[m];
    int usable = sr + sc;
    int pattern = env.rng.below(4);
    int pivots;

    if (pattern == 3 && sr >= 2) begin
      bad_spare_row(m, env.rng.below(sr));
      usable--;
    end
    if (pattern == 3 && sc >= 2) begin
      bad_spare_col(m, env.rng.below(sc));
      usable--;
    end
    if (pattern == 1 && sr >= 1 && usable >= 2) begin
      must_repair_row(m, fresh_row(m));
      usable--;
    end
    if (pattern == 2 && sc >= 2 && sr + sc >= 4) begin
      column_cluster(m, fresh_col(m));
      usable -= 3;
    end
    pivots = env.rng.range(1, usable < 3 ? usable : 3);
    repeat (pivots) random_cell(m);
  endfunction

  task body();
    int all = (1 << env.build.memories) - 1;
    int faulty = 0;
    int ends[2] = '{0, env.build.memories - 1};

    env.wait_limit = 8000000;
    env.options    = 3'(env.rng.below(8));
    bring_up();

    // The first four memories of the large group carry the odd geometries
    // (CM 16, W 72, W 128, no spare rows) and always get faults.
    for (int m = 0; m < env.build.memories; m++)
      if ((env.build.is_large && m < 4) || env.rng.chance(env.build.is_large ? 50 : 75)) begin
        place(m);
        faulty |= 1 << m;
      end
    foreach (ends[k])
      if ($countones(faulty) < 2 && !faulty[ends[k]]) begin
        place(ends[k]);
        faulty |= 1 << ends[k];
      end
    env.sb.note($sformatf("options %0d, faults in memories 0x%04h", env.options, faulty));
    list_faults(all);

    // whole group with programming
    session(all, 1'b1);
    for (int m = 0; m < env.build.memories; m++) begin
      void'(env.sb.check(state[m] == RES_PASS || state[m] == RES_REPAIRED, $sformatf(
                         "memory %0d repairable by construction, model %s", m,
                         hb_ref_pkg::state_name(state[m]))));
      if (!faulty[m]) void'(env.sb.compare(state[m], RES_PASS, $sformatf(
                                           "fault-free memory %0d passes", m)));
    end
    check_programming(env.unfused_total() > 0);

    reload("whole group");

    // rerun of the whole group
    session(all, 1'b0);
    expect_states(all, RES_PASS, "rerun");
  endtask
endclass

// =============================================================================
// hb_test_group_random.sv : random sessions, programming and reloads on a seed
// =============================================================================

class hb_test_group_random extends hb_test_group_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  // One new fault of a random kind in memory m.
  function void add_fault(int m);
    int sr = env.build.sr_m[m];
    int sc = env.build.sc_m[m];
    case (env.rng.below(8))
      0: if (sr > 0) must_repair_row(m, fresh_row(m));
      1: if (sc > 0) column_cluster(m, fresh_col(m));
      2: if (sr > 0) srams[m].stuck_at(AREA_SPARE_ROW, env.rng.below(sr), fresh_col(m),
                                       env.rng.next() [0]);
      3: if (sc > 0) srams[m].transition_at(AREA_SPARE_COL, fresh_row(m), env.rng.below(sc),
                                            env.rng.next() [0]);
      default: random_cell(m);
    endcase
  endfunction

  task body();
    int candidates[$];
    int commits = 0;

    if (env.build.is_large) candidates = '{4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
    else candidates = '{0, 1, 2, 3};
    bring_up();

    for (int round = 0; round < 8; round++) begin
      int  mask = 0;
      bit  fuse_prog;
      foreach (candidates[k]) if (env.rng.chance(40)) mask |= 1 << candidates[k];
      if (mask == 0) mask = 1 << candidates[env.rng.below(candidates.size())];
      for (int m = 0; m < env.build.memories; m++)
        if (mask[m] && env.rng.chance(50)) repeat (env.rng.range(1, 2)) add_fault(m);

      // Programming stops once every header but the last is used, so the
      // directory never fills.
      fuse_prog   = commits < env.build.fuse_blocks - 1 && env.rng.chance(50);
      env.options = 3'(env.rng.below(8));
      env.sb.note($sformatf("round %0d: memories 0x%04h, options %0d, programming %0d", round,
                            mask, env.options, fuse_prog));
      list_faults(mask);

      session(mask, fuse_prog);
      if (fuse_prog) begin
        bit expect_commit = env.unfused_total() > 0;
        check_programming(expect_commit);
        if (expect_commit) commits++;
      end

      // A reload keeps the committed blocks and loses every unfused repair.
      if (env.rng.chance(35)) begin
        bit want[16][];
        int headers;
        int blocks;
        env.decode_fuses(want, headers, blocks);
        void'(env.sb.compare(blocks, commits, "committed blocks"));
        reload_expect(want, $sformatf("round %0d", round));
      end
    end
  endtask
endclass

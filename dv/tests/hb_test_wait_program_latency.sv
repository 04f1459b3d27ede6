// =============================================================================
// hb_test_wait_program_latency.sv : programmed block against the read latency
// =============================================================================

class hb_test_wait_program_latency extends hb_test_wait_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  // The same faults programmed from the same fuse contents under each
  // latency profile give one fuse image, bit for bit.
  task body();
    int profiles[$] = '{LATENCY_WITHIN, LATENCY_MIXED, LATENCY_LATE, LATENCY_FIXED};
    int fixed   [$] = '{1, 1, 1, 200};
    int mask = 4'b0111;
    bit base_fuses[];
    bit base_chains[16][];
    bit first[];

    require_leaf();
    if (env.seed % 2 == 0) env.fuse_timing = 32'h0008_0005;
    bring_up();

    // one committed block, then new faults waiting for the second one
    insert_faults(mask);
    session(mask, 1'b1);
    check_programming(1'b1);
    reload("block 0");
    base_fuses = fuse.fuse;
    chains(base_chains);
    insert_faults(mask);

    foreach (profiles[p]) begin
      string what = $sformatf("programming under profile %0d fixed %0d", profiles[p], fixed[p]);
      fuse.fuse = base_fuses;
      reload_with(LATENCY_MIXED, 1, base_chains, {what, ": reload of block 0"});
      set_profile(profiles[p], fixed[p]);
      fuse.latency.clear_counts();
      session(mask, 1'b1);
      expect_states(mask, RES_REPAIRED, what);
      check_programming(1'b1);
      env.sb.note($sformatf("%s: %0d pulses, %0d answers, %0d late", what, fuse.pulses,
                            fuse.latency.draws, fuse.latency.late));
      if (p == 0) first = fuse.fuse;
      else
        foreach (first[k])
          void'(env.sb.compare(fuse.fuse[k], first[k], $sformatf(
                               "%s: fuse bit %0d against the first profile", what, k)));
    end

    set_profile(LATENCY_MIXED);
    reload("last block");
    session(mask, 1'b0);
    expect_states(mask, RES_PASS, "rerun after the last reload");
  endtask
endclass

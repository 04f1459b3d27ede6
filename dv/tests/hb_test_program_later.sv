// =============================================================================
// hb_test_program_later.sv : repair first, fuse programming in a later session
// =============================================================================

class hb_test_program_later extends hb_test_group_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int first  = by_build(12, 0);
    int second = by_build(13, 1);
    int absent = by_build(14, 2);
    int mask   = (1 << first) | (1 << second);
    bit earlier[16][];

    bring_up();

    // ------------------------------------------- repair without programming
    repeat (2) random_cell(first);
    random_cell(second);
    stuck_cell(absent, 1'b0);
    list_faults(mask | (1 << absent));
    session(mask | (1 << absent), 1'b0);
    expect_states(mask | (1 << absent), RES_REPAIRED, "repair without programming");
    void'(env.sb.compare(fuse.pulses, 0, "pulses without FUSE_PROG"));
    void'(env.sb.compare(headers_in_use(), 0, "headers after a session without programming"));

    // ----------------------------------------------- programming session
    // The first memory has nothing new, the second one new fault, and the
    // third is not enabled. The block must still hold every unfused entry.
    random_cell(second);
    list_faults(1 << second);
    for (int m = 0; m < env.build.memories; m++) earlier[m] = srams[m].shift_reg;
    session(mask, 1'b1);
    void'(env.sb.compare(state[first], RES_PASS, "memory repaired earlier"));
    void'(env.sb.compare(state[second], RES_REPAIRED, "memory with a new fault"));
    check_programming(1'b1);
    foreach (earlier[m])
      for (int e = 0; e < env.build.entries(m); e++)
        if (entry_enabled(earlier[m], m, e))
          void'(env.sb.check(env.fused[m][e], $sformatf(
                             "memory %0d entry %0d of the earlier session fused", m, e)));

    // ------------------------------------------------- reload and rerun
    reload("earlier repair programmed later");
    session(mask | (1 << absent), 1'b1);
    expect_states(mask | (1 << absent), RES_PASS, "rerun after reload");
    check_programming(1'b0);
  endtask
endclass

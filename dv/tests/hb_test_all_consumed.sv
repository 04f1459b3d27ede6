// =============================================================================
// hb_test_all_consumed.sv : incremental repair with every spare consumed
// =============================================================================

class hb_test_all_consumed extends hb_test_group_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int repaired = by_build(12, 1);
    int preloaded = by_build(13, 2);
    int fresh = by_build(14, 0);
    int mask = (1 << repaired) | (1 << preloaded);
    bit image[16][];

    bring_up();

    // One memory has every spare fused from an earlier insertion.
    empty_image(image);
    random_segment(preloaded, 0, env.build.sr_m[preloaded], 0, env.build.sc_m[preloaded],
                   image[preloaded]);
    void'(env.preload_block(0, 32 * env.build.fuse_blocks, image, 1'b1));
    reload_expect(image, "preloaded block");

    // The other consumes every spare on as many pivots.
    repeat (env.build.entries(repaired)) random_cell(repaired);
    list_faults(mask);
    session(mask, 1'b1);
    void'(env.sb.compare(state[repaired], RES_REPAIRED, "pivots on every spare"));
    void'(env.sb.compare(state[preloaded], RES_PASS, "preloaded memory without faults"));
    for (int k = 0; k < 2; k++) begin
      int m = k == 0 ? repaired : preloaded;
      void'(env.sb.compare(count_enabled(srams[m].shift_reg, m, 1), env.build.sr_m[m],
                           $sformatf("memory %0d row entries used", m)));
      void'(env.sb.compare(count_enabled(srams[m].shift_reg, m, 0), env.build.sc_m[m],
                           $sformatf("memory %0d column entries used", m)));
    end
    check_programming(1'b1);
    reload("every spare fused");

    // no new fault
    session(mask, 1'b1);
    expect_states(mask, RES_PASS, "rerun with every spare consumed");
    check_programming(1'b0);

    // One new fault on a free cell, and one in a spare column in use, which
    // the spare test sees on one main row. A third memory with free spares is
    // repaired and programmed in the same session.
    stuck_cell(repaired, 1'b1);
    begin
      int j = env.rng.below(env.build.sc_m[preloaded]);
      srams[preloaded].stuck_at(AREA_SPARE_COL, fresh_row(preloaded), j, 1'b0);
    end
    random_cell(fresh);
    list_faults(mask | (1 << fresh));
    session(mask | (1 << fresh), 1'b1);
    expect_states(mask, RES_UNREPAIRABLE, "one new fault with every spare consumed");
    void'(env.sb.compare(state[fresh], RES_REPAIRED, "memory with free spares"));
    check_programming(1'b1);
    reload("after the unrepairable session");
  endtask
endclass

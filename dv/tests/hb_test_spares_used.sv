// =============================================================================
// hb_test_spares_used.sv : new fault after every spare was fused
// =============================================================================

class hb_test_spares_used extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    bit image[16][];
    int m = default_memory();
    int state;
    int row[];
    int col[];

    bring_up();
    empty_image(image);
    random_segment(m, 0, env.build.sr_m[m], 0, env.build.sc_m[m], image[m]);
    void'(env.preload_block(0, 32 * env.build.fuse_blocks, image, 1'b1));
    env.reset(8, 1'b1);
    env.wait_ready();
    void'(env.sb.check(env.same_bits(srams[m].shift_reg, image[m]), "every entry loaded"));

    pick_free_cells(m, 1, row, col);
    srams[m].stuck_at(AREA_MAIN, row[0], col[0], 1'b0);
    env.repair_flow(m, state);
    expect_state(state, RES_UNREPAIRABLE, "fault with every spare in use");
  endtask
endclass

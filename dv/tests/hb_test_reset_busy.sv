// =============================================================================
// hb_test_reset_busy.sv : reset in the middle of a session, then a full repair
// =============================================================================

class hb_test_reset_busy extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int        m = default_memory();
    int        state;
    int        row[];
    int        col[];
    int        cut;
    bit [31:0] status;

    bring_up();
    pick_cells(m, 3, row, col);
    for (int k = 0; k < 3; k++) srams[m].stuck_at(AREA_MAIN, row[k], col[k], k[0]);

    // Reset lands somewhere in the spare or array test, different per seed.
    cut = env.rng.range(20, 5 * srams[m].rows * srams[m].cm);
    env.start_session(1 << m, 1'b0);
    env.cycles(cut);
    env.read_reg(REG_STATUS, status);
    void'(env.sb.check(status[0], $sformatf("session busy after %0d cycles", cut)));
    env.reset(3, 1'b0);
    env.wait_ready();
    env.expect_reg(REG_STATUS, STATUS_READY);
    env.expect_reg(REG_RESULT + 12'(4 * m), 32'h0);

    env.repair_flow(m, state);
    expect_state(state, RES_REPAIRED, "repair after a reset in a session");
  endtask
endclass

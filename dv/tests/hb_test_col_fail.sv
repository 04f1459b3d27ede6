// =============================================================================
// hb_test_col_fail.sv : one main column failing in every row
// =============================================================================

class hb_test_col_fail extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int           state;
    bit    [31:0] result;
    int           m = default_memory();
    int           col;
    bring_up();
    col = env.rng.below(srams[m].cols);
    for (int r = 0; r < srams[m].rows; r++) srams[m].stuck_at(AREA_MAIN, r, col, r[1]);
    env.repair_flow(m, state);
    expect_state(state, RES_REPAIRED, "failing column");
    env.read_reg(REG_RESULT + 12'(4 * m), result);
    void'(env.sb.compare(result[11:8], 0, "no row entry after a failing column"));
    void'(env.sb.compare(result[15:12], 1, "one column entry after a failing column"));
  endtask
endclass

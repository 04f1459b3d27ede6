// =============================================================================
// hb_test_row_fail.sv : one main row failing in every column
// =============================================================================

class hb_test_row_fail extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int           state;
    bit    [31:0] result;
    int           m = default_memory();
    int           row;
    bring_up();
    row = env.rng.below(srams[m].rows);
    for (int c = 0; c < srams[m].cols; c++) srams[m].stuck_at(AREA_MAIN, row, c, c[0]);
    env.repair_flow(m, state);
    expect_state(state, RES_REPAIRED, "failing row");
    env.read_reg(REG_RESULT + 12'(4 * m), result);
    void'(env.sb.compare(result[11:8], 1, "one row entry after a failing row"));
    void'(env.sb.compare(result[15:12], 0, "no column entry after a failing row"));
  endtask
endclass

// =============================================================================
// hb_test_coupling.sv : inversion and idempotent coupling faults
// =============================================================================

class hb_test_coupling extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int state;
    int row[];
    int col[];
    int m = default_memory();
    bring_up();
    pick_cells(m, 4, row, col);
    srams[m].coupling(AREA_MAIN, row[0], col[0], AREA_MAIN, row[1], col[1], TRIGGER_RISE, 1'b0,
                      1'b0);
    srams[m].coupling(AREA_MAIN, row[2], col[2], AREA_MAIN, row[3], col[3], TRIGGER_FALL, 1'b1,
                      1'b1);
    env.repair_flow(m, state);
    expect_state(state, RES_REPAIRED, "two coupling faults");
  endtask
endclass

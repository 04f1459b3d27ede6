// =============================================================================
// hb_test_stuck_at.sv : a few stuck-at cells in the main array
// =============================================================================

class hb_test_stuck_at extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int state;
    int row[];
    int col[];
    int m = default_memory();
    bring_up();
    pick_cells(m, 3, row, col);
    srams[m].stuck_at(AREA_MAIN, row[0], col[0], 1'b0);
    srams[m].stuck_at(AREA_MAIN, row[1], col[1], 1'b1);
    srams[m].stuck_at(AREA_MAIN, row[2], col[2], 1'b1);
    env.repair_flow(m, state);
    expect_state(state, RES_REPAIRED, "three stuck-at cells");
  endtask
endclass

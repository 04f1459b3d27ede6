// =============================================================================
// hb_test_transition.sv : rising and falling transition faults
// =============================================================================

class hb_test_transition extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int state;
    int row[];
    int col[];
    int m = default_memory();
    bring_up();
    pick_cells(m, 2, row, col);
    srams[m].transition_at(AREA_MAIN, row[0], col[0], 1'b1);
    srams[m].transition_at(AREA_MAIN, row[1], col[1], 1'b0);
    env.repair_flow(m, state);
    expect_state(state, RES_REPAIRED, "two transition faults");
  endtask
endclass

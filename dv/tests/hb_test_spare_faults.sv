// =============================================================================
// hb_test_spare_faults.sv : faulty spare row, spare column and crossing cells
// =============================================================================

class hb_test_spare_faults extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int           state;
    int           row[];
    int           col[];
    int           m = default_memory();
    hb_sram_model model;
    bring_up();
    model = srams[m];
    pick_cells(m, 3, row, col);

    // spare row 0 fails in one column, spare column 0 in one row
    model.stuck_at(AREA_SPARE_ROW, 0, col[0], 1'b1);
    model.stuck_at(AREA_SPARE_COL, row[1], 0, 1'b0);
    // the last crossing cell fails
    model.stuck_at(AREA_CROSS, model.spare_rows - 1, model.spare_cols - 1, 1'b1);
    // main array faults that need spares
    for (int k = 0; k < 3; k++) model.stuck_at(AREA_MAIN, row[k], col[k], k[0]);

    env.repair_flow(m, state);
    expect_state(state, RES_REPAIRED, "faulty spares with three main faults");
  endtask
endclass

// =============================================================================
// hb_test_crossing_spare.sv : repaired row and column meet a faulty spare
// =============================================================================

class hb_test_crossing_spare extends hb_test_review_base;
  int row = 20;
  int col = 7;
  bit crossing_fault;

  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int           m = default_memory();
    int           state;
    int           served;
    hb_sram_model model;

    options_from_seed();
    bring_up();
    model = srams[m];

    // spare column 0 stuck in main row 20, array column 7 bad
    model.stuck_at(AREA_SPARE_COL, row, 0, 1'b1);
    for (int r = 0; r < model.rows; r++) model.stuck_at(AREA_MAIN, r, col, !r[0]);

    // Spare row 0 fails on its crossing with spare column 0, so it is bad
    // while its entry is free and the row repair must move to spare row 1.
    if (crossing_fault) model.stuck_at(AREA_CROSS, 0, 0, 1'b0);

    session(m, 1'b0, state);
    expect_state(state, RES_REPAIRED, "faulty spare column and a bad array column");
    expect_entries(m, 1, 1);

    // row 20 column 7 reaches a good crossing cell
    void'(env.sb.check(model.row_entry[row] >= 0 && model.col_entry[col] >= 0, $sformatf(
                       "row %0d and column %0d repaired, entries %0d and %0d", row, col,
                       model.row_entry[row], model.col_entry[col])));
    if (crossing_fault)
      void'(env.sb.compare(model.row_entry[row], 1, "row entry of row 20 past the bad spare row"));
    served = served_cell(m, row, col);
    void'(env.sb.check(served != model.cell_index(AREA_SPARE_COL, row, 0), $sformatf(
                       "row %0d column %0d not served by the stuck spare-column cell", row, col)));
    void'(env.sb.check(!cell_is_faulty(m, served), $sformatf(
                       "row %0d column %0d served by %s, a good cell", row, col,
                       model.cell_text(served))));

    expect_rerun_pass(m, "with the repair applied");
    program_and_reload(m, state);
    expect_state(state, RES_PASS, "programming session");
    expect_rerun_pass(m, "after reload");
  endtask
endclass

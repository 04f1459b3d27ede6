// =============================================================================
// hb_test_crossing_lines.sv : open word line crossing an open bit line
// =============================================================================

class hb_test_crossing_lines extends hb_test_review_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int           m = default_memory();
    int           row = 20;
    int           col = 7;
    int           state;
    int           served;
    hb_sram_model model;

    options_from_seed();
    bring_up();
    model = srams[m];

    // Every spare row fails in the open column and every spare column in
    // the open row.
    stuck_row(m, row, 1'b0, 1'b1);
    stuck_col(m, col, 1'b1, 1'b1);

    session(m, 1'b0, state);
    expect_state(state, RES_REPAIRED, "open word line and open bit line");
    expect_entries(m, 1, 1);
    void'(env.sb.check(model.row_entry[row] >= 0, $sformatf("row %0d repaired", row)));
    void'(env.sb.check(model.col_entry[col] >= 0, $sformatf("column %0d repaired", col)));
    served = served_cell(m, row, col);
    void'(env.sb.check(!cell_is_faulty(m, served), $sformatf(
                       "row %0d column %0d served by %s, a good cell", row, col,
                       model.cell_text(served))));

    expect_rerun_pass(m, "with the repair applied");
    program_and_reload(m, state);
    expect_state(state, RES_PASS, "programming session");
    expect_rerun_pass(m, "after reload");
  endtask
endclass

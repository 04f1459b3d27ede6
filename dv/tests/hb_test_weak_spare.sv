// =============================================================================
// hb_test_weak_spare.sv : unused spare row failing in one column
// =============================================================================

class hb_test_weak_spare extends hb_test_review_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int           m = env.build.is_large ? 12 : 2;
    int           weak_col = 7;
    int           bad_col = 9;
    int           state;
    bit           repaired[];
    hb_sram_model model;

    options_from_seed();
    bring_up();
    model = srams[m];

    // one good spare column left
    for (int j = 1; j < model.spare_cols; j++) bad_spare_col(m, j);
    model.stuck_at(AREA_SPARE_ROW, 0, weak_col, 1'b1);
    for (int r = 0; r < model.rows; r++) model.stuck_at(AREA_MAIN, r, bad_col, r[1]);

    // The spare row is given up and the column takes the spare column.
    session(m, 1'b0, state);
    expect_state(state, RES_REPAIRED, "weak spare row and a bad column");
    expect_entries(m, 0, 1);
    void'(env.sb.compare(model.col_entry[bad_col], 0, $sformatf("column entry of column %0d",
                                                                bad_col)));
    void'(env.sb.compare(model.col_entry[weak_col], -1, $sformatf(
                         "column %0d of the weak spare row not repaired", weak_col)));
    expect_rerun_pass(m, "with the repair applied");

    // The next session sees the same spare row fail again.
    program_and_reload(m, state);
    expect_state(state, RES_PASS, "programming session");
    expect_rerun_pass(m, "after reload");
    repaired = model.shift_reg;

    // A second unused spare row fails in the column now in use.
    model.stuck_at(AREA_SPARE_ROW, 1, bad_col, 1'b0);
    expect_rerun_pass(m, "with a spare row failing in a column in use");
    void'(env.sb.check(env.same_bits(model.shift_reg, repaired), "chain unchanged by the rerun"));
  endtask
endclass

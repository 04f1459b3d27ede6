// =============================================================================
// hb_test_spill_count.sv : two uncovered spills on one column, repaired
// =============================================================================

class hb_test_spill_count extends hb_test_review_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  // Failing cells in read order. The small build runs the case as given,
  // with case columns 7, 8 and 9 placed at physical columns 13, 14 and 7 so
  // that the two cells of a row fall in ascending mux selects of memory 0.
  // The large build has two more spares of each kind and needs eight pivots,
  // two of whose row spills share column 15.
  function void pattern(output int rows[$], output int cols[$]);
    int small_rows[12] = '{1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 7};
    int small_cols[12] = '{1, 7, 2, 7, 3, 4, 5, 6, 13, 14, 1, 2};
    int large_rows[18] = '{1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 10};
    int large_cols[18] = '{1, 15, 2, 15, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 1, 2};
    rows.delete();
    cols.delete();
    if (env.build.is_large)
      foreach (large_rows[k]) begin
        rows.push_back(large_rows[k]);
        cols.push_back(large_cols[k]);
      end
    else
      foreach (small_rows[k]) begin
        rows.push_back(small_rows[k]);
        cols.push_back(small_cols[k]);
      end
  endfunction

  task body();
    int                       m = 0;
    int                       state;
    int                       rows[$];
    int                       cols[$];
    int                       seen = 0;
    bit                [31:0] result;
    hb_sram_model             model;
    hb_ref_pkg::hb_ref_memory expected;
    hb_ref_pkg::hb_ref_check  check;
    hb_ref_pkg::hb_ref_bnb    solver;

    // column-fast order, solid background
    env.options = 3'b001;
    bring_up();
    model = srams[m];
    pattern(rows, cols);
    foreach (rows[k]) model.stuck_at(AREA_MAIN, rows[k], cols[k], 1'b1);

    session(m, 1'b0, state);

    // The first reads of the array phase return the cells in the listed
    // order, one failing bit a word.
    foreach (model.fails[k]) begin
      hb_fail_t fail = model.fails[k];
      int       bit_index;
      if (fail.kind != READ_ARRAY || seen >= rows.size()) continue;
      bit_index = -1;
      for (int b = 0; b < model.width; b++) if (fail.failing[b]) bit_index = b;
      void'(env.sb.check($countones(fail.failing) == 1 && fail.row == rows[seen] &&
                         model.column_of(fail.mux, bit_index) == cols[seen], $sformatf(
                         "failing read %0d at row %0d mux %0d, %0d bits, expected cell (%0d,%0d)",
                         seen, fail.row, fail.mux, $countones(fail.failing), rows[seen],
                         cols[seen])));
      seen++;
    end
    void'(env.sb.compare(seen, rows.size(), "failing array reads"));

    // The two row spills count as one line, so the pattern is repaired.
    expected = replay(m);
    check = new();
    solver = check.solver_for(expected);
    void'(solver.find_repair());
    void'(env.sb.check(solver.complete && solver.repairable, $sformatf(
                       "optimal solver repairs the pattern: %s", solver.to_string())));
    env.sb.note($sformatf("collector %s, model %s, solver %0d rows %0d columns",
                          expected.fc.to_string(), expected.result_text(),
                          solver.best_rows.size(), solver.best_cols.size()));
    void'(env.sb.check(expected.ra.found && expected.ra.shared[hb_ref_pkg::HB_REF_SHARE_COLUMN] > 0,
                       "the model's walk meets the shared column"));
    expect_state(expected.state, RES_REPAIRED, "replayed model state");
    env.read_reg(REG_RESULT + 12'(4 * m), result);
    expect_state(int'(result[2:0]), RES_REPAIRED, "RESULT state");
    expect_rerun_pass(m, "with the repair applied");
  endtask
endclass

// =============================================================================
// hb_test_no_row_spares.sv : three faults in one row without spare rows
// =============================================================================

class hb_test_no_row_spares extends hb_test_collector_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  // Odd seeds put the three cells in one word, even seeds in separate words
  // where the mux factor allows.
  task body();
    int m = 3;
    int row;
    int state;
    int reason;
    int cells  [$];

    bring_up();
    void'(env.sb.compare(env.build.sr_m[m], 0, $sformatf("Sr(%0d)", m)));
    row = env.rng.below(srams[m].rows);
    if (env.seed % 2 == 1) begin
      int mux = env.rng.below(srams[m].cm);
      int first = env.rng.below(srams[m].width - 2);
      for (int k = 0; k < 3; k++) cells.push_back(column(m, mux, first + k));
    end else begin
      for (int k = 0; k < 3; k++) begin
        cells.push_back(column(m, k % srams[m].cm, env.rng.range(2 * k, 2 * k + 1)));
      end
    end
    foreach (cells[k]) begin
      stuck(m, row, cells[k], env.seed[1]);
      env.sb.note($sformatf("stuck cell at row %0d column %0d", row, cells[k]));
    end

    session(m, state, reason);
    expect_state(state, RES_REPAIRED, "three faults in a row without spare rows");
    expect_lines(0, 3, "three faults in a row without spare rows");
    rerun(m, state);
  endtask
endclass

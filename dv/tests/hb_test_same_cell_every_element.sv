// =============================================================================
// hb_test_same_cell_every_element.sv : stuck cells reread after early allocation
// =============================================================================

class hb_test_same_cell_every_element extends hb_test_collector_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int m = default_memory();
    int columns = env.build.sc_m[m];
    int state;
    int reason;
    int row[];
    int col[];
    int base;
    int picked[$];
    bit [2:0] options[4] = '{3'd0, 3'd3, 3'd4, 3'd7};

    // order and background by seed
    env.options = options[env.seed%4];
    bring_up();

    // one stuck cell, read by every read element
    pick_cells(m, 1, row, col);
    stuck(m, row[0], col[0], env.seed[0]);
    env.sb.note($sformatf(
                "single stuck-at-%0d cell at row %0d column %0d", env.seed[0], row[0], col[0]));
    session(m, state, reason);
    expect_state(state, RES_REPAIRED, "single stuck cell");
    expect_lines(1, 0, "single stuck cell");
    expect_no_stalls("single stuck cell");
    rerun(m, state);

    // Each column holds three stuck cells on rows of its own, so the third
    // cell allocates the column early and cols_left ends at zero. Every later
    // element rereads the same one-bit words.
    fresh_start(m);
    base = env.rng.below(srams[m].rows - 3 * columns);
    while (picked.size() < columns) begin
      int c = env.rng.below(srams[m].cols);
      if (!(c inside {picked})) picked.push_back(c);
    end
    for (int k = 0; k < 3 * columns; k++) begin
      int c = picked[k%columns];
      stuck(m, base + k, c, env.rng.next() [0]);
      env.sb.note($sformatf("stuck cell at row %0d column %0d", base + k, c));
    end
    session(m, state, reason);
    expect_state(state, RES_REPAIRED, "columns allocated early");
    expect_lines(0, columns, "columns allocated early");
    expect_no_stalls("columns allocated early");
    rerun(m, state);
  endtask
endclass

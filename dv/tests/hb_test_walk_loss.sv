// =============================================================================
// hb_test_walk_loss.sv : repairable memory lost by the greedy walk
// =============================================================================

class hb_test_walk_loss extends hb_test_collector_base;
  // Example of the design review, finding 19, as (row, column) in the order
  // in which the collector meets the cells, with the march pass in which each
  // cell fails first: 2 up(r0,w1), 3 up(r1,w0), 4 down(r0,w1), 5 down(r1,w0).
  localparam int CELLS = 12;
  localparam int EXAMPLE_ROW[CELLS] = '{2, 5, 5, 1, 1, 1, 5, 3, 0, 2, 2, 0};
  localparam int EXAMPLE_COL[CELLS] = '{4, 0, 1, 2, 1, 5, 4, 3, 2, 5, 0, 4};
  localparam int EXAMPLE_PASS[CELLS] = '{2, 2, 2, 3, 3, 3, 3, 4, 4, 5, 5, 5};

  // Mux select of each example column. In column-fast order a word is read
  // at (row, mux), so these keep every pass in the example's order.
  localparam int MUX_OF[6] = '{0, 2, 1, 3, 4, 5};

  // The repair named in the finding, in example rows and columns
  localparam int REPAIR_ROWS[3] = '{1, 2, 5};
  localparam int REPAIR_COLS[3] = '{2, 3, 4};

  // Spares beyond three of each are used up by full rows and early columns
  // read in the first pass after the example's first three cells.
  localparam int FULL_ROW_FIRST = 10;
  localparam int FULL_ROW_MUX = 6;
  localparam int EARLY_ROW_FIRST = 20;
  localparam int EARLY_MUX = 7;
  localparam int AGGRESSOR_ROW_HIGH = 100;

  int m;
  int extra_rows;
  int extra_cols;

  // Words in the order the collector must meet them
  int order_row[$];
  int order_mux[$];
  bit [127:0] order_bits[$];

  function new(hb_env env);
    super.new(env);
  endfunction

  function int example_column(int c);
    return column(m, MUX_OF[c], 0);
  endfunction

  function void expect_word(int row, int mux, bit [127:0] bits);
    order_row.push_back(row);
    order_mux.push_back(mux);
    order_bits.push_back(bits);
  endfunction

  // ---------------------------------------------------------------- placing
  // Pass 2 stuck-at-one, pass 3 stuck-at-zero. A pass 4 victim lies below an
  // aggressor whose rise forces it to one, and a pass 5 victim above one
  // whose rise forces it to zero. No write of zero is a rise, so the
  // power-up contents never trigger them early.
  function void place_example(int k);
    int row = EXAMPLE_ROW[k];
    int col = example_column(EXAMPLE_COL[k]);
    case (EXAMPLE_PASS[k])
      2: stuck(m, row, col, 1'b1);
      3: stuck(m, row, col, 1'b0);
      4:
      srams[m].coupling(AREA_MAIN, row, col, AREA_MAIN, AGGRESSOR_ROW_HIGH, column(m, 0, 1),
                        TRIGGER_RISE, 1'b1, 1'b1);
      default:
      srams[m].coupling(AREA_MAIN, row, col, AREA_MAIN, 0, column(m, 0, 1), TRIGGER_RISE, 1'b1,
                        1'b0);
    endcase
    expect_word(row, MUX_OF[EXAMPLE_COL[k]], 128'h1);
  endfunction

  // Sc+1 failing bits force a row, and three cells in one column allocate it
  // early with no spill left behind.
  function void place_extras();
    bit [127:0] full = '0;
    for (int b = 0; b <= env.build.spare_cols; b++) full[b] = 1'b1;
    for (int t = 0; t < extra_rows; t++) begin
      for (int b = 0; b <= env.build.spare_cols; b++)
        stuck(m, FULL_ROW_FIRST + t, column(m, FULL_ROW_MUX, b), 1'b1);
      expect_word(FULL_ROW_FIRST + t, FULL_ROW_MUX, full);
    end
    for (int t = 0; t < extra_cols; t++) begin
      for (int k = 0; k < 3; k++) begin
        stuck(m, EARLY_ROW_FIRST + 3 * t + k, column(m, EARLY_MUX, t), 1'b1);
        expect_word(EARLY_ROW_FIRST + 3 * t + k, EARLY_MUX, 128'(1) << t);
      end
    end
  endfunction

  // ------------------------------------------------------------------- test
  task body();
    hb_ref_pkg::hb_ref_memory expected;
    hb_ref_pkg::hb_ref_check  check = new();
    hb_ref_pkg::hb_ref_bnb    solver;
    bit                       repair_row[int];
    bit                       repair_col[int];
    string                    difference;
    string                    text;
    int                       uncovered = 0;
    int                       state;
    int                       reason;

    m          = 0;
    extra_rows = env.build.spare_rows - 3;
    extra_cols = env.build.spare_cols - 3;
    void'(env.sb.check(env.build.sr_m[m] == env.build.spare_rows &&
                       env.build.sc_m[m] == env.build.spare_cols &&
                       env.build.interleave[m] && env.build.cm[m] >= 8,
                       $sformatf("memory %0d has every spare and eight mux selects", m)));

    env.options = 3'b001;
    bring_up();
    for (int k = 0; k < 3; k++) place_example(k);
    place_extras();
    for (int k = 3; k < CELLS; k++) place_example(k);
    env.sb.note($sformatf("walk loss: %0d faults, %0d full rows, %0d early columns",
                          srams[m].faults.size(), extra_rows, extra_cols));
    text = "walk loss: example columns 0 to 5 are physical columns";
    foreach (MUX_OF[c]) text = {text, $sformatf(" %0d", example_column(c))};
    env.sb.note({text, ", example rows are physical rows"});

    session(m, state, reason);

    // The collector met the words in the intended order: replaying them
    // in that order gives the same state as the session's failing reads.
    expected = new(env.ref_config(), m);
    foreach (order_row[k]) expected.array_read(order_row[k], order_mux[k], order_bits[k]);
    expected.finish();
    difference = model.fc.diff(expected.fc);
    env.sb.note($sformatf("walk loss: collector %s", model.fc.to_string()));
    void'(env.sb.check(difference == "", {"collector state in the example's order: ", difference}));

    // Design and model both give up.
    expect_unrepairable(state, reason, WHY_NO_SOLUTION, "walk loss");
    void'(env.sb.compare(model.ra.visited, env.choose(env.build.spare_rows + env.build.spare_cols,
                                                      env.build.spare_rows),
                         "model search visits every assignment"));

    // The memory is repairable: the finding's repair covers every cell, the
    // optimal solver finds one, and an exact cover of the spills would have
    // completed one of the searched assignments.
    foreach (REPAIR_ROWS[k]) repair_row[REPAIR_ROWS[k]] = 1'b1;
    foreach (REPAIR_COLS[k]) repair_col[example_column(REPAIR_COLS[k])] = 1'b1;
    for (int t = 0; t < extra_rows; t++) repair_row[FULL_ROW_FIRST + t] = 1'b1;
    for (int t = 0; t < extra_cols; t++) repair_col[column(m, EARLY_MUX, t)] = 1'b1;
    foreach (model.seen_row[n])
      if (!repair_row.exists(model.seen_row[n]) && !repair_col.exists(model.seen_col[n]))
        uncovered++;
    void'(env.sb.compare(uncovered, 0, "cells left by the repair of the finding"));

    solver = check.solver_for(model);
    void'(solver.find_repair());
    void'(env.sb.check(solver.complete && solver.repairable, "optimal solver repairs the memory"));
    void'(env.sb.check(model.ra.found_by_lines(model.fc),
                       "an exact cover completes an assignment that the walk rejects"));

    text = "rows";
    foreach (solver.best_rows[k]) text = {text, $sformatf(" %0d", solver.best_rows[k])};
    text = {text, ", columns"};
    foreach (solver.best_cols[k]) text = {text, $sformatf(" %0d", solver.best_cols[k])};
    env.sb.note($sformatf({"walk loss: design and model report UNREPAIRABLE/NO_SOLUTION, ",
                           "the optimal solver repairs with %0d lines (%s)"}, solver.best_count,
                          text));
  endtask
endclass

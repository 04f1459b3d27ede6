// =============================================================================
// hb_test_rate_sample.sv : repair rate of random patterns through the BIST
// =============================================================================

class hb_test_rate_sample extends hb_test_review_base;
  int patterns = 200;
  int repairable;
  int repaired;
  int unrepaired;
  string misses[$];

  function new(hb_env env);
    super.new(env);
  endfunction

  // Small memories of the default group with both spare kinds: memory 12 of
  // the large build (64 x 16, 5 and 5 spares), memory 1 of the small build
  // (256 x 160, 2 spare rows and 3 spare columns).
  function int sample_memory();
    return env.build.is_large ? 12 : 1;
  endfunction

  // Up to 4(Sr(m)+Sc(m)) cells on at most Sr(m) rows and Sc(m) columns,
  // anywhere (even patterns) or in a window of 16 rows by 4 x CM columns
  // (odd patterns), each stuck at a random value.
  function void place(int m, int index, output int cell_row[$], output int cell_col[$]);
    hb_sram_model model = srams[m];
    int           sr_m = env.build.sr_m[m];
    int           sc_m = env.build.sc_m[m];
    int           faults = index % (4 * (sr_m + sc_m)) + 1;
    int           row_span = index % 2 == 1 ? 16 : model.rows;
    int           col_span = index % 2 == 1 ? 4 * model.cm : model.cols;
    int           row_base = env.rng.below(model.rows - row_span + 1);
    int           col_base = env.rng.below(model.cols - col_span + 1);
    int           line_rows[$];
    int           line_cols[$];
    int           row_lines = env.rng.below(sr_m + 1);
    int           col_lines = env.rng.below(sc_m + 1);
    bit           taken[longint];

    if (row_lines + col_lines == 0) row_lines = 1;
    while (line_rows.size() < row_lines) begin
      int r = row_base + env.rng.below(row_span);
      if (!(r inside {line_rows})) line_rows.push_back(r);
    end
    while (line_cols.size() < col_lines) begin
      int c = col_base + env.rng.below(col_span);
      if (!(c inside {line_cols})) line_cols.push_back(c);
    end

    cell_row.delete();
    cell_col.delete();
    for (int tries = 0; cell_row.size() < faults && tries < 1000; tries++) begin
      int     n = env.rng.below(row_lines + col_lines);
      int     r = n < row_lines ? line_rows[n] : row_base + env.rng.below(row_span);
      int     c = n < row_lines ? col_base + env.rng.below(col_span) : line_cols[n-row_lines];
      longint key = longint'(r) * 65536 + c;
      if (taken.exists(key)) continue;
      taken[key] = 1'b1;
      cell_row.push_back(r);
      cell_col.push_back(c);
      model.stuck_at(AREA_MAIN, r, c, env.rng.next() [0]);
    end
  endfunction

  task body();
    int m = sample_memory();
    void'($value$plusargs("PATTERNS=%d", patterns));

    for (int p = 0; p < patterns; p++) begin
      int                       state;
      bit                [31:0] result;
      int                       cell_row[$];
      int                       cell_col[$];
      hb_ref_pkg::hb_ref_memory expected;
      hb_ref_pkg::hb_ref_check  check;
      hb_ref_pkg::hb_ref_bnb    solver;

      srams[m].clear_faults();
      env.options = 3'(env.rng.below(8));
      bring_up();
      place(m, p, cell_row, cell_col);

      // The session is checked against the model bit for bit, and the rate
      // counts the state that the RTL reports.
      session(m, 1'b0, state);
      env.read_reg(REG_RESULT + 12'(4 * m), result);
      state = int'(result[2:0]);
      expected = replay(m);
      check    = new();
      solver   = check.solver_for(expected);
      void'(solver.find_repair());
      void'(env.sb.check(solver.complete, $sformatf("pattern %0d: solver complete", p)));
      void'(env.sb.check(solver.repairable, $sformatf(
                         "pattern %0d: the optimal solver repairs it: %s", p, solver.to_string())));
      if (!solver.repairable) continue;

      repairable++;
      if (state == RES_PASS || state == RES_REPAIRED) begin
        repaired++;
        expect_rerun_pass(m, $sformatf("of pattern %0d with the repair applied", p));
      end else begin
        string cells = "";
        foreach (cell_row[k]) cells = {cells, $sformatf(" (%0d,%0d)", cell_row[k], cell_col[k])};
        unrepaired++;
        misses.push_back($sformatf("pattern %0d, options %0d, %0d cells, %s/%s, optimum %0d:%s",
                                   p, env.options, cell_row.size(), hb_ref_pkg::state_name(state),
                                   hb_ref_pkg::reason_name(expected.reason), solver.best_count,
                                   cells));
      end
    end

    env.sb.note($sformatf(
                "memory %0d: %0d patterns, %0d repairable by the solver, %0d repaired, rate %6.4f",
                m, patterns, repairable, repaired,
                          repairable == 0 ? 0.0 : real'(repaired) / real'(repairable)));
    env.sb.note($sformatf("misses %0d", misses.size()));
    foreach (misses[n]) env.sb.note({"  miss ", misses[n]});
    void'(env.sb.check(repairable >= patterns, $sformatf(
                       "%0d of %0d patterns repairable", repairable, patterns)));
    void'(env.sb.check(repaired * 100 >= repairable * 95, $sformatf(
                       "normalized repair rate %0d of %0d at least 0.95", repaired, repairable)));
  endtask
endclass

// =============================================================================
// hb_test_latency_worst.sv : analysis latency after wide trailing words
// =============================================================================

class hb_test_latency_worst extends hb_test_collector_base;
  localparam int BURST = 32;
  localparam int VARIANTS = 6;
  localparam int SPILL_AGGRESSOR_ROW = 100;

  function new(hb_env env);
    super.new(env);
  endfunction

  // Seed mod 6 picks the variant.
  //   1  two trailing words of Sc bits, no feasible assignment
  //   2  the same words, repairable
  //   3  one trailing word of Sc bits, then two of Sc+1 bits that fail only
  //      in the final element, no feasible assignment
  //   0  a burst of Sc-bit words in columns allocated into slots 0 to Sc-1,
  //      so the only assignment left is the last one searched
  //   4  the same burst, the allocated columns being pivots whose row spills
  //      need every free row, and one row more, so no assignment is feasible
  //   5  as 4 without the extra row, so the last assignment is taken and the
  //      walk takes Sr rows
  task body();
    int m = env.build.is_large ? 1 : 0;
    int variant = env.seed % VARIANTS;
    int spares = env.build.spare_cols;
    bit bursting = variant inside {0, 4, 5};
    int narrow = variant == 3 ? 1 : bursting ? 0 : 2;
    int wide = variant == 3 ? 2 : 0;
    int burst = bursting ? BURST : 0;
    int slots = env.build.spare_rows + env.build.spare_cols;
    int rows = srams[m].rows;
    int last = srams[m].cm - 1;
    int next_row = 8;
    int aggressor = column(m, 0, srams[m].width - 1);
    int searched = env.choose(slots, env.build.spare_rows);
    bit repairable = variant inside {0, 2, 5};
    bit full;
    int lone;
    int bound;
    int state;
    int reason;

    bring_up();
    full = env.build.sr_m[m] == env.build.spare_rows && env.build.sc_m[m] == spares;
    void'(env.sb.check(full, $sformatf("memory %0d has every spare", m)));
    void'(env.sb.check(srams[m].width >= (narrow + wide) * spares + 1, "word wide enough"));
    void'(env.sb.check(srams[m].width > 2 * spares, "word wide enough for the row spills"));

    // Pivot in row 1 with both spills, neither one pointing at a slot, so
    // every assignment leaves one of them uncovered.
    if (!bursting) begin
      stuck(m, 1, column(m, 0, 0), 1'b1);
      stuck(m, 1, column(m, 0, 1), 1'b1);
      if (variant != 2) stuck(m, 2, column(m, 0, 0), 1'b1);
    end

    // Trailing words of Sc failing bits in the last rows of the last mux
    // select. In each, the first two bits are a new pivot and its row spill
    // and the others fill the column spills of pivots placed higher up in the
    // same columns.
    for (int t = 0; t < narrow; t++) begin
      int row = rows - wide - narrow + t;
      for (int b = t * spares; b < (t + 1) * spares; b++) begin
        stuck(m, row, column(m, last, b), 1'b1);
        if (b >= t * spares + 2) stuck(m, next_row++, column(m, last, b), 1'b1);
      end
    end

    // Sc+1 failing bits force a row in the final element.
    for (int t = 0; t < wide; t++) begin
      for (int b = narrow * spares; b <= (narrow + 1) * spares; b++)
        last_element_fault(m, rows - wide + t, column(m, last, b), 0, aggressor);
    end

    // Three cells in each of Sc columns allocate them early, so only the
    // last assignment is left to the search. No other cell fails, because
    // with cols_left at zero any uncovered cell forces its row.
    if (variant == 0) begin
      for (int b = 0; b < spares; b++) begin
        for (int k = 0; k < 3; k++) stuck(m, 1 + 3 * b + k, column(m, last, b), 1'b1);
      end
    end

    // With cols_left at zero any uncovered cell forces its row, rereads
    // included, so the row spills must fail only before the columns are
    // allocated, and the burst only after. Pivot b is stuck in row b+1, its
    // row spill fails only in down(r0,w1), and its column spill and the
    // early allocation of its column only in the final up(r0). The row
    // spills need Sr rows. In variant 4 a lone stuck cell becomes a pivot
    // and then a forced row once the columns are gone, so one row is
    // missing.
    if (variant inside {4, 5}) begin
      for (int b = 0; b < spares; b++) begin
        stuck(m, 1 + b, column(m, last, b), 1'b1);
        srams[m].coupling(AREA_MAIN, 1 + b, column(m, last, spares + b), AREA_MAIN,
                          SPILL_AGGRESSOR_ROW, column(m, last, srams[m].width - 1), TRIGGER_RISE,
                          1'b1, 1'b1);
        last_element_fault(m, spares + 1 + 2 * b, column(m, last, b), 0, aggressor);
        last_element_fault(m, spares + 2 + 2 * b, column(m, last, b), 0, aggressor);
      end
      if (variant == 4) stuck(m, 3 * spares + 1, column(m, last, 2 * spares), 1'b1);
    end

    // The burst rows fail in the Sc allocated columns. The words leave the
    // collector nothing to do but still pass extraction.
    for (int r = rows - burst; r < rows; r++) begin
      for (int b = 0; b < spares; b++) begin
        if (variant == 0) stuck(m, r, column(m, last, b), 1'b1);
        else last_element_fault(m, r, column(m, last, b), 0, aggressor);
      end
    end

    // lone pivots fill the remaining slots
    lone = bursting ? 0 : slots - 1 - narrow * (spares - 1) - wide;
    for (int k = 0; k < lone; k++) stuck(m, 40 + k, column(m, 0, 2 + k), 1'b1);
    env.sb.note($sformatf("variant %0d: %0d faults", variant, srams[m].faults.size()));

    session(m, state, reason);
    bound = searched + 32;
    env.sb.note($sformatf("variant %0d: LATENCY %0d cycles, bound %0d, STALLS %0d", variant,
                          latency, bound, stalls));
    void'(env.sb.check(latency > 0 && latency <= bound,
                       $sformatf("LATENCY %0d within %0d", latency, bound)));
    check_verdict(m, variant, repairable, state, reason);
    if (bursting) begin
      void'(env.sb.check(stalls > 0, $sformatf("STALLS %0d after the trailing burst", stalls)));
      check_trailing(m, burst, spares);
      for (int r = rows - burst; r < rows; r++)
        void'(env.sb.check(!model.fc.row_covered(r), $sformatf("burst row %0d not covered", r)));
    end else begin
      check_trailing(m, narrow, spares);
      check_trailing(m, wide, spares + 1);
    end

    // In the burst variants only the last assignment escapes rejection, so
    // the search visits every assignment.
    if (bursting) begin
      int last_assignment = ((1 << env.build.spare_rows) - 1) << spares;
      void'(env.sb.compare(model.ra.visited, searched, "model search visits every assignment"));
      if (repairable)
        void'(env.sb.compare(model.ra.assignment, last_assignment, "model takes the last assignment"));
    end
    if (variant == 0) expect_lines(0, spares, "burst variant");
    if (variant == 5) begin
      int taken = 0;
      foreach (model.ra.walk_taken[k]) taken += model.ra.walk_taken[k];
      void'(env.sb.compare(taken, env.build.spare_rows, "rows taken by the model's walk"));
      expect_lines(env.build.spare_rows, spares, "burst variant with walk");
    end
    rerun(m, state);
  endtask

  // The model's verdict is the one the variant was built for, the design
  // matched the model (session), and the optimal solver agrees that the
  // pattern can or cannot be repaired.
  task check_verdict(int m, int variant, bit repairable, int state, int reason);
    hb_ref_pkg::hb_ref_check check = new();
    hb_ref_pkg::hb_ref_bnb   solver = check.solver_for(model);
    string                   what = $sformatf("variant %0d", variant);
    string                   verdict;
    void'(solver.find_repair());
    verdict = solver.repairable ? "repairs" : "finds no repair";
    env.sb.note($sformatf("%s: collector %s", what, model.fc.to_string()));
    env.sb.note($sformatf("%s: optimal solver %s, %0d lines", what, verdict, solver.best_count));
    void'(env.sb.check(solver.complete, {what, ": optimal solver finished"}));
    void'(env.sb.compare(solver.repairable, repairable, {what, ": optimal solver verdict"}));
    if (repairable) expect_state(state, RES_REPAIRED, {what, ": state"});
    else expect_unrepairable(state, reason, WHY_NO_SOLUTION, {what, ": no feasible assignment"});
  endtask

  // The last failing words of the given bit count are the planned ones, on
  // consecutive rows of the last mux select, one failing read per later row.
  function void check_trailing(int m, int count, int bits);
    int total = srams[m].fails.size();
    int first = -1;
    if (count == 0) return;
    for (int k = total - 1; k >= 0 && first < 0; k--) begin
      if ($countones(srams[m].fails[k].failing) == bits) first = k - count + 1;
    end
    if (!env.sb.check(first >= 0, $sformatf("%0d trailing words of %0d bits", count, bits))) return;
    for (int k = 0; k < count; k++) begin
      hb_fail_t fail = srams[m].fails[first+k];
      int       row = srams[m].rows - (total - first) + k;
      int       width = $countones(fail.failing);
      bit       placed = fail.kind == READ_ARRAY && fail.row == row && fail.mux == srams[m].cm - 1;
      void'(env.sb.check(placed && width == bits,
                         $sformatf("trailing read %0d: row %0d mux %0d, %0d failing bits", k,
                                   fail.row, fail.mux, width)));
    end
  endfunction
endclass

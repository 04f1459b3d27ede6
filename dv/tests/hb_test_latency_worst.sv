// =============================================================================
// hb_test_latency_worst.sv : analysis latency after wide trailing words
// =============================================================================

class hb_test_latency_worst extends hb_test_collector_base;
  localparam int BURST = 32;

  function new(hb_env env);
    super.new(env);
  endfunction

  // Seed mod 4 picks the variant.
  //   1  two trailing words of Sc bits, no feasible assignment
  //   2  the same words, repairable
  //   3  one trailing word of Sc bits, then two of Sc+1 bits that fail only
  //      in the final element, no feasible assignment
  //   0  a burst of Sc-bit words in columns allocated into slots 0 to Sc-1,
  //      so the only assignment left is the last one searched
  task body();
    int m = env.build.is_large ? 1 : 0;
    int variant = env.seed % 4;
    int spares = env.build.spare_cols;
    int narrow = variant == 3 ? 1 : variant == 0 ? 0 : 2;
    int wide = variant == 3 ? 2 : 0;
    int burst = variant == 0 ? BURST : 0;
    int slots = env.build.spare_rows + env.build.spare_cols;
    int rows = srams[m].rows;
    int last = srams[m].cm - 1;
    int next_row = 8;
    int aggressor = column(m, 0, srams[m].width - 1);
    bit full;
    int lone;
    int bound;
    int state;
    int reason;

    bring_up();
    full = env.build.sr_m[m] == env.build.spare_rows && env.build.sc_m[m] == spares;
    void'(env.sb.check(full, $sformatf("memory %0d has every spare", m)));
    void'(env.sb.check(srams[m].width >= (narrow + wide) * spares + 1, "word wide enough"));

    // Pivot in row 1 with both spills, neither one pointing at a slot, so
    // every assignment leaves one of them uncovered.
    if (burst == 0) begin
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

    // Three cells in each of Sc columns allocate them early, and the burst
    // rows fail in all of them. The burst words leave the collector nothing
    // to do but still pass extraction. No other cell fails, because with
    // cols_left at zero any uncovered cell forces its row.
    if (burst > 0) begin
      for (int b = 0; b < spares; b++) begin
        for (int k = 0; k < 3; k++) stuck(m, 1 + 3 * b + k, column(m, last, b), 1'b1);
      end
      for (int r = rows - burst; r < rows; r++) begin
        for (int b = 0; b < spares; b++) stuck(m, r, column(m, last, b), 1'b1);
      end
    end

    // lone pivots fill the remaining slots
    lone = burst > 0 ? 0 : slots - 1 - narrow * (spares - 1) - wide;
    for (int k = 0; k < lone; k++) stuck(m, 40 + k, column(m, 0, 2 + k), 1'b1);
    env.sb.note($sformatf("variant %0d: %0d faults", variant, srams[m].faults.size()));

    session(m, state, reason);
    bound = env.choose(slots, env.build.spare_rows) + 32;
    env.sb.note($sformatf("variant %0d: LATENCY %0d cycles, bound %0d", variant, latency, bound));
    void'(env.sb.check(latency > 0 && latency <= bound,
                       $sformatf("LATENCY %0d within %0d", latency, bound)));
    if (variant == 2) expect_state(state, RES_REPAIRED, "repairable variant");
    else if (burst > 0) begin
      expect_state(state, RES_REPAIRED, "burst variant");
      expect_lines(0, spares, "burst variant");
    end else expect_unrepairable(state, reason, WHY_NO_SOLUTION, "no feasible assignment");
    if (burst > 0) begin
      void'(env.sb.check(stalls > 0, $sformatf("STALLS %0d after the trailing burst", stalls)));
      check_trailing(m, burst, spares);
    end else begin
      check_trailing(m, narrow, spares);
      check_trailing(m, wide, spares + 1);
    end
    rerun(m, state);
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

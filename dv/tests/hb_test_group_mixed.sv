// =============================================================================
// hb_test_group_mixed.sv : unrepairable and repairable memories in one session
// =============================================================================

class hb_test_group_mixed extends hb_test_group_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  function int full_reads(int m);
    int addresses = env.build.rows[m] * env.build.cm[m];
    if (env.build.sr_m[m] > 0) addresses += env.build.sr_m[m] * env.build.cm[m];
    if (env.build.sc_m[m] > 0) addresses += env.build.rows[m] + env.build.sr_m[m];
    return 5 * addresses;
  endfunction

  // Three stuck-at-1 cells in an L: a pivot, one more in its row at a higher
  // mux select and one more in its column at a higher row. On a solid
  // background all three fail first in the ascending r0 element, pivot first
  // in either address order, so the pivot keeps both spills.
  function void corner(int m);
    int cm = env.build.cm[m];
    int row = fresh_row(m);
    int other_row = fresh_row(m);
    int col;
    int other_col;
    if (other_row < row) begin
      int swap = row;
      row = other_row;
      other_row = swap;
    end
    do col = fresh_col(m); while (srams[m].mux_of(col) == cm - 1);
    do other_col = fresh_col(m); while (srams[m].mux_of(other_col) <= srams[m].mux_of(col));
    srams[m].stuck_at(AREA_MAIN, row, col, 1'b1);
    srams[m].stuck_at(AREA_MAIN, row, other_col, 1'b1);
    srams[m].stuck_at(AREA_MAIN, other_row, col, 1'b1);
  endfunction

  task body();
    int overflow  = by_build(4, 0);
    int exhausted = by_build(6, 2);
    int corners   = by_build(8, 1);
    int repairable[$];
    int stopped;
    int mask;

    if (env.build.is_large) repairable = '{5, 7, 9};
    else repairable = '{3};
    env.options = 3'(env.rng.below(2));
    bring_up();

    // more pivots than spares
    repeat (env.build.entries(overflow) + 3) stuck_cell(overflow, env.rng.next() [0]);

    // one must-repair row more than there are spare rows
    repeat (env.build.sr_m[exhausted] + 1) must_repair_row(exhausted, fresh_row(exhausted));

    // as many corners as spares, each leaving a spill uncovered
    repeat (env.build.entries(corners)) corner(corners);

    foreach (repairable[k]) repeat (2) random_cell(repairable[k]);

    mask = (1 << overflow) | (1 << exhausted) | (1 << corners);
    stopped = mask;
    foreach (repairable[k]) mask |= 1 << repairable[k];
    list_faults(mask);

    // The memories after an aborted one must see none of its words.
    session(mask, 1'b1);
    void'(env.sb.compare(state[overflow], RES_UNREPAIRABLE, "pivots past the spares"));
    void'(env.sb.compare(reason[overflow], WHY_OVERFLOW, "pivots past the spares, reason"));
    void'(env.sb.compare(state[exhausted], RES_UNREPAIRABLE, "rows past the spare rows"));
    void'(env.sb.compare(reason[exhausted], WHY_EXHAUSTED, "rows past the spare rows, reason"));
    void'(env.sb.compare(state[corners], RES_UNREPAIRABLE, "corners with every spill full"));
    void'(env.sb.compare(reason[corners], WHY_NO_SOLUTION,
                         "corners with every spill full, reason"));
    foreach (repairable[k])
      void'(env.sb.compare(state[repairable[k]], RES_REPAIRED, $sformatf(
                           "memory %0d after the unrepairable ones", repairable[k])));
    foreach (state[m])
      if (stopped[m] && state[m] == RES_UNREPAIRABLE && reason[m] != WHY_NO_SOLUTION)
        void'(env.sb.check(srams[m].reads < full_reads(m), $sformatf(
                           "memory %0d BIST stopped at the abort, %0d reads", m, srams[m].reads)));
    check_programming(1'b1);
    reload("repairs around unrepairable memories");

    session(mask, 1'b0);
    foreach (repairable[k])
      void'(env.sb.compare(state[repairable[k]], RES_PASS, $sformatf(
                           "memory %0d on the rerun", repairable[k])));
    void'(env.sb.compare(state[overflow], RES_UNREPAIRABLE, "pivots past the spares, rerun"));
    void'(env.sb.compare(state[exhausted], RES_UNREPAIRABLE, "rows past the spare rows, rerun"));
  endtask
endclass

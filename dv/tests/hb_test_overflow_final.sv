// =============================================================================
// hb_test_overflow_final.sv : pivot overflow on the last read of the array
// =============================================================================

class hb_test_overflow_final extends hb_test_collector_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int m = env.build.is_large ? 12 : 0;
    int other = env.build.is_large ? 13 : 1;
    int pivots = env.build.sr_m[m] + env.build.sc_m[m];
    int last_row;
    int last_mux;
    int victim;
    int aggressor;
    int state;
    int reason;
    int row[];
    int col[];
    int placed = 0;
    int states[$];
    int slots = env.build.spare_rows + env.build.spare_cols;
    int bound;
    bit [31:0] value;

    // Even seeds run column-fast, which keeps the same first and last address.
    env.options = env.seed % 2 == 0 ? 3'd1 : 3'd0;
    bring_up();
    void'(env.sb.compare(pivots, slots, $sformatf("spares of memory %0d", m)));

    // The victim sits in the last word of the array phase and fails only on
    // the final element. The aggressor is in row 0.
    last_row  = srams[m].rows - 1;
    last_mux  = srams[m].cm - 1;
    victim    = column(m, last_mux, env.rng.below(srams[m].width));
    aggressor = column(m, 0, env.rng.below(srams[m].width));
    last_element_fault(m, last_row, victim, 0, aggressor);

    // one pivot per spare, on lines of their own
    while (placed < pivots) begin
      pick_cells(m, 1, row, col);
      if (row[0] inside {0, last_row} || col[0] inside {victim, aggressor}) continue;
      if (line_taken(m, row[0], col[0])) continue;
      stuck(m, row[0], col[0], env.rng.next() [0]);
      placed++;
    end
    foreach (srams[m].faults[f]) env.sb.note(srams[m].fault_text(srams[m].faults[f]));

    session(m, state, reason);
    expect_unrepairable(state, reason, WHY_OVERFLOW, "pivot past the last slot");
    check_last_read(m, last_row, last_mux);

    // The next session on another memory runs normally.
    pick_cells(other, 2, row, col);
    stuck(other, row[0], col[0], 1'b1);
    stuck(other, row[1], col[1], 1'b0);
    session(other, state, reason);
    expect_state(state, RES_REPAIRED, $sformatf("memory %0d after the overflow", other));
    rerun(other, state);

    // Both memories in one session from empty chains: the overflow ends the
    // first and the second is still repaired.
    env.reset();
    env.wait_ready();
    group_session('{m, other}, states);
    void'(env.sb.compare(states.size(), 2, "memories in the group session"));
    if (states.size() == 2) begin
      expect_state(states[0], RES_UNREPAIRABLE, $sformatf("memory %0d in the group", m));
      expect_state(states[1], RES_REPAIRED, $sformatf("memory %0d in the group", other));
    end
    env.read_reg(REG_LATENCY, value);
    bound = env.choose(slots, env.build.spare_rows) + 32;
    void'(env.sb.check(value > 0 && value <= bound,
                       $sformatf("LATENCY %0d of memory %0d within %0d", value, other, bound)));
  endtask

  // Only the final read of the last word fails.
  function void check_last_read(int m, int row, int mux);
    int       last = srams[m].fails.size() - 1;
    hb_fail_t fail = srams[m].fails[last];
    bit       earlier = 0;
    for (int k = 0; k < last; k++)
      if (srams[m].fails[k].row == row && srams[m].fails[k].mux == mux) earlier = 1;
    void'(env.sb.check(fail.kind == READ_ARRAY && fail.row == row && fail.mux == mux,
                       $sformatf("last failing read at row %0d mux %0d", fail.row, fail.mux)));
    void'(env.sb.check(!earlier, "no earlier failing read of the last word"));
  endfunction

  // No two stuck cells share a row or a column.
  function bit line_taken(int m, int row, int col);
    foreach (srams[m].faults[f]) begin
      int index = srams[m].faults[f].victim;
      if (index / srams[m].pitch == row || index % srams[m].pitch == col) return 1'b1;
    end
    return 1'b0;
  endfunction
endclass

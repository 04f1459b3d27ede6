// =============================================================================
// hb_test_spare_rows_cols.sv : failing spares in use, unused and fused
// =============================================================================

class hb_test_spare_rows_cols extends hb_test_group_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  function int row_line(int m, int i);
    return srams[m].field(srams[m].shift_reg, srams[m].row_offset(i) + 1, env.build.row_bits);
  endfunction

  function int col_line(int m, int j);
    return srams[m].field(srams[m].shift_reg, srams[m].col_offset(j) + 1, env.build.col_bits);
  endfunction

  function void expect_entry(int m, bit row, int index, bit enabled, int line = -1);
    int  entry = row ? index : env.build.sr_m[m] + index;
    bit  got = entry_enabled(srams[m].shift_reg, m, entry);
    string what = $sformatf("memory %0d %s entry %0d", m, row ? "row" : "column", index);
    void'(env.sb.compare(got, enabled, {what, " enabled"}));
    if (enabled && line >= 0)
      void'(env.sb.compare(row ? row_line(m, index) : col_line(m, index), line, {what, " line"}));
  endfunction

  // Reads of the two spare phases alone, for a memory whose seeding aborted.
  function int spare_reads(int m);
    int addresses = 0;
    if (env.build.sr_m[m] > 0) addresses += env.build.sr_m[m] * env.build.cm[m];
    if (env.build.sc_m[m] > 0) addresses += env.build.rows[m] + env.build.sr_m[m];
    return 5 * addresses;
  endfunction

  // An array-phase failure on the given main row, and none in spare row 0 or
  // spare column 0 during the spare phases.
  function void expect_array_fail(int m, int row, bit spare_row, string what);
    bit array_seen = 0;
    bit spare_seen = 0;
    foreach (srams[m].fails[k]) begin
      hb_fail_t fail = srams[m].fails[k];
      if (fail.kind == READ_ARRAY && fail.row == row) array_seen = 1;
      if (spare_row && fail.kind == READ_SPARE_ROW && fail.row == 0) spare_seen = 1;
      if (!spare_row && fail.kind == READ_SPARE_COL && fail.failing[0]) spare_seen = 1;
    end
    void'(env.sb.check(array_seen, {what, ": fused spare fails in the array phase"}));
    void'(env.sb.check(!spare_seen, {what, ": spare test passes the fused spare"}));
  endfunction

  task body();
    int row_bad    = by_build(12, 0);
    int col_bad    = by_build(13, 1);
    int unused     = by_build(14, 2);
    int fused_row  = by_build(15, 2);
    int fused_col  = by_build(9, 3);
    int mask = (1 << row_bad) | (1 << col_bad) | (1 << unused) | (1 << fused_row) |
        (1 << fused_col);
    int later = (1 << unused) | (1 << fused_row) | (1 << fused_col);
    int row_line_bad;
    int col_line_bad;
    int row_line_fused;
    int col_line_fused;
    int victim_col;
    int victim_row;
    bit shared = unused == fused_row;

    bring_up();

    // ------------------------------------------------ first session
    // Spare row 0 and spare column 0 go into use, the last spare of each kind
    // is bad and must be skipped.
    row_line_bad = fresh_row(row_bad);
    must_repair_row(row_bad, row_line_bad);
    bad_spare_row(row_bad, env.build.sr_m[row_bad] - 1);

    col_line_bad = fresh_col(col_bad);
    column_cluster(col_bad, col_line_bad);
    bad_spare_col(col_bad, env.build.sc_m[col_bad] - 1);

    // Entry 0 of each kind is bad and unused, so entry 1 takes the line. The
    // small build shares the memory with the fused spare row, whose must-repair
    // row takes entry 0, so there the last row entry is made bad.
    if (shared) bad_spare_row(unused, env.build.sr_m[unused] - 1);
    else begin
      bad_spare_row(unused, 0);
      must_repair_row(unused, fresh_row(unused));
    end
    if (env.build.sc_m[unused] >= 2) begin
      bad_spare_col(unused, 0);
      column_cluster(unused, fresh_col(unused));
    end

    // Couplings from the array into spare row 0 and spare column 0. Only the
    // array test writes the aggressor, so the spare test passes the victim.
    row_line_fused = fresh_row(fused_row);
    must_repair_row(fused_row, row_line_fused);
    victim_col = fresh_col(fused_row);
    srams[fused_row].coupling(AREA_SPARE_ROW, 0, victim_col, AREA_MAIN, fresh_row(fused_row),
                              fresh_col(fused_row), TRIGGER_RISE, 1'b1, env.rng.next() [0]);

    col_line_fused = fresh_col(fused_col);
    column_cluster(fused_col, col_line_fused);
    victim_row = fresh_row(fused_col);
    srams[fused_col].coupling(AREA_SPARE_COL, victim_row, 0, AREA_MAIN, fresh_row(fused_col),
                              fresh_col(fused_col), TRIGGER_FALL, 1'b1, env.rng.next() [0]);
    list_faults(mask);

    session(mask, 1'b1);
    expect_states(mask, RES_REPAIRED, "first session");
    check_programming(1'b1);
    reload("spares fused");
    expect_entry(row_bad, 1, 0, 1, row_line_bad);
    expect_entry(row_bad, 1, env.build.sr_m[row_bad] - 1, 0);
    expect_entry(col_bad, 0, 0, 1, col_line_bad);
    expect_entry(col_bad, 0, env.build.sc_m[col_bad] - 1, 0);
    if (shared) expect_entry(unused, 1, env.build.sr_m[unused] - 1, 0);
    else begin
      expect_entry(unused, 1, 0, 0);
      expect_entry(unused, 1, 1, 1);
    end
    if (env.build.sc_m[unused] >= 2) begin
      expect_entry(unused, 0, 0, 0);
      expect_entry(unused, 0, 1, 1);
    end
    expect_entry(fused_row, 1, 0, 1, row_line_fused);
    expect_entry(fused_col, 0, 0, 1, col_line_fused);

    // ------------------------------------------------ second session
    // The spares in use now fail on two lines each.
    bad_spare_row(row_bad, 0);
    bad_spare_col(col_bad, 0);
    list_faults((1 << row_bad) | (1 << col_bad));
    session(mask, 1'b0);
    foreach (state[m])
      if (m == row_bad || m == col_bad) begin
        void'(env.sb.compare(state[m], RES_UNREPAIRABLE, $sformatf("memory %0d state", m)));
        void'(env.sb.compare(reason[m], WHY_BAD_IN_USE, $sformatf("memory %0d reason", m)));
        void'(env.sb.compare(srams[m].reads, spare_reads(m), $sformatf(
                             "memory %0d reads of the spare phases only", m)));
      end
    if (!shared) void'(env.sb.compare(state[unused], RES_PASS, "unused bad spares on the rerun"));
    void'(env.sb.compare(state[fused_row], RES_REPAIRED, "coupling into the fused spare row"));
    expect_array_fail(fused_row, row_line_fused, 1'b1, "spare row");
    expect_array_fail(fused_col, victim_row, 1'b0, "spare column");
    if (env.build.sr_m[fused_col] > 0)
      void'(env.sb.compare(state[fused_col], RES_REPAIRED, "coupling into the fused spare column"));
    else void'(env.sb.compare(reason[fused_col], WHY_EXHAUSTED,
                              "coupling into the spare column with no spare rows"));

    // ------------------------------------------------ third session
    session(later, 1'b0);
    void'(env.sb.compare(state[unused], RES_PASS, "unused bad spares, third session"));
    void'(env.sb.compare(state[fused_row], RES_PASS, "fused spare row after its repair"));
    if (env.build.sr_m[fused_col] > 0)
      void'(env.sb.compare(state[fused_col], RES_PASS, "fused spare column after its repair"));
  endtask
endclass

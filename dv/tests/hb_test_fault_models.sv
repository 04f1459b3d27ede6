// =============================================================================
// hb_test_fault_models.sv : every fault kind in the array and in the spares
// =============================================================================

class hb_test_fault_models extends hb_test_group_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  function void coupled_cells(int m, int count);
    int triggers[3] = '{TRIGGER_ANY, TRIGGER_RISE, TRIGGER_FALL};
    for (int k = 0; k < count; k++)
      srams[m].coupling(AREA_MAIN, fresh_row(m), fresh_col(m), AREA_MAIN, fresh_row(m),
                        fresh_col(m), triggers[k % 3], k != 0, k[0]);
  endfunction

  function bit array_fail_on_row(int m, int row);
    foreach (srams[m].fails[k])
      if (srams[m].fails[k].kind == READ_ARRAY && srams[m].fails[k].row == row) return 1;
    return 0;
  endfunction

  task body();
    int stuck    = by_build(4, 1);
    int slow     = by_build(6, 2);
    int coupled  = by_build(7, 3);
    int into_row = by_build(8, 0);
    int into_col = by_build(10, -1);
    int mask;
    int row_line;
    int col_line;
    int victim_row;
    int pivots;

    mask = (1 << stuck) | (1 << slow) | (1 << coupled) | (1 << into_row);
    if (into_col >= 0) mask |= 1 << into_col;
    env.options = 3'(env.rng.below(8));
    bring_up();

    // Stuck-at: two main cells, a crossing cell that takes its spare row out
    // and a spare column failing on two rows.
    stuck_cell(stuck, 1'b0);
    stuck_cell(stuck, 1'b1);
    srams[stuck].stuck_at(AREA_CROSS, env.build.sr_m[stuck] - 1, env.build.sc_m[stuck] - 1, 1'b1);
    if (env.build.sc_m[stuck] >= 2) bad_spare_col(stuck, 0);

    // Transition: both directions in the array, one in the last spare row
    // and one in a spare column that also has a stuck cell.
    begin
      int row = fresh_row(slow);
      int col = fresh_col(slow);
      srams[slow].transition_at(AREA_MAIN, row, col, 1'b1);
      row = fresh_row(slow);
      col = fresh_col(slow);
      srams[slow].transition_at(AREA_MAIN, row, col, 1'b0);
      srams[slow].transition_at(AREA_SPARE_ROW, env.build.sr_m[slow] - 1, fresh_col(slow), 1'b1);
      if (env.build.sc_m[slow] >= 2) bad_spare_col(slow, env.build.sc_m[slow] - 1);
    end

    // Coupling in the array, and between two cells of one spare kind.
    if (env.build.sr_m[coupled] >= 2) begin
      srams[coupled].coupling(AREA_SPARE_ROW, 0, fresh_col(coupled), AREA_SPARE_ROW, 1,
                              fresh_col(coupled), TRIGGER_RISE, 1'b1, 1'b1);
      pivots = 3;
    end else begin
      srams[coupled].coupling(AREA_SPARE_COL, fresh_row(coupled), 0, AREA_SPARE_COL,
                              fresh_row(coupled), 1, TRIGGER_FALL, 1'b1, 1'b0);
      pivots = env.build.sc_m[coupled] - 1;
    end
    coupled_cells(coupled, pivots);

    // Couplings from the array into the spare row and spare column that a
    // must-repair row and a column cluster put into use.
    row_line = fresh_row(into_row);
    must_repair_row(into_row, row_line);
    srams[into_row].coupling(AREA_SPARE_ROW, 0, fresh_col(into_row), AREA_MAIN,
                             fresh_row(into_row), fresh_col(into_row), TRIGGER_RISE, 1'b1,
                             1'b0);
    if (into_col >= 0) begin
      col_line = fresh_col(into_col);
      column_cluster(into_col, col_line);
      victim_row = fresh_row(into_col);
      srams[into_col].coupling(AREA_SPARE_COL, victim_row, 0, AREA_MAIN, fresh_row(into_col),
                               fresh_col(into_col), TRIGGER_FALL, 1'b1, 1'b1);
    end
    env.sb.note($sformatf("options %0d", env.options));
    list_faults(mask);

    // ------------------------------------------------ first session
    session(mask, 1'b0);
    expect_states(mask, RES_REPAIRED, "first session");
    void'(env.sb.check(entry_enabled(srams[into_row].shift_reg, into_row, 0),
                       "spare row 0 in use after the must-repair row"));
    if (into_col >= 0)
      void'(env.sb.check(entry_enabled(srams[into_col].shift_reg, into_col,
                                       env.build.sr_m[into_col]),
                         "spare column 0 in use after the column cluster"));

    // ------------------------------------------------ rerun
    // The coupled spares in use now fail in the array phase.
    session(mask, 1'b0);
    void'(env.sb.compare(state[stuck], RES_PASS, "stuck-at memory on the rerun"));
    void'(env.sb.compare(state[into_row], RES_REPAIRED, "coupling into the used spare row"));
    void'(env.sb.check(array_fail_on_row(into_row, row_line),
                       "used spare row fails in the array phase"));
    if (into_col >= 0) begin
      void'(env.sb.compare(state[into_col], RES_REPAIRED, "coupling into the used spare column"));
      void'(env.sb.check(array_fail_on_row(into_col, victim_row),
                         "used spare column fails in the array phase"));
    end

    // A spare that failed on one line may give its line on the rerun, so the
    // third session is the one that must pass everywhere.
    session(mask, 1'b0);
    expect_states(mask, RES_PASS, "third session");
  endtask
endclass

// =============================================================================
// hb_test_fused_lines.sv : faults on in-use lines and exhausted spares
// =============================================================================

// A first session repairs a row or a column. In the second, a spare cell
// behind the repair fails only in the array phase, through a coupling from a
// main cell that the spare phases never write, so the collector sees a fault
// on a line in use. The seed picks the case.
class hb_test_fused_lines extends hb_test_periphery;
  int used_rows[$];

  function new(hb_env env);
    super.new(env);
  endfunction

  // A main row of memory m that is free, unused by this test and inside
  // [low, high]
  function int free_row(int m, int low, int high);
    int row;
    do row = env.rng.range(low, high);
    while (row inside {used_rows} || srams[m].row_entry[row] >= 0);
    used_rows.push_back(row);
    return row;
  endfunction

  function bit column_free(int m, int column);
    return srams[m].col_entry[column] < 0;
  endfunction

  // Row r is repaired: every bit of one word stuck, more than the column
  // spares.
  function void fail_row(int m, int r);
    for (int b = 0; b < srams[m].width; b++)
      srams[m].stuck_at(AREA_MAIN, r, srams[m].column_of(0, b), 1'b1);
  endfunction

  // Column c is repaired: stuck on more rows than the row spares.
  function void fail_column(int m, int c);
    for (int k = 0; k <= env.build.sr_m[m]; k++)
      srams[m].stuck_at(AREA_MAIN, free_row(m, 0, srams[m].rows / 2 - 1), c, 1'b1);
  endfunction

  // The victim is accessed at (row, mux) in the array phase. Its aggressor
  // is a later main address of the same mux in row-fast order, so the write
  // of March C-'s first element flips it and the first read fails.
  function void couple(int m, hb_area_e area, int line, int position, int row, int mux);
    int aggressor_row = free_row(m, row + 1, srams[m].rows - 1);
    int aggressor_col;
    do aggressor_col = srams[m].column_of(mux, env.rng.below(srams[m].width));
    while (!column_free(m, aggressor_col));
    srams[m].coupling(area, line, position, AREA_MAIN, aggressor_row, aggressor_col, TRIGGER_ANY,
                      1'b0, 1'b0);
  endfunction

  // Pivots on distinct free rows and columns, each read before (row, mux),
  // until every collector slot that seeding leaves empty is taken.
  function void fill_slots(int m, int row, int mux, int avoid[$], int taken);
    int count = env.build.spare_rows + env.build.spare_cols - taken;
    int cols[$] = avoid;
    for (int p = 0; p < count; p++) begin
      int r = free_row(m, 0, row - 1);
      int c;
      do c = srams[m].column_of(env.rng.below(mux + 1), env.rng.below(srams[m].width));
      while (c inside {cols} || !column_free(m, c));
      cols.push_back(c);
      srams[m].stuck_at(AREA_MAIN, r, c, 1'b1);
    end
  endfunction

  // Slots that seeding fills for memory m with the given lines in use
  function int seeded_slots(int m, int in_use);
    return in_use + (env.build.spare_rows - env.build.sr_m[m]) +
        (env.build.spare_cols - env.build.sc_m[m]);
  endfunction

  // Failing array reads of memory m at (row, column)
  function bit observed(int m, int row, int column);
    foreach (srams[m].fails[k])
      if (srams[m].fails[k].kind == READ_ARRAY && srams[m].fails[k].row == row &&
          srams[m].fails[k].mux == srams[m].mux_of(column) &&
          srams[m].fails[k].failing[srams[m].bit_of(column)])
        return 1;
    return 0;
  endfunction

  task first_session(int m, string when);
    int state;
    normal_session(m, when, state);
    expect_state(state, RES_REPAIRED, when);
  endtask

  task body();
    int    scenario = (env.seed - 1) % 18;
    int    m = default_memory();
    int    r;
    int    c;
    int    c2;
    int    r2;
    int    state;
    int    mux;
    string when = $sformatf("case %0d", scenario);

    bring_up();
    env.options = 3'b000;
    // memory 3 has no row spare
    if (scenario inside {8, 13, 14}) m = 3;
    sb_note($sformatf("%s on memory %0d", when, m));

    // ----------------------------------------------- lines put in use
    r = free_row(m, srams[m].rows / 2, srams[m].rows - 3);
    if (scenario <= 3) fail_row(m, r);
    // In the last mux select, so that pivots of every mux select can be
    // read before it, and above bit 0, so that bit 0 of its word is a lower
    // column.
    if (scenario == 0 || (scenario >= 4 && scenario <= 7)) begin
      c = srams[m].column_of(srams[m].cm - 1, env.rng.range(1, srams[m].width - 1));
      fail_column(m, c);
    end
    // every row spare but one in use
    if (scenario == 17) begin
      for (int i = 1; i < env.build.sr_m[m]; i++) fail_row(m, free_row(m, 0, srams[m].rows / 4));
      first_session(m, {when, ": rows put in use"});
    end
    if (scenario <= 7) begin
      first_session(m, {when, ": lines put in use"});
      if (scenario <= 3)
        void'(env.sb.check(srams[m].row_entry[r] >= 0, $sformatf("%s: row %0d in use", when, r)));
      if (scenario == 0 || scenario >= 4)
        void'(env.sb.check(srams[m].col_entry[c] >= 0, $sformatf("%s: column %0d in use", when, c)));
    end

    // --------------------------------------- fault on the in-use line
    case (scenario)
      0: begin
        // row and column both in use: the crossing cell fails
        couple(m, AREA_CROSS, srams[m].row_entry[r], srams[m].col_entry[c], r, srams[m].mux_of(c));
        c2 = c;
      end
      1, 2, 3: begin
        // row in use, a spare-row cell fails at column c2
        mux = srams[m].cm - 1;
        do c2 = srams[m].column_of(mux, env.rng.below(srams[m].width));
        while (!column_free(m, c2));
        couple(m, AREA_SPARE_ROW, srams[m].row_entry[r], c2, r, mux);
        // 1: an earlier pivot on column c2
        if (scenario == 1) srams[m].stuck_at(AREA_MAIN, free_row(m, 0, r - 1), c2, 1'b1);
        // 2: an unused spare row fails at column c2 only
        if (scenario == 2)
          for (int i = 0; i < env.build.sr_m[m]; i++)
            if (i != srams[m].row_entry[r]) begin
              srams[m].stuck_at(AREA_SPARE_ROW, i, c2, 1'b1);
              break;
            end
        // 3: no empty slot is left
        if (scenario == 3) fill_slots(m, r, mux, '{c2}, seeded_slots(m, 1));
      end
      4, 5, 6, 7: begin
        // column in use, a spare-column cell fails in row r2
        mux = srams[m].mux_of(c);
        r2 = r;
        couple(m, AREA_SPARE_COL, r2, srams[m].col_entry[c], r2, mux);
        c2 = c;
        // 4: an earlier pivot in the same word
        if (scenario == 4) srams[m].stuck_at(AREA_MAIN, r2, srams[m].column_of(mux, 0), 1'b1);
        // 5: an unused spare column fails in row r2 only
        if (scenario == 5)
          for (int j = 0; j < env.build.sc_m[m]; j++)
            if (j != srams[m].col_entry[c]) begin
              srams[m].stuck_at(AREA_SPARE_COL, r2, j, 1'b1);
              break;
            end
        // 7: no empty slot is left
        if (scenario == 7) fill_slots(m, r2, mux, '{c}, seeded_slots(m, 1));
      end
      8: begin
        // No row spare: three faults in one row, the third falling back to
        // a column.
        r2 = r;
        c = srams[m].column_of(0, 1);
        c2 = srams[m].column_of(srams[m].cm - 1, 2);
        srams[m].stuck_at(AREA_MAIN, r2, srams[m].column_of(0, 0), 1'b1);
        srams[m].stuck_at(AREA_MAIN, r2, c, 1'b1);
        srams[m].stuck_at(AREA_MAIN, r2, c2, 1'b1);
      end
      9, 15: begin
        // The pivot of column c turns PIVOT_R inside one word, so the early
        // column of its column spill needs a new slot, which case 15 fills
        // first.
        mux = srams[m].cm - 1;
        r2 = free_row(m, 0, srams[m].rows / 4);
        c = srams[m].column_of(mux, 0);
        for (int b = 0; b < 3; b++) srams[m].stuck_at(AREA_MAIN, r2, srams[m].column_of(mux, b), 1'b1);
        r2 = free_row(m, srams[m].rows / 2, srams[m].rows - 3);
        srams[m].stuck_at(AREA_MAIN, r2, c, 1'b1);
        r2 = free_row(m, r2 + 1, srams[m].rows - 1);
        if (scenario == 15)
          fill_slots(m, r2, mux,
                     '{c, srams[m].column_of(mux, 1), srams[m].column_of(mux, 2)},
                     seeded_slots(m, 0) + 1);
        srams[m].stuck_at(AREA_MAIN, r2, c, 1'b1);
      end
      16: begin
        // A weak spare row takes the column spill, then the early column
        // allocates its column.
        do c2 = srams[m].column_of(srams[m].cm - 1, env.rng.below(srams[m].width));
        while (!column_free(m, c2));
        srams[m].stuck_at(AREA_SPARE_ROW, env.build.sr_m[m] - 1, c2, 1'b1);
        srams[m].stuck_at(AREA_MAIN, free_row(m, 0, srams[m].rows / 2 - 1), c2, 1'b1);
        srams[m].stuck_at(AREA_MAIN, free_row(m, srams[m].rows / 2, srams[m].rows - 1), c2, 1'b1);
      end
      17: begin
        // The last row spare is weak at column c2 and a whole failing word
        // takes the other free row, so the early row of row r2 falls back to
        // column c2.
        int unused = 0;
        for (int i = 0; i < env.build.sr_m[m]; i++) if (!env.enabled(m, i)) unused = i;
        do c2 = srams[m].column_of(srams[m].cm - 1, env.rng.below(srams[m].width));
        while (!column_free(m, c2));
        srams[m].stuck_at(AREA_SPARE_ROW, unused, c2, 1'b1);
        fail_row(m, free_row(m, 0, srams[m].rows / 4));
        r2 = r;
        srams[m].stuck_at(AREA_MAIN, r2, srams[m].column_of(0, 0), 1'b1);
        srams[m].stuck_at(AREA_MAIN, r2, srams[m].column_of(0, 1), 1'b1);
        srams[m].stuck_at(AREA_MAIN, free_row(m, 0, r2 - 1), c2, 1'b1);
        srams[m].stuck_at(AREA_MAIN, r2, c2, 1'b1);
      end
      10, 11: begin
        // A whole failing word forces a row that holds a pivot (10) or a
        // weak spare column (11).
        r2 = r;
        if (scenario == 10) srams[m].stuck_at(AREA_MAIN, r2, srams[m].column_of(0, 0), 1'b1);
        else srams[m].stuck_at(AREA_SPARE_COL, r2, 0, 1'b1);
        for (int b = 0; b < srams[m].width; b++)
          srams[m].stuck_at(AREA_MAIN, r2, srams[m].column_of(srams[m].cm - 1, b), 1'b1);
      end
      12: begin
        // The pivot of row r2 turns PIVOT_C through an early column, then a
        // third fault in row r2 allocates the row in a new slot.
        r2 = free_row(m, 0, srams[m].rows / 4);
        c = srams[m].column_of(0, 0);
        srams[m].stuck_at(AREA_MAIN, r2, c, 1'b1);
        srams[m].stuck_at(AREA_MAIN, r2, srams[m].column_of(0, 1), 1'b1);
        for (int k = 0; k < 2; k++)
          srams[m].stuck_at(AREA_MAIN, free_row(m, r2 + 1, srams[m].rows - 1), c, 1'b1);
        srams[m].stuck_at(AREA_MAIN, r2, srams[m].column_of(srams[m].cm - 1, 2), 1'b1);
      end
      default: begin
        // No row spare: row r2 has a pivot and a row spill, and its third
        // fault falls back to a column that holds a pivot with its column
        // spill (13) or finds no empty slot (14).
        r2 = r;
        c2 = srams[m].column_of(srams[m].cm - 1, 2);
        srams[m].stuck_at(AREA_MAIN, r2, srams[m].column_of(0, 0), 1'b1);
        srams[m].stuck_at(AREA_MAIN, r2, srams[m].column_of(0, 1), 1'b1);
        if (scenario == 13)
          for (int k = 0; k < 2; k++)
            srams[m].stuck_at(AREA_MAIN, free_row(m, 0, r2 - 1), c2, 1'b1);
        else
          fill_slots(m, r2, srams[m].cm - 1,
                     '{c2, srams[m].column_of(0, 0), srams[m].column_of(0, 1)},
                     seeded_slots(m, 0) + 1);
        srams[m].stuck_at(AREA_MAIN, r2, c2, 1'b1);
      end
    endcase

    // ---------------------------------------------------- second session
    begin
      bit [31:0] status;
      env.run_session(1 << m, 1'b0, status);
      env.check_memory(m, state, status);
      sb_note($sformatf("%s: model state %0d", when, state));
      if (scenario <= 7)
        void'(env.sb.check(observed(m, scenario <= 3 || scenario == 0 ? r : r2, c2), $sformatf(
                           "%s: the fault on the line in use was read", when)));
      if (state == RES_REPAIRED) begin
        int rerun;
        env.run_session(1 << m, 1'b0, status);
        env.check_memory(m, rerun, status);
        void'(env.sb.compare(rerun, RES_PASS, {when, ": rerun"}));
      end
    end
  endtask
endclass

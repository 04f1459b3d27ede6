// =============================================================================
// hb_test_test_only_counts.sv : FAILS counts, results and stalls in test-only mode
// =============================================================================

class hb_test_test_only_counts extends hb_test_periphery;
  // hand-worked failing reads per memory
  int hand[16];

  function new(hb_env env);
    super.new(env);
  endfunction

  // Background bit of main cell (row, column) for a background code
  function bit background(int code, int row, int column);
    case (code)
      1:       return row[0] ^ column[0];
      2:       return row[0];
      3:       return column[0];
      default: return 1'b0;
    endcase
  endfunction

  // Stuck cells in one word of memory m at a row and mux select. March C-
  // reads the background three times and its inverse twice, so the word
  // fails three times when a cell differs from the background and twice
  // when a cell equals it.
  function void stuck_word(int m, int row, int mux, int bits[], bit value, int code);
    bit differs = 0;
    bit equals  = 0;
    foreach (bits[k]) begin
      int column = srams[m].column_of(mux, bits[k]);
      srams[m].stuck_at(AREA_MAIN, row, column, value);
      if (background(code, row, column) == value) equals = 1;
      else differs = 1;
    end
    hand[m] += 3 * differs + 2 * equals;
  endfunction

  // A word with one rising transition fault fails twice under the solid
  // background.
  function void transition_word(int m, int row, int mux, int position);
    srams[m].transition_at(AREA_MAIN, row, srams[m].column_of(mux, position), 1'b1);
    hand[m] += 2;
  endfunction

  // Distinct unrepaired rows of memory m
  function void free_rows(int m, int count, output int rows[]);
    int taken[$];
    rows = new[count];
    foreach (rows[k]) begin
      do rows[k] = env.rng.below(srams[m].rows);
      while (rows[k] inside {taken} || srams[m].row_entry[rows[k]] >= 0);
      taken.push_back(rows[k]);
    end
  endfunction

  // FAILS of the session, saturating at its field limit
  function bit [31:0] saturated(longint count);
    return count > FAILS_LIMIT ? FAILS_LIMIT : 32'(count);
  endfunction

  // Counts against the model and the hand-worked value. FAILS holds the sum
  // over the enabled memories.
  task check_counts(int mask, string when);
    bit [31:0] fails;
    longint    model_total = 0;
    longint    hand_total = 0;
    for (int k = 0; k < env.build.memories; k++) begin
      bit [31:0]    result;
      hb_ref_pkg::hb_ref_memory model = new(env.ref_config(), k);
      int           array_fails = 0;
      if (!mask[k]) begin
        void'(env.sb.compare(srams[k].reads + srams[k].writes, 0,
                             $sformatf("%s: operations on disabled memory %0d", when, k)));
        continue;
      end
      foreach (srams[k].fails[f])
        if (srams[k].fails[f].kind == READ_ARRAY) begin
          model.array_read(srams[k].fails[f].row, srams[k].fails[f].mux, srams[k].fails[f].failing);
          array_fails++;
        end
      model.finish_test_only();
      void'(env.sb.compare(array_fails, srams[k].fails.size(),
                           $sformatf("%s: memory %0d fails only in the array", when, k)));
      void'(env.sb.compare(srams[k].reads, 5 * env.build.rows[k] * env.build.cm[k],
                           $sformatf("%s: memory %0d array reads", when, k)));
      void'(env.sb.compare(srams[k].writes, 5 * env.build.rows[k] * env.build.cm[k],
                           $sformatf("%s: memory %0d array writes", when, k)));
      env.read_reg(REG_RESULT + 12'(4 * k), result);
      void'(env.sb.compare(model.failing_words, hand[k],
                           $sformatf("%s: memory %0d model count against the hand count", when, k)));
      model_total += model.failing_words;
      hand_total += hand[k];
      void'(env.sb.compare(result[2:0], model.state, $sformatf("%s: RESULT[%0d].STATE", when, k)));
      void'(env.sb.compare(result[6:4], 0, $sformatf("%s: RESULT[%0d].REASON", when, k)));
    end
    env.read_reg(REG_FAILS, fails);
    void'(env.sb.compare(fails, saturated(model_total), $sformatf("%s: FAILS against the model",
                                                                  when)));
    void'(env.sb.compare(fails, saturated(hand_total), $sformatf("%s: FAILS against the hand count",
                                                                 when)));
  endtask

  task body();
    int        m = default_memory();
    int        clean = env.build.is_large ? 9 : 3;
    int        spare_only = env.build.is_large ? 13 : 2;
    int        other = env.build.is_large ? 5 : 0;
    int        mask;
    int        rows[];
    int        row[];
    int        col[];
    int        state;
    bit [31:0] status;
    bit [31:0] data;
    bit [31:0] stalls;
    bit        saved[16][];

    @(posedge env.vif.clk);
    reset_now(8);
    wait_reload("first reload");

    // ------------------------------------------------------------ faults
    // Memory m: one bit, two bits and three bits failing in one word, a
    // stuck-at-0 and a transition fault, each word on its own row.
    free_rows(m, 5, rows);
    stuck_word(m, rows[0], 0, '{0}, 1'b1, 0);
    stuck_word(m, rows[1], srams[m].cm - 1, '{1, srams[m].width - 1}, 1'b1, 0);
    stuck_word(m, rows[2], 1, '{0, 2, 3}, 1'b1, 0);
    stuck_word(m, rows[3], 0, '{srams[m].width - 2}, 1'b0, 0);
    transition_word(m, rows[4], srams[m].cm / 2, 1);

    // A spare-row cell and a spare-column cell fail, the array does not.
    if (env.build.sr_m[spare_only] > 0) srams[spare_only].stuck_at(AREA_SPARE_ROW, 0, 3, 1'b1);
    if (env.build.sc_m[spare_only] > 0) srams[spare_only].stuck_at(AREA_SPARE_COL, 5, 0, 1'b1);

    // Memory other is repaired without programming, so unfused entries wait.
    pick_free_cells(other, 1, row, col);
    srams[other].stuck_at(AREA_MAIN, row[0], col[0], 1'b1);
    normal_session(other, "repair left unfused", state);
    expect_state(state, RES_REPAIRED, "repair left unfused");
    void'(env.sb.check(env.unfused_total() > 0, "unfused entries before test-only"));

    // ------------------------------------------ test-only, FUSE_PROG set
    mask = (1 << m) | (1 << clean) | (1 << spare_only);
    env.write_reg(REG_IRQ_STATUS, 32'hF);
    start_timed(mask, CTRL_TEST_ONLY | CTRL_FUSE_PROG);
    wait_idle(status);
    void'(env.sb.check(!status[2], "no ERROR with a FAILED memory in test-only mode"));
    env.expect_reg(REG_IRQ_STATUS, IRQ_DONE, IRQ_DONE | IRQ_ERROR);
    check_counts(mask, "solid background");
    expect_result(m, RES_FAILED, "test-only on the faulty memory");
    expect_result(spare_only, RES_PASS, "test-only with spare faults only");
    void'(env.sb.compare(fuse.pulses, 0, "fuse pulses in test-only mode"));
    env.expect_reg(REG_FUSE_STATUS, 32'h0, 32'h7);
    for (int k = 0; k < env.build.memories; k++)
      void'(env.sb.compare(srams[k].reads + srams[k].writes, mask[k] ?
                           10 * env.build.rows[k] * env.build.cm[k] : 0,
                           $sformatf("operations on memory %0d in test-only mode", k)));
    expect_chains(env.chain_before, "test-only session");
    env.read_reg(REG_STALLS, stalls);
    sb_note($sformatf("STALLS %0d after test-only with a three-bit word", stalls));

    // ------------------------------------ repair mode, then STALLS clear
    normal_session(m, "repair of the counted memory", state);
    expect_state(state, RES_REPAIRED, "repair of the counted memory");

    // Three failing columns of one word over 40 rows give back-to-back
    // words that take two extraction cycles each, more than the skid buffer
    // can absorb, so the repair session must stall.
    free_rows(other, 1, rows);
    for (int r = 0; r < 40; r++)
      for (int b = 0; b < 3; b++)
        srams[other].stuck_at(AREA_MAIN, (rows[0] + r) % srams[other].rows,
                              srams[other].column_of(0, b), 1'b1);
    env.run_session(1 << other, 1'b0, status);
    env.check_memory(other, state, status);
    env.read_reg(REG_STALLS, stalls);
    void'(env.sb.check(stalls > 0, "STALLS counted with back-to-back three-bit words"));

    foreach (hand[k]) hand[k] = 0;
    free_rows(clean, 3, rows);
    env.options = 3'b011;
    stuck_word(clean, rows[0], 0, '{0, 1}, 1'b1, 1);
    stuck_word(clean, rows[1], srams[clean].cm - 1, '{2}, 1'b0, 1);
    stuck_word(clean, rows[2], 1, '{0, srams[clean].width - 1}, 1'b0, 1);

    // A second failing memory in the same session, so that FAILS must add
    // the counts of both.
    free_rows(spare_only, 1, rows);
    stuck_word(spare_only, rows[0], srams[spare_only].cm / 2, '{1}, 1'b1, 1);
    mask = (1 << clean) | (1 << m) | (1 << spare_only);
    save_chains(saved);
    start_timed(mask, CTRL_TEST_ONLY);
    wait_idle(status);
    void'(env.sb.check(!status[2], "no ERROR in the checkerboard test-only session"));
    check_counts(mask, "checkerboard, column-fast");
    expect_result(clean, RES_FAILED, "checkerboard test-only");
    expect_result(spare_only, RES_FAILED, "second failing memory in test-only mode");
    expect_result(m, RES_PASS, "repaired memory in test-only mode");
    env.expect_reg(REG_STALLS, 32'h0);
    expect_chains(saved, "second test-only session");
    env.options = 3'b000;

    // FAILS is cleared by START of a normal session too.
    env.run_session(1 << spare_only, 1'b0, status);
    env.check_memory(spare_only, state, status);
    env.expect_reg(REG_FAILS, 32'h0);
    env.read_reg(REG_STATUS, data);
    void'(env.sb.compare(data[1:0], 2'b10, "STATUS after the last session"));
  endtask
endclass

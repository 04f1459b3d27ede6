// =============================================================================
// hb_test_stall_count.sv : stall cycles of wide and narrow failing words
// =============================================================================

class hb_test_stall_count extends hb_test_collector_base;
  localparam int BURST = 32;

  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int m = default_memory();
    int other = env.build.is_large ? 13 : 2;
    int states[$];
    bit [31:0] value;
    int state;
    int reason;
    int mux;
    int base;
    int set[$];

    bring_up();

    // A burst of consecutive words with 3 to Sc(m) failing bits out of one
    // set of Sc(m) columns. Extraction takes two bits a cycle, so the stream
    // must be held.
    mux  = env.rng.below(srams[m].cm);
    base = env.rng.below(srams[m].rows - BURST);
    while (set.size() < env.build.sc_m[m]) begin
      int b = env.rng.below(srams[m].width);
      if (!(b inside {set})) set.push_back(b);
    end
    set.sort();
    for (int r = base; r < base + BURST; r++) begin
      int count = env.rng.range(3, set.size());
      int chosen[$] = set;
      chosen.shuffle();
      for (int k = 0; k < count; k++) stuck(m, r, column(m, mux, chosen[k]), 1'b1);
    end
    env.sb.note($sformatf("burst of %0d words in rows %0d to %0d, mux %0d", BURST, base,
                          base + BURST - 1, mux));
    session(m, state, reason);
    void'(env.sb.check(widest(m) >= 3, "burst words wider than two bits"));
    void'(env.sb.check(stalls > 0, $sformatf("STALLS %0d after the burst", stalls)));
    rerun(m, state);

    // At most two failing bits a word, at both ends of the array so that
    // failing reads meet every element boundary. Each word has two cells
    // stuck at 1 and two stuck at 0. A spare-column cell fails in the last
    // main row of the spare-column phase.
    fresh_start(m);
    env.options = env.seed % 2 == 0 ? 3'd1 : 3'd0;
    for (int b = 0; b < 4; b++) begin
      stuck(m, 0, column(m, 0, b), b < 2);
      stuck(m, srams[m].rows - 1, column(m, srams[m].cm - 1, b), b >= 2);
    end
    srams[m].stuck_at(AREA_SPARE_COL, srams[m].rows - 1, srams[m].spare_cols - 1, 1'b1);
    env.sb.note($sformatf("narrow words, options %0d", env.options));
    session(m, state, reason);
    void'(env.sb.compare(widest(m), 2, "failing bits of the widest word"));
    expect_no_stalls("words of at most two failing bits");
    expect_state(state, RES_REPAIRED, "narrow words");
    rerun(m, state);

    // The same words in a session of two memories, the second failing from
    // its first address.
    env.reset();
    env.wait_ready();
    for (int b = 0; b < 4; b++) stuck(other, 0, column(other, 0, b), b < 2);
    group_session('{m, other}, states);
    foreach (states[k]) expect_state(states[k], RES_REPAIRED, "narrow words in two memories");
    env.read_reg(REG_STALLS, value);
    void'(env.sb.compare(value, 0, "STALLS of two memories with narrow words"));
  endtask
endclass

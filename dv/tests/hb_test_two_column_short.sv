// =============================================================================
// hb_test_two_column_short.sv : bit-line short across two columns of a word
// =============================================================================

class hb_test_two_column_short extends hb_test_collector_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int m = default_memory();
    int mux;
    int first;
    int state;
    int reason;

    // Solid background, so both cells of a row expect one value. Even seeds
    // run column-fast.
    env.options = env.seed % 2 == 0 ? 3'd1 : 3'd0;
    bring_up();

    // Adjacent bits of one word, adjacent columns too in this memory. Both
    // cells of a row stick at one value, so every failing read fails in both.
    void'(env.sb.check(!srams[m].interleave, $sformatf("memory %0d is not interleaved", m)));
    mux   = env.rng.below(srams[m].cm);
    first = env.rng.below(srams[m].width - 1);
    env.sb.note($sformatf(
                "short on columns %0d and %0d", column(m, mux, first), column(m, mux, first + 1)));
    for (int r = 0; r < srams[m].rows; r++) begin
      bit value = r[0] ^ env.seed[0];
      stuck(m, r, column(m, mux, first), value);
      stuck(m, r, column(m, mux, first + 1), value);
    end

    session(m, state, reason);
    expect_state(state, RES_REPAIRED, "two-column short");
    expect_lines(0, 2, "two-column short");
    void'(env.sb.compare(widest(m), 2, "failing bits of the widest word"));
    expect_no_stalls("two-column short");
    rerun(m, state);
  endtask
endclass

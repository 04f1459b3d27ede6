// =============================================================================
// hb_test_wait_abort.sv : ABORT in waited pulses and waited read-back
// =============================================================================

class hb_test_wait_abort extends hb_test_wait_base;
  int m;
  int mask;

  function new(hb_env env);
    super.new(env);
  endfunction

  // hb_fuse sees the ABORT up to four cycles after the write, so only a
  // pulse that rose by then may complete, and every pulse that rose ends.
  function void check_after_abort(longint abort_cycle, int pulses_before, string what);
    int allowance = 4;
    int late = 0;
    foreach (fuse.pulse_started[k]) if (fuse.pulse_started[k] > abort_cycle + allowance) late++;
    void'(env.sb.compare(late, 0, {what, ": pulses rising after the ABORT"}));
    void'(env.sb.compare(fuse.pulses, fuse.pulse_started.size(), {what, ": every pulse completed"}));
    void'(env.sb.check(fuse.pulses <= pulses_before + 1, $sformatf(
                       "%s: %0d pulses after the ABORT, at most the one in progress", what,
                       fuse.pulses - pulses_before)));
  endfunction

  task abort_now(output longint abort_cycle, output int pulses_before);
    pulses_before = fuse.pulse_started.size();
    env.write_reg(REG_CTRL, CTRL_FUSE_PROG | CTRL_ABORT);
    abort_cycle = fuse.cycle;
  endtask

  task body();
    bit [31:0] status;
    bit [31:0] word;
    longint    abort_cycle;
    int        pulses_before;
    bit        want[16][];
    int        headers;
    int        blocks;

    require_leaf();
    m    = default_memory();
    mask = 1 << m;
    if (env.seed % 2 == 0) env.fuse_timing = 32'h0008_0005;
    bring_up();

    // committed block 0
    repeat (2) stuck_cell(m, env.rng.next() [0]);
    session(mask, 1'b1);
    expect_states(mask, RES_REPAIRED, "first insertion");
    check_programming(1'b1);

    // ------------------------------------------------ ABORT in a held pulse
    // Answers at three times the own count hold every pulse past it.
    repeat (2) random_cell(m);
    list_faults(mask);
    start(mask, 1'b1);
    wait_pulse_done(env.seed % 2 == 1, "a first pulse");
    set_profile(LATENCY_FIXED, 3 * pulse_count());
    wait_overdue(1'b1, "a pulse held by wait");
    abort_now(abort_cycle, pulses_before);
    set_profile(LATENCY_MIXED);
    env.wait_done(status);
    check_group(mask, status, 1'b1);
    expect_states(mask, RES_REPAIRED, "ABORT in a held pulse");
    env.expect_reg(REG_FUSE_STATUS, 32'(FST_ABORTED), 32'h7);
    check_after_abort(abort_cycle, pulses_before, "ABORT in a held pulse");
    word = fuse.word(1);
    void'(env.sb.check(word != 0 && !word[31], $sformatf("header 1 uncommitted, 0x%08h", word)));

    // ------------------------------------------------ ABORT in a held read
    start(mask, 1'b1);
    wait_read_back("the read-back");
    set_profile(LATENCY_FIXED, 3 * read_count());
    wait_overdue(1'b0, "a read-back read held by wait");
    abort_now(abort_cycle, pulses_before);
    set_profile(LATENCY_MIXED);
    env.wait_done(status);
    check_group(mask, status, 1'b1);
    expect_states(mask, RES_PASS, "ABORT in a held read-back read");
    env.expect_reg(REG_FUSE_STATUS, 32'(FST_ABORTED), 32'h7);
    void'(env.sb.compare(fuse.pulse_started.size(), pulses_before,
                         "pulses after an ABORT in the read-back"));
    word = fuse.word(2);
    void'(env.sb.check(env.header_valid(word) && !word[31], $sformatf(
                       "header 2 complete and uncommitted, 0x%08h", word)));

    // ------------------------------------------------ last header commits
    session(mask, 1'b1);
    expect_states(mask, RES_PASS, "programming after two ABORTs");
    check_programming(1'b1);
    void'(env.sb.compare(env.free_header, 3, "header after two ABORTs"));
    env.decode_fuses(want, headers, blocks);
    reload_with(LATENCY_MIXED, 1, want, "reload after two ABORTs");
    session(mask, 1'b0);
    expect_states(mask, RES_PASS, "rerun after the reload");
  endtask
endclass

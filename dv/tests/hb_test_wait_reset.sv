// =============================================================================
// hb_test_wait_reset.sv : reset in held reads and pulses, then reload
// =============================================================================

class hb_test_wait_reset extends hb_test_wait_base;
  int m;
  int mask;

  function new(hb_env env, bit one_cycle = 1'b0);
    super.new(env);
    this.one_cycle = one_cycle;
  endfunction

  task body();
    bit [31:0] word;
    bit        committed[16][];
    bit        want[16][];
    int        headers;
    int        blocks;

    require_leaf();
    m    = default_memory();
    mask = 1 << m;
    if (env.seed % 2 == 0) env.fuse_timing = 32'h0008_0005;
    if (one_cycle) begin
      release_power_up();
      read_first_cycle("power-up");
      env.wait_ready();
    end else bring_up();

    // committed block 0
    repeat (2) stuck_cell(m, env.rng.next() [0]);
    session(mask, 1'b1);
    expect_states(mask, RES_REPAIRED, "first insertion");
    check_programming(1'b1);
    reload("block 0");
    chains(committed);

    // ------------------------------------------------ reset in a held pulse
    // The leaf still owes the answer after the reset and holds back the
    // first reload read until it has come.
    repeat (2) random_cell(m);
    list_faults(mask);
    start(mask, 1'b1);
    set_profile(LATENCY_FIXED, 3 * pulse_count());
    wait_overdue(1'b1, "a pulse held by wait");
    reload_with(LATENCY_MIXED, 1, committed, "reset in a held pulse");
    word = fuse.word(1);
    void'(env.sb.check(!word[31], $sformatf("header 1 uncommitted, 0x%08h", word)));

    // ------------------------------------------------ reset in a reload read
    reset_group("reset before the held reload read");
    set_profile(LATENCY_FIXED, 40);
    wait_overdue(1'b0, "a reload read held by wait");
    void'(env.sb.check(env.vif.ready === 1'b0, "reload still running"));
    reload_with(LATENCY_MIXED, 1, committed, "reset in a held reload read");

    // ------------------------------------------- reset in a directory read
    // The session reads nothing before the directory scan.
    set_profile(LATENCY_FIXED, 3 * read_count());
    start(mask, 1'b1);
    wait_overdue(1'b0, "a directory read held by wait");
    void'(env.sb.compare(fuse.pulses, 0, "pulses before the directory read"));
    reload_with(LATENCY_LATE, 1, committed, "reset in a held directory read");

    // ------------------------------------------------ recovery
    session(mask, 1'b1);
    expect_states(mask, RES_REPAIRED, "faults after the resets");
    check_programming(1'b1);
    env.decode_fuses(want, headers, blocks);
    reload_with(LATENCY_MIXED, 1, want, "reload after recovery");
    session(mask, 1'b0);
    expect_states(mask, RES_PASS, "rerun after the last reload");
  endtask
endclass

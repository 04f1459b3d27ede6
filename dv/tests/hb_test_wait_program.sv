// =============================================================================
// hb_test_wait_program.sv : fuse programming and verify under random waits
// =============================================================================

class hb_test_wait_program extends hb_test_wait_base;
  localparam int PROG_VERIFY = 3;

  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int        mask = 4'b0111;
    int        unblown;
    int        waited = 0;
    bit [31:0] status;
    bit [31:0] word;
    bit        saved[16][];

    require_leaf();
    choose_timing();
    bring_up();
    fuse.latency.clear_counts();

    // ------------------------------------------------ first block
    insert_faults(mask);
    session(mask, 1'b1);
    check_programming(env.unfused_total() > 0 || fuse.pulses > 0);
    void'(env.sb.check(fuse.word(0) [31], "block under header 0 committed"));

    // The commit set the fused bits, so the rerun programs nothing.
    session(mask, 1'b1);
    expect_states(mask, RES_PASS, "rerun after the first block");
    check_programming(1'b0);
    check_draws("first block");

    // ------------------------------------------------ verify error
    // A data bit left unblown under the waits must fail the read-back.
    fuse.latency.clear_counts();
    stuck_cell(1, env.rng.next() [0]);
    list_faults(1 << 1);
    start(mask, 1'b1);
    unblown = -1;
    while (unblown < 0 && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
      foreach (fuse.pulse_address[k])
        if (unblown < 0 && fuse.pulse_address[k] >= 32 * env.build.fuse_blocks)
          unblown = fuse.pulse_address[k];
    end
    env.stop_on_hang(unblown >= 0, "a data pulse");
    fuse.fuse[unblown] = 1'b0;
    env.sb.note($sformatf("fuse bit %0d left unblown", unblown));
    env.wait_done(status);
    check_group(mask, status, 1'b1);
    env.expect_reg(REG_FUSE_STATUS, 32'(PROG_VERIFY), 32'h7);
    word = fuse.word(1);
    void'(env.sb.check(word != 0 && !word[31], $sformatf("header 1 uncommitted, 0x%08h", word)));

    // ------------------------------------------------ second block
    session(mask, 1'b1);
    check_programming(1'b1);
    void'(env.sb.compare(env.free_header, 2, "header after the verify error"));
    check_draws("verify error and second block");

    // ------------------------------------------------ reload and rerun
    chains(saved);
    reload_with(LATENCY_MIXED, 1, saved, "reload after two blocks");
    session(4'b1111, 1'b0);
    expect_states(mask, RES_PASS, "rerun after the reload");
  endtask
endclass

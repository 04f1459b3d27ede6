// =============================================================================
// hb_test_fuse_abort_verify.sv : ABORT in read-back and in the commit pulse
// =============================================================================

class hb_test_fuse_abort_verify extends hb_test_group_base;
  int m;
  int mask;

  function new(hb_env env);
    super.new(env);
  endfunction

  // Programming reads the fuse array only for the directory scan and the
  // read-back, so the first read after a data pulse starts the read-back.
  task wait_read_back();
    int waited = 0;
    int reads;
    bit data_seen = 0;
    while (!data_seen && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
      foreach (fuse.pulse_address[k])
        if (fuse.pulse_address[k] >= 32 * env.build.fuse_blocks) data_seen = 1;
    end
    env.stop_on_hang(data_seen, "a data pulse");
    reads = fuse.reads;
    while (fuse.reads == reads && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
    end
    env.stop_on_hang(fuse.reads > reads, "the read-back");
  endtask

  // Cycle in which the commit pulse of the session has ended.
  task wait_commit(output longint ended);
    int waited = 0;
    bit seen = 0;
    int commit_bit = 32 * env.free_header + 31;
    while (!seen && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
      foreach (fuse.pulse_address[k]) if (fuse.pulse_address[k] == commit_bit) seen = 1;
    end
    env.stop_on_hang(seen, "the commit pulse");
    ended = env.vif.cycle;
  endtask

  task body();
    bit [31:0] status;
    bit [31:0] header;
    int        pulses;
    bit        want[16][];
    int        headers;
    int        blocks;
    bit        saved_fuses[];
    bit        chain_saved[16][];
    longint    started;
    longint    ended;
    int        width = env.fuse_timing[31:16] == 0 ? 1 : int'(env.fuse_timing[31:16]);

    m    = default_memory();
    mask = 1 << m;
    bring_up();

    // committed block 0
    repeat (2) stuck_cell(m, env.rng.next() [0]);
    session(mask, 1'b1);
    expect_states(mask, RES_REPAIRED, "first insertion");
    check_programming(1'b1);

    // ------------------------------------------------ ABORT in read-back
    repeat (2) random_cell(m);
    list_faults(mask);
    start(mask, 1'b1);
    wait_read_back();
    pulses = fuse.pulses;
    env.write_reg(REG_CTRL, CTRL_FUSE_PROG | CTRL_ABORT);
    env.wait_done(status);
    check_group(mask, status, 1'b1);
    expect_states(mask, RES_REPAIRED, "session aborted in read-back");
    env.expect_reg(REG_FUSE_STATUS, 32'(FST_ABORTED), 32'h7);
    void'(env.sb.compare(fuse.pulses, pulses, "pulses after an ABORT in read-back"));
    header = fuse.word(1);
    void'(env.sb.check(env.header_valid(header) && !header[31], $sformatf(
                       "header 1 complete and uncommitted, 0x%08h", header)));

    // The next block starts after the uncommitted one.
    session(mask, 1'b1);
    expect_states(mask, RES_PASS, "programming after the ABORT");
    check_programming(1'b1);
    void'(env.sb.compare(env.free_header, 2, "header after the aborted block"));
    reload("blocks 0 and 2");

    // ------------------------------------------------ ABORT in the commit
    // A dry run finds the commit pulse. The fuses and the chain are then put
    // back, and the same session, which runs cycle for cycle alike, is aborted
    // in the middle of that pulse. The pulse in progress completes, so the
    // block may end up committed, and the reload must load exactly the
    // committed blocks.
    random_cell(m);
    list_faults(mask);
    saved_fuses = fuse.fuse;
    for (int k = 0; k < env.build.memories; k++) chain_saved[k] = srams[k].shift_reg;
    start(mask, 1'b1);
    started = env.vif.cycle;
    wait_commit(ended);
    env.wait_done(status);
    check_group(mask, status);
    fuse.fuse = saved_fuses;
    reload_expect(chain_saved, "dry run undone");

    start(mask, 1'b1);
    env.cycles(int'(ended - started) - width / 2);
    env.write_reg(REG_CTRL, CTRL_FUSE_PROG | CTRL_ABORT);
    env.wait_done(status);
    check_group(mask, status, 1'b1);
    env.read_reg(REG_FUSE_STATUS, status);
    header = fuse.word(3);
    env.sb.note($sformatf("ABORT in the commit pulse: FUSE_STATUS.PROG %0d, header 3 0x%08h",
                          status[2:0], header));
    void'(env.sb.check(status[2:0] == FST_ABORTED || status[2:0] == FST_COMMITTED,
                       "FUSE_STATUS.PROG after an ABORT in the commit pulse"));
    void'(env.sb.compare(header[31], status[2:0] == FST_COMMITTED,
                         "commit bit of header 3 against FUSE_STATUS.PROG"));

    // A committed block has set the fused bits, so nothing is left to add.
    // Otherwise the entries wait for a header and the directory is full.
    if (status[2:0] == FST_COMMITTED) begin
      check_programming(1'b1);
      session(mask, 1'b1);
      check_programming(1'b0);
    end else begin
      session(mask, 1'b1, 1'b1);
      env.expect_reg(REG_FUSE_STATUS, 32'(FST_FULL), 32'h7);
    end
    expect_states(mask, RES_PASS, "rerun after the ABORT in the commit pulse");
    env.decode_fuses(want, headers, blocks);
    reload_expect(want, "after the ABORT in the commit pulse");

    session(mask, 1'b0);
    void'(env.sb.check(state[m] == RES_PASS || state[m] == RES_REPAIRED,
                       "memory repairable after the reload"));
    if (header[31]) void'(env.sb.compare(state[m], RES_PASS, "committed block loaded"));
  endtask
endclass

// =============================================================================
// hb_test_fuse_abort_reset.sv : ABORT and reset in header and data programming
// =============================================================================

class hb_test_fuse_abort_reset extends hb_test_group_base;
  int m;
  int mask;

  function new(hb_env env);
    super.new(env);
  endfunction

  function bit in_header(int address);
    return address < 32 * env.build.fuse_blocks;
  endfunction

  // Waits until a pulse of the header (or of the data) has completed.
  task wait_pulse(bit data);
    int  waited = 0;
    bit  seen = 0;
    while (!seen && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
      foreach (fuse.pulse_address[k]) if (in_header(fuse.pulse_address[k]) != data) seen = 1;
    end
    env.stop_on_hang(seen, data ? "a data pulse" : "a header pulse");
  endtask

  function void check_pulses(bit data, string what);
    foreach (fuse.pulse_address[k]) begin
      int address = fuse.pulse_address[k];
      if (data)
        void'(env.sb.check(address / 32 == env.free_header || address >= expect_start, $sformatf(
                           "%s: pulse on bit %0d in header %0d or past bit %0d", what, address,
                           env.free_header, expect_start)));
      else void'(env.sb.check(address / 32 == env.free_header, $sformatf(
                              "%s: pulse on bit %0d inside header %0d", what, address,
                              env.free_header)));
    end
  endfunction

  function void check_uncommitted(int header, string what);
    bit [31:0] word = fuse.word(header);
    void'(env.sb.check(word != 0 && !word[31], $sformatf(
                       "%s: header %0d used and uncommitted, 0x%08h", what, header, word)));
  endfunction

  // The ABORT reaches the fuse unit a few cycles after its access phase, so
  // a pulse that starts within that allowance counts as the one in progress.
  // Every later pulse is an error.
  task watch_pulses(longint abort_cycle, string what);
    int     width = env.fuse_timing[31:16] == 0 ? 1 : int'(env.fuse_timing[31:16]);
    int     seen = fuse.pulses;
    int     allowance = 4;
    longint latest = abort_cycle;
    repeat (4 * (width + 40)) begin
      env.cycles(1);
      while (seen < fuse.pulses) begin
        longint started = env.vif.cycle - width - 1;
        seen++;
        env.sb.note($sformatf("%s: pulse on bit %0d started about %0d cycles after the ABORT",
                              what, fuse.pulse_address[seen-1], started - abort_cycle));
        if (started > latest) latest = started;
      end
    end
    void'(env.sb.check(latest <= abort_cycle + allowance, $sformatf(
                       "%s: no pulse starts later than %0d cycles after the ABORT", what,
                       allowance)));
  endtask

  task abort_programming(bit data, bit expect_repair);
    bit [31:0] status;
    int        header;
    int        pulses_at_abort;
    string     what = data ? "ABORT in data programming" : "ABORT in header programming";

    start(mask, 1'b1);
    header = env.free_header;
    wait_pulse(data);
    env.read_reg(REG_STATUS, status);
    void'(env.sb.compare(status[6:4], 3'd7, {what, ": STATUS.PHASE"}));
    env.write_reg(REG_CTRL, CTRL_FUSE_PROG | CTRL_ABORT);
    pulses_at_abort = fuse.pulses;
    watch_pulses(env.vif.cycle, what);
    env.wait_done(status);
    check_group(mask, status, 1'b1);
    void'(env.sb.compare(state[m], expect_repair ? RES_REPAIRED : RES_PASS, {what, ": memory"}));
    env.expect_reg(REG_FUSE_STATUS, 32'(FST_ABORTED), 32'h7);
    check_pulses(data, what);
    void'(env.sb.compare(fuse.reprogrammed, 0, {what, ": pulses on programmed bits"}));
    check_uncommitted(header, what);
  endtask

  task reset_programming(bit data, bit committed[16][]);
    int    header;
    string what = data ? "reset in data programming" : "reset in header programming";

    start(mask, 1'b1);
    header = env.free_header;
    wait_pulse(data);
    env.reset(8, 1'b1);
    check_pulses(data, what);
    check_uncommitted(header, what);
    reload_expect(committed, what);
  endtask

  task body();
    bit committed[16][];
    bit abort_first = env.seed % 2 == 1;

    m    = default_memory();
    mask = 1 << m;

    // Seeds 3 and up program at the fuse array's shortest read and pulse.
    if (env.seed >= 3) env.fuse_timing = 32'h0008_0005;
    bring_up();

    // committed block 0
    repeat (2) stuck_cell(m, env.rng.next() [0]);
    session(mask, 1'b1);
    expect_states(mask, RES_REPAIRED, "first insertion");
    check_programming(1'b1);
    reload("block 0");
    for (int k = 0; k < env.build.memories; k++) committed[k] = srams[k].shift_reg;

    // New faults whose block is damaged twice. Odd seeds abort in the header
    // and reset in the data, even seeds the other way round.
    repeat (2) random_cell(m);
    list_faults(mask);
    if (abort_first) begin
      abort_programming(1'b0, 1'b1);
      reset_programming(1'b1, committed);
    end else begin
      reset_programming(1'b0, committed);
      abort_programming(1'b1, 1'b1);
    end

    // The last header takes the block, after every damaged bit.
    session(mask, 1'b1);
    expect_states(mask, abort_first ? RES_REPAIRED : RES_PASS, "programming after the damage");
    check_programming(1'b1);
    void'(env.sb.compare(env.free_header, env.build.fuse_blocks - 1, "header of the last block"));
    reload("committed blocks around the damaged ones");

    session(mask, 1'b0);
    expect_states(mask, RES_PASS, "rerun after the last reload");
  endtask
endclass

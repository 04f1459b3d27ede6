// =============================================================================
// hb_test_cov_fuse_abort.sv : ABORT in the read rotation, read-back, commit
// =============================================================================

// Takes the read-back wait of fuse_abort_verify.
class hb_test_cov_fuse_abort extends hb_test_fuse_abort_verify;
  // FUSE_STATUS.PROG codes of the register description
  localparam int PROG_COMMITTED = 1;
  localparam int PROG_ABORTED = 5;

  bit saved_fuses[];

  function new(hb_env env);
    super.new(env);
  endfunction

  task wait_reads(int count, string what);
    int waited = 0;
    while (fuse.reads < count && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
    end
    env.stop_on_hang(fuse.reads >= count, what);
  endtask

  task abort_now();
    env.write_reg(REG_CTRL, CTRL_FUSE_PROG | CTRL_ABORT);
  endtask

  // Session end after an ABORT in fuse programming: the memory keeps its
  // normal result, STATUS.ERROR is set and the block is not committed.
  task check_aborted(int want_state, string what, output bit [31:0] header);
    bit [31:0] status;
    env.wait_done(status);
    check_group(mask, status, 1'b1);
    expect_states(mask, want_state, what);
    env.expect_reg(REG_FUSE_STATUS, 32'(PROG_ABORTED), 32'h7);
    header = fuse.word(env.free_header);
    void'(env.sb.check(!header[31], $sformatf("%s: header %0d uncommitted, 0x%08h", what,
                                              env.free_header, header)));
  endtask

  // Fuses back to the saved image, then a reset whose reload must load
  // exactly its committed blocks.
  task restore(string what);
    bit image[16][];
    int headers;
    int blocks;
    fuse.fuse = saved_fuses;
    env.decode_fuses(image, headers, blocks);
    reload_expect(image, what);
  endtask

  // One session aborted offset cycles after START, from the saved image.
  task probe(int offset, output int prog);
    bit [31:0] status;
    bit [31:0] header;
    restore($sformatf("before the ABORT at %0d", offset));
    start(mask, 1'b1);
    env.cycles(offset);
    abort_now();
    env.wait_done(status);
    check_group(mask, status, 1'b1);
    expect_states(mask, RES_REPAIRED, $sformatf("ABORT at %0d", offset));
    env.read_reg(REG_FUSE_STATUS, status);
    prog   = status[2:0];
    header = fuse.word(env.free_header);
    void'(env.sb.check(prog == PROG_ABORTED || prog == PROG_COMMITTED, $sformatf(
                       "ABORT at %0d: FUSE_STATUS.PROG %0d is aborted or committed", offset, prog)));
    void'(env.sb.compare(header[31], prog == PROG_COMMITTED, $sformatf(
                         "ABORT at %0d: commit bit of header %0d against FUSE_STATUS.PROG",
                         offset, env.free_header)));
  endtask

  task body();
    bit [31:0] header;
    int        headers_before;
    int        width = env.fuse_timing[31:16] == 0 ? 1 : int'(env.fuse_timing[31:16]);
    int        read_cycles = env.fuse_timing[4:0] == 0 || env.fuse_timing[4:0] > 16 ? 16 :
        int'(env.fuse_timing[4:0]);
    longint    started;
    longint    commit_end = -1;
    int        commit_bit;
    int        early;
    int        late;
    int        prog;

    m    = default_memory();
    mask = 1 << m;
    bring_up();

    // ------------------------------------------- ABORT in the read rotation
    // The scan reads every word of the array, and the read rotation follows
    // its last read, so an ABORT shortly after that read lands in the
    // rotation. Nothing may be programmed.
    stuck_cell(m, env.rng.next() [0]);
    list_faults(mask);
    headers_before = headers_in_use();
    start(mask, 1'b1);
    wait_reads(env.build.fuse_bits / 32, "the directory and data scan");
    env.cycles(read_cycles + 8);
    abort_now();
    check_aborted(RES_REPAIRED, "ABORT in the read rotation", header);
    void'(env.sb.compare(fuse.pulses, 0, "pulses after an ABORT in the read rotation"));
    void'(env.sb.compare(headers_in_use(), headers_before, "headers after an ABORT in the read rotation"));

    // --------------------------------------------- ABORT in data read-back
    // The first read after the data pulses is the header read-back, and the
    // read after it fetches the data, so the ABORT lands in the data check.
    start(mask, 1'b1);
    wait_read_back();
    wait_reads(fuse.reads + 1, "the data read-back");
    abort_now();
    check_aborted(RES_PASS, "ABORT in the data read-back", header);
    void'(env.sb.check(env.header_valid(header), $sformatf(
                       "header %0d complete after an ABORT in the data read-back, 0x%08h",
                       env.free_header, header)));

    // ----------------------------------------- ABORT around the commit pulse
    // From one saved image every session runs cycle for cycle alike. A dry
    // run finds the commit pulse, and a search over the ABORT cycle finds the
    // last ABORT that leaves the block uncommitted and the first that is too
    // late. Both outcomes must occur, and each must agree with the commit bit.
    saved_fuses = fuse.fuse;
    restore("before the dry run");
    start(mask, 1'b1);
    started    = env.vif.cycle;
    commit_bit = 32 * env.free_header + 31;
    while (commit_end < 0 && env.vif.cycle - started < env.wait_limit) begin
      env.cycles(1);
      foreach (fuse.pulse_address[k]) if (fuse.pulse_address[k] == commit_bit) commit_end = env.vif.cycle;
    end
    env.stop_on_hang(commit_end >= 0, "the commit pulse of the dry run");
    begin
      bit [31:0] status;
      env.wait_done(status);
      check_group(mask, status);
      env.expect_reg(REG_FUSE_STATUS, 32'(PROG_COMMITTED), 32'h7);
    end

    early = int'(commit_end - started) - width - 64;
    late  = int'(commit_end - started) - width / 2;
    probe(early, prog);
    void'(env.sb.compare(prog, PROG_ABORTED, $sformatf("ABORT at %0d, before the commit", early)));
    probe(late, prog);
    void'(env.sb.compare(prog, PROG_COMMITTED, $sformatf("ABORT at %0d, in the commit pulse", late)));
    while (late - early > 1) begin
      int middle = (early + late) / 2;
      probe(middle, prog);
      if (prog == PROG_ABORTED) early = middle;
      else late = middle;
    end
    env.sb.note($sformatf("last ABORT that stops the commit at %0d, commit pulse from %0d", early,
                          int'(commit_end - started) - width));

    // The entries are still unfused after the last aborted probe.
    restore("after the search");
    session(mask, 1'b1);
    check_programming(1'b1);
    reload("block committed after the search");
  endtask
endclass

// =============================================================================
// hb_test_fuse_abort.sv : ABORT during fuse programming leaves no commit
// =============================================================================

class hb_test_fuse_abort extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int        m = default_memory();
    int        state;
    int        row[];
    int        col[];
    int        waited = 0;
    bit [31:0] status;
    bit [31:0] header;
    bit        image[16][];
    int        headers;
    int        blocks;
    int        aborted_end = 0;

    bring_up();
    pick_cells(m, 3, row, col);
    for (int k = 0; k < 3; k++) srams[m].stuck_at(AREA_MAIN, row[k], col[k], k[0]);
    env.run_session(1 << m, 1'b0, status);
    env.check_memory(m, state, status);
    expect_state(state, RES_REPAIRED, "repair before programming");

    // ABORT after a few pulses of the block
    env.start_session(1 << m, 1'b1);
    while (fuse.pulses < 3 && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
    end
    env.stop_on_hang(fuse.pulses >= 3, "fuse programming started");
    env.read_reg(REG_STATUS, status);
    void'(env.sb.compare(status[6:4], 3'd7, "STATUS.PHASE during programming"));
    env.write_reg(REG_CTRL, CTRL_FUSE_PROG | CTRL_ABORT);
    env.wait_done(status);
    void'(env.sb.check(status[2], "STATUS.ERROR after ABORT in programming"));
    env.expect_reg(REG_FUSE_STATUS, 32'(FST_ABORTED), 32'h7);

    // The header and part of the data are programmed, the commit bit is not.
    header = fuse.word(0);
    void'(env.sb.check(header != 0 && !header[31], $sformatf("header 0 uncommitted, 0x%08h", header)));
    foreach (fuse.pulse_address[k]) aborted_end = fuse.pulse_address[k] + 1 > aborted_end ?
        fuse.pulse_address[k] + 1 : aborted_end;
    env.decode_fuses(image, headers, blocks);
    void'(env.sb.compare(blocks, 0, "committed blocks after ABORT"));

    // The repair is lost at reload and found again.
    env.reset(8, 1'b1);
    env.wait_ready();
    for (int k = 0; k < env.build.memories; k++)
      void'(env.sb.check(env.same_bits(srams[k].shift_reg, image[k]),
                         $sformatf("memory %0d chain empty after reload", k)));
    env.repair_flow(m, state);
    expect_state(state, RES_REPAIRED, "repair after the aborted block");
    header = fuse.word(1);
    void'(env.sb.check(header[31], "new block under header 1"));
    void'(env.sb.check(header[11:0] >= aborted_end, $sformatf(
                       "new block at %0d after the aborted bits ending at %0d", header[11:0],
                       aborted_end)));
  endtask
endclass

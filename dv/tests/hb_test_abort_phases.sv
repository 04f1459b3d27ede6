// =============================================================================
// hb_test_abort_phases.sv : ABORT in every phase of a repair session
// =============================================================================

class hb_test_abort_phases extends hb_test_periphery;
  int m;
  int later;
  bit base[16][];

  localparam int PHASE_WRITE = 6;
  localparam int PHASE_FUSE  = 7;

  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int row[];
    int col[];
    int order[7] = '{1, 2, 3, 4, PHASE_WRITE, PHASE_FUSE, 5};
    bit held;
    int budget = env.choose(env.build.spare_rows + env.build.spare_cols, env.build.spare_rows) + 32;

    m     = default_memory();
    later = m + 1;
    @(posedge env.vif.clk);
    reset_now(8);
    wait_reload("first reload");
    load_base(base, -1);

    // faults on lines the base repair leaves free
    pick_free_cells(m, 3, row, col);
    srams[m].stuck_at(AREA_MAIN, row[0], col[0], 1'b1);
    srams[m].stuck_at(AREA_MAIN, row[1], col[1], 1'b0);
    srams[m].transition_at(AREA_MAIN, row[2], col[2], 1'b1);

    // Analysis goes last so that the other phases run even when it fails.
    // The fuse array goes back to the base block after programming, so
    // that memory m has a repair to analyze again.
    foreach (order[k]) begin
      if (order[k] == PHASE_FUSE) begin
        for (int pulses = 0; pulses <= 2; pulses += 2) begin
          fuse_phase(pulses);
          fuse.erase();
          void'(env.preload_block(0, 32 * env.build.fuse_blocks, base, 1'b1));
        end
      end else session_phase(order[k], 0, held);
    end

    // Later points of the analysis, until it ends before the ABORT
    for (int delay = 3; delay < budget; delay += 4) begin
      session_phase(5, delay, held);
      if (!held) break;
    end
  endtask

  // ABORT in one phase of memory m with the later memory enabled too
  task session_phase(int phase, int delay, output bit held);
    bit [31:0] status;
    bit [31:0] result;
    bit [31:0] fuse_status;
    bit        found;
    int        state;
    int        reason;
    bit        after[];
    bit        want[16][];
    bit        fused[16][];
    string     when = $sformatf("ABORT in phase %0d, %0d cycles in", phase, delay);

    @(posedge env.vif.clk);
    reset_now(6);
    wait_reload({"reload before ", when});
    fused_image(fused);
    expect_chains(fused, {"reload before ", when});
    env.read_reg(REG_FUSE_STATUS, fuse_status);

    start_timed((1 << m) | (1 << later), 32'h0);
    poll_abort(phase, m, 32'h0, found, status, delay);
    held = found;
    if (!found && delay > 0) begin
      sb_note($sformatf("%s: phase over before the delay, STATUS 0x%03h", when, status));
      wait_idle(status);
      return;
    end
    void'(env.sb.check(found, $sformatf("STATUS shows phase %0d of memory %0d, last 0x%03h", phase,
                                        m, status)));
    wait_idle(status);
    void'(env.sb.check(status[2], {"STATUS.ERROR after ", when}));
    env.expect_reg(REG_IRQ_STATUS, IRQ_DONE | IRQ_ERROR, IRQ_DONE | IRQ_ERROR);
    env.expect_reg(REG_FUSE_STATUS, fuse_status);

    // The write is the commit point and keeps its normal result.
    save_chains(want);
    for (int k = 0; k < env.build.memories; k++) want[k] = env.chain_before[k];
    env.read_reg(REG_RESULT + 12'(4 * m), result);
    if (phase == PHASE_WRITE) begin
      env.predict(m, state, reason, after);
      want[m] = after;
      void'(env.sb.compare(result[2:0], state, {when, ": RESULT.STATE of the written memory"}));
      void'(env.sb.compare(result[6:4], reason, {when, ": RESULT.REASON of the written memory"}));
      expect_state(state, RES_REPAIRED, {when, ": model state"});
    end else begin
      void'(env.sb.compare(result[2:0], RES_ABORTED, {when, ": RESULT.STATE"}));
    end
    expect_result(later, RES_NOT_RUN, when);
    void'(env.sb.compare(srams[later].reads + srams[later].writes, 0,
                         {when, ": operations on the later memory"}));
    expect_chains(want, when);

    // A capture after the abort sees the right segments, so the next
    // sessions give the model's results.
    normal_session(m, {"after ", when}, state);
    expect_state(state, phase == PHASE_WRITE ? RES_PASS : RES_REPAIRED, {"session after ", when});
    normal_session(later, {"later memory after ", when}, state);
    expect_state(state, RES_PASS, {"later memory after ", when});
  endtask

  // ABORT during fuse programming leaves the block uncommitted. It is sent
  // as soon as STATUS shows programming, or after a number of pulses.
  task fuse_phase(int wait_pulses);
    bit [31:0] status;
    bit [31:0] header;
    bit        found;
    int        state;
    int        reason;
    int        pulses;
    bit        after[];
    bit        image[16][];
    bit        want[16][];

    @(posedge env.vif.clk);
    reset_now(6);
    wait_reload("reload before ABORT in programming");
    expect_chains(base, "reload before ABORT in programming");

    start_timed(1 << m, CTRL_FUSE_PROG);
    if (wait_pulses == 0) poll_abort(PHASE_FUSE, -1, CTRL_FUSE_PROG, found, status);
    else begin
      int waited = 0;
      while (fuse.pulses < wait_pulses && waited++ < env.wait_limit) env.cycles(1);
      env.read_reg(REG_STATUS, status);
      found = status[6:4] == 3'(PHASE_FUSE) && fuse.pulses >= wait_pulses;
      env.write_reg(REG_CTRL, CTRL_FUSE_PROG | CTRL_ABORT);
    end
    pulses = fuse.pulses;
    void'(env.sb.check(found, $sformatf("STATUS shows fuse programming, last 0x%03h, %0d pulses",
                                        status, pulses)));
    wait_idle(status);
    void'(env.sb.check(status[2], "STATUS.ERROR after ABORT in programming"));
    env.predict(m, state, reason, after);
    expect_state(state, RES_REPAIRED, "model state before programming");
    expect_result(m, state, "ABORT in programming");
    env.expect_reg(REG_FUSE_STATUS, 32'(FST_ABORTED), 32'h7);
    void'(env.sb.check(fuse.pulses <= pulses + 1, $sformatf(
                       "%0d pulses after ABORT, at most the one in progress",
                       fuse.pulses - pulses)));
    header = fuse.word(1);
    void'(env.sb.check(!header[31] && (wait_pulses == 0 || header != 0),
                       $sformatf("header 1 uncommitted, 0x%08h", header)));
    fused_image(image);
    expect_chains_image(image, base, "fuse image after ABORT in programming");

    // The chain fused before comes back after reset.
    for (int k = 0; k < env.build.memories; k++) want[k] = env.chain_before[k];
    want[m] = after;
    expect_chains(want, "ABORT in programming");
    @(posedge env.vif.clk);
    reset_now(8);
    wait_reload("reload after ABORT in programming");
    expect_chains(base, "reload after ABORT in programming");

    // Repair again, program, and reload the new block.
    normal_session(m, "after ABORT in programming", state);
    expect_state(state, RES_REPAIRED, "repair after ABORT in programming");
    env.run_session(1 << m, 1'b1, status);
    env.check_memory(m, state, status, 1'b1);
    env.check_fuse(1'b1);
    save_chains(want);
    @(posedge env.vif.clk);
    reset_now(8);
    wait_reload("reload of the new block");
    expect_chains(want, "reload of the new block");
  endtask

  function void expect_chains_image(bit got[16][], bit want[16][], string when);
    for (int k = 0; k < env.build.memories; k++)
      void'(env.sb.check(env.same_bits(got[k], want[k]), $sformatf("%s: memory %0d %s, expected %s",
                         when, k, srams[k].chain_text(got[k]), srams[k].chain_text(want[k]))));
  endfunction
endclass

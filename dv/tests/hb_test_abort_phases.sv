// =============================================================================
// hb_test_abort_phases.sv : ABORT in every phase of a repair session
// =============================================================================

class hb_test_abort_phases extends hb_test_periphery;
  int m;
  int later;
  bit base[16][];

  // write timing of memory m, in cycles from START
  longint analysis_seen = -1;
  longint write_start   = -1;
  longint write_shift   = -1;

  // chain activity seen at the macros while armed
  bit     chain_armed;
  longint shift_edges[$];
  longint update_edges[$];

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
    fork
      watch_chain();
    join_none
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
      end else begin
        if (order[k] == 5) find_write_start();
        session_phase(order[k], 0, held);
      end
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
    bit        committed;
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
    arm_chain_watch(when);
    poll_abort(phase, m, 32'h0, found, status, delay);
    held = found;
    if (!found && delay > 0) begin
      sb_note($sformatf("%s: phase over before the delay, STATUS 0x%03h", when, status));
      wait_idle(status);
      chain_armed = 0;
      return;
    end
    void'(env.sb.check(found, $sformatf("STATUS shows phase %0d of memory %0d, last 0x%03h", phase,
                                        m, status)));
    wait_idle(status);
    chain_armed = 0;
    void'(env.sb.check(status[2], {"STATUS.ERROR after ", when}));
    env.expect_reg(REG_IRQ_STATUS, IRQ_DONE | IRQ_ERROR, IRQ_DONE | IRQ_ERROR);
    env.expect_reg(REG_FUSE_STATUS, fuse_status);

    // The write is the commit point and keeps its normal result.
    committed = phase == PHASE_WRITE;
    if (phase == 5 && found) analysis_side(when, committed);
    save_chains(want);
    for (int k = 0; k < env.build.memories; k++) want[k] = env.chain_before[k];
    env.read_reg(REG_RESULT + 12'(4 * m), result);
    if (committed) begin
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
    expect_state(state, committed ? RES_PASS : RES_REPAIRED, {"session after ", when});
    normal_session(later, {"later memory after ", when}, state);
    expect_state(state, RES_PASS, {"later memory after ", when});
  endtask

  // ------------------------------------------------- ABORT in the analysis
  // The ABORT acts at the edge that ends its setup phase, so it lands after
  // the commit point when PHASE already reads 6 in its access phase. The
  // write rotation and the update strobe at the macros must agree with that
  // side.
  task analysis_side(string when, output bit committed);
    longint abort_cycle = abort_access - start_cycle;
    longint held_cycle  = phase_held - start_cycle;
    longint shift       = first_after(shift_edges, phase_held + 1);
    longint update      = first_after(update_edges, phase_held + 1);

    committed = write_start <= abort_cycle;
    sb_note($sformatf({"%s: PHASE 5 read in cycle %0d, ABORT from cycle %0d, write from ",
                       "cycle %0d, first shift at edge %0d, strobe at edge %0d"}, when,
                      held_cycle, abort_cycle, write_start,
                      shift < 0 ? -1 : shift - start_cycle,
                      update < 0 ? -1 : update - start_cycle));
    void'(env.sb.compare(phase_seen - start_cycle, analysis_seen,
                         {when, ": first PHASE 5 read, cycles from START"}));
    void'(env.sb.check(held_cycle < write_start, $sformatf(
                       "%s: PHASE 5 read in cycle %0d, before the write from cycle %0d", when,
                       held_cycle, write_start)));
    if (committed) begin
      void'(env.sb.compare(shift < 0 ? -1 : shift - start_cycle, write_shift,
                           {when, ": first write shift, edge from START"}));
      void'(env.sb.check(update > shift && shift >= 0,
                         {when, ": update strobe after the write rotation"}));
    end else begin
      void'(env.sb.check(shift < 0, $sformatf("%s: no chain shift after the ABORT, first at %0d",
                                              when, shift)));
      void'(env.sb.check(update < 0, $sformatf("%s: no update strobe after the ABORT, first at %0d",
                                               when, update)));
    end
  endtask

  // ------------------------------------------------------ write timing
  // One session polls STATUS back to back across the end of the analysis of
  // memory m, and a second one reads it once in the cycle between the last
  // PHASE 5 read and the first PHASE 6 read. Sessions repeat cycle for cycle
  // from START.
  task find_write_start();
    bit [31:0] status;
    bit        error;
    longint    last_analysis = -1;
    longint    first_write = -1;
    longint    between;
    longint    update;
    int        mask = (1 << m) | (1 << later);

    analysis_seen = -1;
    @(posedge env.vif.clk);
    reset_now(6);
    wait_reload("reload before the write timing");
    start_timed(mask, 32'h0);
    arm_chain_watch("write timing");
    for (int k = 0; k < env.wait_limit / 2 && first_write < 0; k++) begin
      longint setup = env.vif.cycle;
      access_now(1'b0, REG_STATUS, 32'h0, status, error);
      if (status[6:4] == 3'd5 && status[11:8] == 4'(m)) begin
        if (analysis_seen < 0) analysis_seen = setup - start_cycle;
        last_analysis = setup;
      end else if (status[6:4] == 3'(PHASE_WRITE) && status[11:8] == 4'(m)) first_write = setup;
      if (status[1] && !status[0]) break;
    end
    env.stop_on_hang(last_analysis >= 0 && first_write == last_analysis + 2, $sformatf(
                     "STATUS reads PHASE 5 then PHASE 6 of memory %0d, at %0d and %0d", m,
                     last_analysis - start_cycle, first_write - start_cycle));
    wait_idle(status);
    chain_armed = 0;
    expect_result(m, RES_REPAIRED, "write timing");
    write_shift = first_after(shift_edges, last_analysis + 1);
    update      = first_after(update_edges, last_analysis + 1);
    void'(env.sb.check(write_shift >= 0 && update > write_shift,
                       "write timing: rotation and update strobe after the analysis"));
    if (write_shift >= 0) write_shift -= start_cycle;
    between = last_analysis + 1 - start_cycle;

    @(posedge env.vif.clk);
    reset_now(6);
    wait_reload("reload before the write start");
    start_timed(mask, 32'h0);
    access_at(start_cycle + between + 1, 1'b0, REG_STATUS, 32'h0, status, error);
    env.stop_on_hang(status[11:8] == 4'(m) && (status[6:4] == 3'd5 ||
                     status[6:4] == 3'(PHASE_WRITE)), $sformatf(
                     "STATUS in cycle %0d shows the analysis or the write of memory %0d, 0x%03h",
                     between, m, status));
    write_start = status[6:4] == 3'(PHASE_WRITE) ? between : between + 1;
    wait_idle(status);
    sb_note($sformatf("memory %0d: PHASE 6 from cycle %0d, first write shift at edge %0d", m,
                      write_start, write_shift));
    void'(env.sb.check(write_shift > write_start, $sformatf(
                       "first write shift at edge %0d, after PHASE 6 from cycle %0d", write_shift,
                       write_start)));
  endtask

  // ------------------------------------------------------- chain watch
  // A shift changes a segment that holds both bit values, so one such
  // segment is enough to see every shift of the ring.
  task arm_chain_watch(string when);
    bit mixed = 0;
    for (int k = 0; k < env.build.memories; k++)
      foreach (srams[k].shift_reg[b]) if (srams[k].shift_reg[b] != srams[k].shift_reg[0]) mixed = 1;
    void'(env.sb.check(mixed, {when, ": a chain segment holds both bit values"}));
    shift_edges.delete();
    update_edges.delete();
    chain_armed = 1;
  endtask

  // Edges at which any segment shifted or memory m's active repair changed
  task watch_chain();
    bit shift[16][];
    bit active[];
    bit sampled = 0;
    forever begin
      @(posedge env.vif.clk);
      #1;
      if (chain_armed && sampled) begin
        for (int k = 0; k < env.build.memories; k++)
          if (!env.same_bits(shift[k], srams[k].shift_reg)) begin
            shift_edges.push_back(env.vif.cycle);
            break;
          end
        if (!env.same_bits(active, srams[m].active_reg)) update_edges.push_back(env.vif.cycle);
      end
      sampled = chain_armed;
      if (!sampled) continue;
      for (int k = 0; k < env.build.memories; k++) shift[k] = srams[k].shift_reg;
      active = srams[m].active_reg;
    end
  endtask

  function longint first_after(longint edges[$], longint cycle);
    foreach (edges[k]) if (edges[k] > cycle) return edges[k];
    return -1;
  endfunction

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

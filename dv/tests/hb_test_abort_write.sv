// =============================================================================
// hb_test_abort_write.sv : ABORT during the write rotation of a repair
// =============================================================================

class hb_test_abort_write extends hb_test_review_base;
  longint strobe_cycle;
  bit     wait_for_ring = 1'b1;

  function new(hb_env env);
    super.new(env);
  endfunction

  // cycle in which the new repair of memory m becomes active
  task watch_strobe(int m);
    bit start_repair[] = srams[m].active_reg;
    strobe_cycle = -1;
    while (env.same_bits(srams[m].active_reg, start_repair)) @(posedge env.vif.clk);
    strobe_cycle = env.vif.cycle;
  endtask

  task body();
    int           m = default_memory();
    int           later[2];
    int           mask;
    int           state;
    int           row[];
    int           col[];
    int           waited = 0;
    bit           idle_chain[];
    bit    [31:0] status;
    bit    [31:0] result;
    longint       phase_cycle;
    longint       shift_cycle;
    longint       abort_cycle;

    later = env.build.is_large ? '{13, 14} : '{2, 3};
    mask = 1 << m;
    foreach (later[k]) mask |= 1 << later[k];
    bring_up();
    pick_cells(m, 2, row, col);
    srams[m].stuck_at(AREA_MAIN, row[0], col[0], 1'b1);
    srams[m].stuck_at(AREA_MAIN, row[1], col[1], 1'b0);
    idle_chain = srams[0].shift_reg;

    env.start_session(mask, 1'b0);
    fork
      watch_strobe(m);
    join_none

    // write step of memory m
    do begin
      env.read_reg(REG_STATUS, status);
      waited++;
    end while (!(status[6:4] == 3'd6 && status[11:8] == 4'(m)) && !status[1] && waited < 100000);
    phase_cycle = env.vif.cycle;
    env.stop_on_hang(status[6:4] == 3'd6 && status[11:8] == 4'(m), $sformatf(
                     "STATUS shows the write of memory %0d", m));

    // The new entries pass memory 0 on their way round the ring, which shows
    // that the rotation is under way.
    waited = 0;
    while (wait_for_ring && env.same_bits(srams[0].shift_reg, idle_chain) && waited < 100000) begin
      env.cycles(1);
      waited++;
    end
    shift_cycle = env.vif.cycle;
    env.write_reg(REG_CTRL, CTRL_ABORT);
    abort_cycle = env.vif.cycle;
    env.sb.note($sformatf("PHASE 6 seen at %0d, rotation at %0d, ABORT at %0d", phase_cycle,
                          shift_cycle, abort_cycle));
    void'(env.sb.check(strobe_cycle < 0, "ABORT written start_repair the update strobe"));

    env.wait_done(status);
    void'(env.sb.check(status[2], "STATUS.ERROR after ABORT"));
    void'(env.sb.check(strobe_cycle > abort_cycle, $sformatf(
                       "update strobe at %0d, after the ABORT", strobe_cycle)));

    // normal result for the memory whose write had started
    env.check_memory(m, state, status & ~STATUS_ERROR);
    expect_state(state, RES_REPAIRED, "memory written start_repair the abort");
    foreach (later[k]) begin
      env.read_reg(REG_RESULT + 12'(4 * later[k]), result);
      void'(env.sb.compare(result[2:0], RES_NOT_RUN, $sformatf("RESULT[%0d].STATE", later[k])));
      void'(env.sb.compare(srams[later[k]].reads + srams[later[k]].writes, 0, $sformatf(
                           "operations on memory %0d", later[k])));
    end

    expect_rerun_pass(m, "with the repair written under ABORT");
    program_and_reload(m, state);
    expect_state(state, RES_PASS, "programming session");
    expect_rerun_pass(m, "after reload");
  endtask
endclass

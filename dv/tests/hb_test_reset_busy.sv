// =============================================================================
// hb_test_reset_busy.sv : reset in the middle of a session, then a full repair
// =============================================================================

class hb_test_reset_busy extends hb_test_periphery;
  bit one_cycle;

  localparam int CUTS = 6;

  // With one_cycle set the power-up reset and every reset in a session last
  // exactly one cycle, and an access follows in the first cycle after each.
  function new(hb_env env, bit one_cycle = 1'b0);
    super.new(env);
    this.one_cycle = one_cycle;
  endfunction

  task body();
    int        m = default_memory();
    int        state;
    int        row[];
    int        col[];
    int        cut;
    bit [31:0] status;

    if (one_cycle) begin
      one_cycle_body(m);
      return;
    end

    bring_up();
    pick_cells(m, 3, row, col);
    for (int k = 0; k < 3; k++) srams[m].stuck_at(AREA_MAIN, row[k], col[k], k[0]);

    // Reset lands somewhere in the spare or array test, different per seed.
    cut = env.rng.range(20, 5 * srams[m].rows * srams[m].cm);
    env.start_session(1 << m, 1'b0);
    env.cycles(cut);
    env.read_reg(REG_STATUS, status);
    void'(env.sb.check(status[0], $sformatf("session busy after %0d cycles", cut)));
    env.reset(3, 1'b0);
    env.wait_ready();
    env.expect_reg(REG_STATUS, STATUS_READY);
    env.expect_reg(REG_RESULT + 12'(4 * m), 32'h0);

    env.repair_flow(m, state);
    expect_state(state, RES_REPAIRED, "repair after a reset in a session");
  endtask

  // ------------------------------------------------------- one-cycle resets
  // A timed session gives the length of the whole session, from START to
  // DONE, and every cut then falls at a random cycle inside it: capture,
  // spare test, seeding, array test, analysis or write.
  task one_cycle_body(int m);
    int        row[];
    int        col[];
    int        state;
    longint    length;
    bit [31:0] status;

    power_up_one_cycle();
    first_access(0, "power-up");
    env.wait_ready();
    expect_reset_values();

    pick_cells(m, 3, row, col);
    for (int k = 0; k < 3; k++) srams[m].stuck_at(AREA_MAIN, row[k], col[k], k[0]);
    start_timed(1 << m, 32'h0);
    wait_idle(status);
    length = env.vif.cycle - start_cycle;
    env.check_memory(m, state, status);
    sb_note($sformatf("session of %0d cycles, model state %0d", length, state));

    for (int k = 0; k < CUTS; k++) cut_session(m, k, env.rng.range(16, int'(length) - 16));

    // The repair of the first session was never fused, so it is gone.
    env.repair_flow(m, state);
    expect_state(state, RES_REPAIRED, "repair after one-cycle resets in a session");
  endtask

  // Reset for one cycle at cycle cut after START. A register access is
  // sometimes in its setup phase when rst_n falls, so the reset cuts its
  // access phase.
  task cut_session(int m, int pass, int cut);
    bit        held;
    bit        refused = pass % 3 == 2 || pass % 2 == 1;
    longint    operations;
    int        pulses;
    string     when = $sformatf("one-cycle reset %0d cycles after START", cut);

    // same start as the timed session, from the empty fuse array
    @(posedge env.vif.clk);
    reset_now(1, 1'b0);
    first_access(pass + 1, {"before ", when});
    env.wait_ready();
    start_timed(1 << m, 32'h0);

    wait_cycle(start_cycle + cut - 1);
    held = env.rng.chance(50);
    if (held) env.apb.setup(1'b1, REG_OPTIONS, 32'h7, 4'hF);
    reset_now(1, 1'b1, 1'b1);
    sb_note($sformatf("%s, write cut %0d", when, held));
    operations = total_operations();
    pulses = fuse.pulses;

    first_access(pass, when);
    if (pass % 2 == 1) start_in_reload(when);
    env.wait_ready();
    void'(env.sb.compare(total_operations(), operations, {when, ": no memory operation after it"}));
    void'(env.sb.compare(fuse.pulses, pulses, {when, ": no fuse pulse after it"}));
    env.expect_reg(REG_IRQ_STATUS, IRQ_READY | (refused ? IRQ_REFUSED : 32'h0));
    expect_reset_values();
  endtask

  function longint total_operations();
    longint total = 0;
    for (int k = 0; k < env.build.memories; k++) total += srams[k].reads + srams[k].writes;
    return total;
  endfunction
endclass

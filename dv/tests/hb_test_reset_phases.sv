// =============================================================================
// hb_test_reset_phases.sv : reset in every phase and during the reload
// =============================================================================

class hb_test_reset_phases extends hb_test_periphery;
  int m;
  bit base[16][];
  bit one_cycle;

  localparam int PHASE_FUSE = 7;

  // With one_cycle set every reset lasts exactly one cycle, the power-up
  // reset included, and each is followed by an access in its first cycle
  // after, except the reset that loads the base block.
  function new(hb_env env, bit one_cycle = 1'b0);
    super.new(env);
    this.one_cycle = one_cycle;
  endfunction

  function int reset_cycles(int length);
    return one_cycle ? 1 : length;
  endfunction

  task body();
    int row[];
    int col[];
    int state;

    m = default_memory();
    if (one_cycle) begin
      power_up_one_cycle();
      first_access(0, "power-up");
    end else begin
      @(posedge env.vif.clk);
      reset_now(8);
    end
    wait_reload("first reload");
    load_base(base, -1, reset_cycles(8));
    pick_free_cells(m, 3, row, col);
    srams[m].stuck_at(AREA_MAIN, row[0], col[0], 1'b1);
    srams[m].stuck_at(AREA_MAIN, row[1], col[1], 1'b0);
    srams[m].stuck_at(AREA_MAIN, row[1], col[2], 1'b1);

    for (int phase = 1; phase <= PHASE_FUSE; phase++) session_reset(phase);
    for (int pass = 0; pass < 4; pass++) reload_reset(pass);

    // Programming still commits after the resets, and the block reloads.
    normal_session(m, "before the final programming", state);
    expect_state(state, RES_REPAIRED, "repair before the final programming");
    final_programming();
  endtask

  // After a reset the chain must equal the committed fuse blocks.
  task check_reload(string when);
    bit fused[16][];
    wait_reload(when);
    fused_image(fused);
    expect_chains(fused, when);
    env.expect_reg(REG_STATUS, STATUS_READY, 32'h0000_0FFF);
    for (int k = 0; k < env.build.memories; k++) expect_result(k, RES_NOT_RUN, when);
  endtask

  // ------------------------------------------------------ session reset
  task session_reset(int phase);
    bit [31:0] status;
    bit        error;
    bit        found;
    int        state;
    int        length = env.rng.range(2, 6);
    string     when = $sformatf("reset in phase %0d", phase);

    length = reset_cycles(length);
    @(posedge env.vif.clk);
    reset_now(reset_cycles(5));
    if (one_cycle) first_access(phase + 1, {"before ", when});
    check_reload({"reload before ", when});
    start_timed(1 << m, phase == PHASE_FUSE ? CTRL_FUSE_PROG : 32'h0);

    // Polling stops at the phase, and a write of OPTIONS is in its setup
    // phase when rst_n falls, so reset cuts it in its access phase.
    found = 0;
    for (int k = 0; k < env.wait_limit / 2 && !found; k++) begin
      access_now(1'b0, REG_STATUS, 32'h0, status, error);
      if (status[6:4] == 3'(phase) && (phase == PHASE_FUSE || status[11:8] == 4'(m))) found = 1;
      if (status[1] && !status[0]) break;
    end
    void'(env.sb.check(found, $sformatf("STATUS shows phase %0d, last 0x%03h", phase, status)));
    if (phase == PHASE_FUSE) begin
      int waited = 0;
      int pulses = fuse.pulses;
      while (fuse.pulses == pulses && waited++ < 10000) env.cycles(1);
      void'(env.sb.check(fuse.pulses > pulses, "a pulse before the reset in programming"));
      // most likely inside the next pulse
      env.cycles(env.rng.range(4, 40));
      #1;
    end
    env.apb.setup(1'b1, REG_OPTIONS, 32'h7, 4'hF);
    @(posedge env.vif.clk);
    reset_now(length, 1'b0, phase == 1);
    sb_note($sformatf("%s at cycle %0d, %0d reset cycles", when, release_cycle, length));

    first_access(phase, when);
    if (phase % 2 == 0) start_in_reload(when);
    check_reload({"reload after ", when});
    env.expect_reg(REG_OPTIONS, 32'h0);
    if (phase == PHASE_FUSE) begin
      bit [31:0] header = fuse.word(1);
      void'(env.sb.check(header != 0 && !header[31], $sformatf(
                         "header 1 started and uncommitted after reset in programming, 0x%08h",
                         header)));
    end

    normal_session(m, {"after ", when}, state);
    expect_state(state, RES_REPAIRED, {"repair after ", when});
  endtask

  // ------------------------------------------------------- reload reset
  // A second reset at a point in the reload after a first one.
  task reload_reset(int pass);
    int    offset;
    int    length = env.rng.range(2, 5);
    string when;
    length = reset_cycles(length);
    case (pass)
      0:       offset = env.rng.range(1, 60);
      1:       offset = int'(reload_length) / 2;
      2:       offset = int'(reload_length) - 2;
      default: offset = env.rng.range(2, int'(reload_length) - 2);
    endcase
    when = $sformatf("reset %0d cycles into the reload", offset);

    @(posedge env.vif.clk);
    reset_now(reset_cycles(4), 1'b0);
    first_access(pass, {"first ", when});
    wait_cycle(release_cycle + offset);
    void'(env.sb.check(env.vif.ready === 1'b0, {when, ": reload still running"}));
    env.apb.setup(1'b0, REG_STATUS, 32'h0, 4'h0);
    reset_now(length, 1'b0);
    first_access(pass + 1, when);
    start_in_reload(when);
    check_reload({"reload after ", when});
  endtask

  // ---------------------------------------------------- final programming
  task final_programming();
    bit [31:0] status;
    bit        saved[16][];
    int        state;
    env.run_session(1 << m, 1'b1, status);
    env.check_memory(m, state, status, 1'b1);
    env.check_fuse(1'b1);
    save_chains(saved);
    @(posedge env.vif.clk);
    reset_now(reset_cycles(6));
    if (one_cycle) first_access(2, "final block");
    check_reload("reload of the final block");
    expect_chains(saved, "reload of the final block");
    normal_session(m, "after the final block", state);
    expect_state(state, RES_PASS, "memory repaired from the fuses");
  endtask
endclass

// =============================================================================
// hb_test_fuse_verify.sv : short program pulses end with a verify error
// =============================================================================

class hb_test_fuse_verify extends hb_test_periphery;
  // FUSE_STATUS.PROG code of a verify error
  localparam int PROG_VERIFY = 3;

  function new(hb_env env);
    super.new(env);
  endfunction

  function bit short_pulse_error(string text);
    for (int k = 0; k + 6 <= text.len(); k++) if (text.substr(k, k + 5) == "lasted") return 1;
    return 0;
  endfunction

  task body();
    int        m = default_memory();
    int        row[];
    int        col[];
    int        state;
    int        short_pulse;
    int        waited = 0;
    bit [31:0] status;
    bit [31:0] data;
    bit        saved[16][];

    bring_up();
    pick_free_cells(m, 2, row, col);
    srams[m].stuck_at(AREA_MAIN, row[0], col[0], 1'b1);
    srams[m].stuck_at(AREA_MAIN, row[1], col[1], 1'b0);

    // ------------------------------------------------- pulses too short
    // PULSE_CYCLES 0 is taken as 1, and one cycle less than the array needs
    // is the longest pulse that still programs nothing.
    short_pulse = env.seed % 2 == 1 ? 0 : fuse.pulse_cycles - 1;
    env.fuse_timing = {16'(short_pulse), 16'h0010};

    // Behind a leaf a late answer would stretch the pulse until it programs,
    // so the answers are kept within the short pulse.
    if (fuse.latency != null) fuse.latency.cap = short_pulse == 0 ? 1 : short_pulse;
    env.write_reg(REG_IRQ_STATUS, 32'hF);
    env.start_session(1 << m, 1'b1);
    do begin
      env.cycles(16);
      waited += 16;
      env.read_reg(REG_STATUS, status);
    end while (!status[1] && waited < env.wait_limit);
    env.stop_on_hang(status[1] && !status[0], "session with short pulses ended");

    // Every pulse was short, so the array holds nothing.
    void'(env.sb.check(fuse.pulses > 0, "pulses issued with a short pulse width"));
    void'(env.sb.compare(fuse.errors.size(), fuse.pulses, "every pulse reported short"));
    foreach (fuse.errors[k])
      void'(env.sb.check(short_pulse_error(fuse.errors[k]), {"short pulse only: ", fuse.errors[k]}));
    fuse.errors.delete();
    for (int k = 0; k < env.build.fuse_bits / 32; k++)
      void'(env.sb.compare(fuse.word(k), 0, $sformatf("fuse word %0d after short pulses", k)));
    env.check_models("short pulses");

    void'(env.sb.check(status[2], "STATUS.ERROR after a verify error"));
    env.read_reg(REG_FUSE_STATUS, data);
    void'(env.sb.compare(data[2:0], PROG_VERIFY, "FUSE_STATUS.PROG after short pulses"));
    env.expect_reg(REG_IRQ_STATUS, IRQ_DONE | IRQ_ERROR, IRQ_DONE | IRQ_ERROR);
    env.check_memory(m, state, status & ~STATUS_ERROR, 1'b1);
    expect_state(state, RES_REPAIRED, "repair before the verify error");
    void'(env.sb.check(env.unfused_total() > 0, "entries left unfused by the verify error"));

    // ------------------------------------------------- full-length pulses
    // The uncommitted block left nothing behind, so the next programming
    // takes the same header and commits.
    env.fuse_timing = 32'h0040_0010;
    if (fuse.latency != null) fuse.latency.cap = 0;
    env.run_session(1 << m, 1'b1, status);
    env.check_memory(m, state, status, 1'b1);
    expect_state(state, RES_PASS, "rerun with the repair applied");
    env.check_fuse(1'b1);

    // reload
    save_chains(saved);
    env.reset(8, 1'b1);
    env.wait_ready();
    expect_chains(saved, "reload after the committed block");
  endtask
endclass

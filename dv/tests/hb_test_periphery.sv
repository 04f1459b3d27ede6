// =============================================================================
// hb_test_periphery.sv : timed accesses and session steps for periphery tests
// =============================================================================

virtual class hb_test_periphery extends hb_test_base;
  longint start_cycle;

  function new(hb_env env);
    super.new(env);
  endfunction

  // ------------------------------------------------------------ bus timing
  // Cycle c begins at the c-th rising edge. Returns one time unit after that
  // edge, where the driver changes the bus.
  task wait_cycle(longint c);
    while (env.vif.cycle < c) begin
      @(posedge env.vif.clk);
      #1;
    end
  endtask

  // One access with its setup phase in the current cycle. The access phase
  // is the next cycle.
  task access_now(bit write, bit [11:0] address, bit [31:0] data, output bit [31:0] read_data,
                  output bit error, input bit [3:0] strobe = 4'hF,
                  input bit [2:0] protection = 3'd2);
    bit completed;
    env.apb.setup(write, address, data, strobe);
    env.vif.pprot = protection;
    env.apb.finish(read_data, error, completed);
    void'(env.sb.check(completed, $sformatf("%s of 0x%03h completed", write ? "write" : "read",
                                            address)));
  endtask

  // One access whose access phase falls in cycle c.
  task access_at(longint c, bit write, bit [11:0] address, bit [31:0] data,
                 output bit [31:0] read_data, output bit error);
    void'(env.sb.check(env.vif.cycle < c, $sformatf("access at cycle %0d not yet passed", c)));
    wait_cycle(c - 1);
    access_now(write, address, data, read_data, error);
  endtask

  // ------------------------------------------------------------- sessions
  // Same steps as the environment's start, with START at a known cycle.
  task start_timed(int mask, bit [31:0] control);
    bit [31:0] unused;
    bit        error;
    for (int m = 0; m < env.build.memories; m++) begin
      srams[m].fails.delete();
      srams[m].reads    = 0;
      srams[m].writes   = 0;
      env.chain_before[m] = srams[m].shift_reg;
    end
    fuse.clear_log();
    env.free_header = env.build.fuse_blocks;
    for (int k = env.build.fuse_blocks - 1; k >= 0; k--) if (fuse.word(k) == 0) env.free_header = k;
    env.write_reg(REG_OPTIONS, 32'(env.options));
    env.write_reg(REG_MEM_MASK, 32'(mask));
    if (control & CTRL_FUSE_PROG) env.write_reg(REG_FUSE_TIMING, env.fuse_timing);
    env.write_reg(REG_CTRL, control);
    start_cycle = env.vif.cycle + 2;
    access_at(start_cycle, 1'b1, REG_CTRL, control | CTRL_START, unused, error);
    void'(env.sb.compare(error, 0, "PSLVERR of START"));
  endtask

  // Polls STATUS until DONE without touching IRQ_STATUS.
  task wait_idle(output bit [31:0] status);
    int waited = 0;
    status = 0;
    do begin
      env.cycles(8);
      waited += 8;
      env.read_reg(REG_STATUS, status);
    end while (!status[1] && waited < env.wait_limit);
    env.stop_on_hang(status[1] && !status[0], "session ended");
    env.check_models("session");
  endtask

  // Polls STATUS until PHASE is phase for memory (any memory when negative).
  // Returns the last STATUS read.
  task wait_phase(int phase, int memory, output bit [31:0] status, output bit found);
    int waited = 0;
    found = 0;
    forever begin
      env.read_reg(REG_STATUS, status);
      if (status[6:4] == 3'(phase) && (memory < 0 || status[11:8] == 4'(memory))) begin
        found = 1;
        return;
      end
      if (!status[0] && status[1]) return;
      if (++waited > env.wait_limit / 4) return;
    end
  endtask

  // ------------------------------------------------------- reset, reload
  longint release_cycle;
  longint reload_length = -1;
  longint ready_rise = -1;
  bit     watching;

  // Cycle in which the ready port rises, one time unit after the edge
  task watch_ready();
    bit previous = 1'b0;
    forever begin
      @(posedge env.vif.clk);
      #1;
      if (env.vif.ready === 1'b1 && !previous) ready_rise = env.vif.cycle;
      previous = env.vif.ready === 1'b1;
    end
  endtask

  // Holds rst_n low for length cycles with PREADY checked low in each from
  // the second on (the first cycle only where first_cycle is set). On
  // return the current cycle is the first one after reset.
  task start_watch();
    if (watching) return;
    watching = 1;
    fork
      watch_ready();
    join_none
  endtask

  task reset_now(int length, bit randomize_chain = 1'b1, bit first_cycle = 1'b0);
    start_watch();
    // With first_cycle set, a setup phase on the bus moves to its access
    // phase in the first reset cycle and must not complete.
    #1 env.vif.rst_n = 1'b0;
    if (first_cycle && env.vif.psel === 1'b1) env.vif.penable = 1'b1;
    else env.apb.idle();
    if (randomize_chain) for (int m = 0; m < env.build.memories; m++) srams[m].randomize_chain();
    for (int k = 0; k < length; k++) begin
      @(negedge env.vif.clk);
      if (k > 0 || first_cycle)
        void'(env.sb.check(env.vif.pready === 1'b0, $sformatf("PREADY low in reset cycle %0d", k)));
      @(posedge env.vif.clk);
      if (k == 0) #1 env.apb.idle();
    end
    #1 env.vif.rst_n = 1'b1;
    release_cycle = env.vif.cycle;
  endtask

  task power_up_one_cycle();
    start_watch();
    release_power_up();
    release_cycle = env.vif.cycle;
  endtask

  // Register values after a reset and its reload
  task expect_reset_values();
    bit [31:0] march_c[6] = '{32'h0012, 32'h00C4, 32'h0064, 32'h00C5, 32'h0065, 32'h0002};
    env.expect_reg(REG_CTRL, 32'h0);
    env.expect_reg(REG_MEM_MASK, (32'h1 << env.build.memories) - 1);
    env.expect_reg(REG_OPTIONS, 32'h0);
    env.expect_reg(REG_STATUS, STATUS_READY);
    env.expect_reg(REG_IRQ_ENABLE, 32'h0);
    env.expect_reg(REG_FUSE_TIMING, 32'h0040_0010);
    env.expect_reg(REG_LATENCY, 32'h0);
    env.expect_reg(REG_STALLS, 32'h0);
    env.expect_reg(REG_FAILS, 32'h0);
    for (int e = 0; e < 16; e++) env.expect_reg(REG_MCODE + 12'(4 * e), e < 6 ? march_c[e] : 32'h0);
    for (int k = 0; k < env.build.memories; k++) env.expect_reg(REG_RESULT + 12'(4 * k), 32'h0);
  endtask

  // ----------------------------------------------- first cycle after reset
  // One access with its setup phase in the first cycle after reset, of the
  // kind chosen by pass.
  task first_access(int pass, string when);
    bit [31:0] data;
    bit        error;
    case (pass % 3)
      0: begin
        access_now(1'b0, REG_STATUS, 32'h0, data, error);
        void'(env.sb.compare(error, 0, {when, ": PSLVERR of the first read"}));
        void'(env.sb.compare(data, 32'h0, {when, ": STATUS in the first cycle after reset"}));
        env.expect_reg(REG_MCODE, 32'h0012);
      end
      1: begin
        access_now(1'b1, REG_OPTIONS, 32'h5, data, error);
        void'(env.sb.compare(error, 0, {when, ": PSLVERR of the first write"}));
        env.expect_reg(REG_OPTIONS, 32'h5);
        env.write_reg(REG_OPTIONS, 32'h0);
      end
      default: begin
        access_now(1'b1, REG_CTRL, CTRL_START, data, error);
        void'(env.sb.compare(error, 0, {when, ": PSLVERR of the first START"}));
        env.expect_reg(REG_IRQ_STATUS, IRQ_REFUSED);
        env.read_reg(REG_STATUS, data);
        void'(env.sb.compare(data[1:0], 2'b00, {when, ": no session after START at reset end"}));
      end
    endcase
  endtask

  // START during the reload is refused and leaves the reload untouched.
  task start_in_reload(string when);
    bit [31:0] data;
    env.write_reg(REG_IRQ_STATUS, IRQ_REFUSED);
    env.write_reg(REG_CTRL, CTRL_START);
    env.expect_reg(REG_IRQ_STATUS, IRQ_REFUSED, IRQ_REFUSED | IRQ_READY);
    env.read_reg(REG_STATUS, data);
    void'(env.sb.compare(data[1:0], 2'b00, {when, ": no session after START in the reload"}));
    void'(env.sb.check(env.vif.ready === 1'b0, {when, ": START landed in the reload"}));
  endtask

  // Waits for ready and checks that the reload took the same cycles after
  // every reset of the test, and that the repair was applied.
  task wait_reload(string when);
    int waited = 0;
    while (env.vif.ready !== 1'b1 && waited < env.wait_limit) begin
      @(posedge env.vif.clk);
      #1;
      waited++;
    end
    env.stop_on_hang(env.vif.ready === 1'b1, {"ready after reset, ", when});
    env.cycles(1);
    #1;
    void'(env.sb.check(ready_rise > release_cycle, {"ready rose after reset, ", when}));
    if (reload_length < 0) reload_length = ready_rise - release_cycle;
    else
      void'(env.sb.compare(ready_rise - release_cycle, reload_length, {"reload cycles, ", when}));
    for (int m = 0; m < env.build.memories; m++)
      void'(env.sb.check(env.same_bits(srams[m].shift_reg, srams[m].active_reg),
                         $sformatf("%s: memory %0d repair applied after reload", when, m)));
    env.mark_fused();
    env.check_models(when);
  endtask

  // Chain image of the committed fuse blocks
  function void fused_image(output bit image[16][]);
    int headers;
    int blocks;
    env.decode_fuses(image, headers, blocks);
  endfunction

  // Back-to-back STATUS reads until PHASE is phase for memory (any memory
  // when negative), then at once a CTRL write of control with ABORT.
  // With a delay, STATUS is read again after it and the ABORT is sent only
  // if the phase still holds. The setup cycles of the first and the last
  // read that showed the phase and the access cycle of the ABORT are kept.
  longint phase_seen;
  longint phase_held;
  longint abort_access;

  task poll_abort(int phase, int memory, bit [31:0] control, output bit found,
                  output bit [31:0] status, input int delay = 0);
    bit [31:0] unused;
    bit        error;
    found = 0;
    phase_seen   = -1;
    phase_held   = -1;
    abort_access = -1;
    for (int k = 0; k < env.wait_limit / 2; k++) begin
      longint setup = env.vif.cycle;
      access_now(1'b0, REG_STATUS, 32'h0, status, error);
      if (status[6:4] == 3'(phase) && (memory < 0 || status[11:8] == 4'(memory))) begin
        phase_seen = setup;
        phase_held = setup;
        if (delay > 0) begin
          env.cycles(delay);
          #1;
          phase_held = env.vif.cycle;
          access_now(1'b0, REG_STATUS, 32'h0, status, error);
          if (status[6:4] != 3'(phase) || (memory >= 0 && status[11:8] != 4'(memory))) return;
        end
        abort_access = env.vif.cycle + 1;
        access_now(1'b1, REG_CTRL, control | CTRL_ABORT, unused, error);
        void'(env.sb.compare(error, 0, "PSLVERR of ABORT"));
        access_now(1'b0, REG_STATUS, 32'h0, unused, error);
        env.sb.note($sformatf("ABORT after STATUS 0x%03h, STATUS 0x%03h after it", status, unused));
        found = 1;
        return;
      end
      if (status[1] && !status[0]) return;
    end
  endtask

  // ---------------------------------------------------------------- checks
  task expect_chains(bit want[16][], string when);
    for (int k = 0; k < env.build.memories; k++) begin
      void'(env.sb.check(env.same_bits(srams[k].shift_reg, want[k]),
                         $sformatf("%s: memory %0d chain %s, expected %s", when, k,
                                   srams[k].chain_text(srams[k].shift_reg),
                                   srams[k].chain_text(want[k]))));
      void'(env.sb.check(env.same_bits(srams[k].active_reg, srams[k].shift_reg),
                         $sformatf("%s: memory %0d active repair equals the chain", when, k)));
    end
  endtask

  task expect_result(int m, int state, string when);
    bit [31:0] result;
    env.read_reg(REG_RESULT + 12'(4 * m), result);
    void'(env.sb.compare(result[2:0], state, $sformatf("%s: RESULT[%0d].STATE", when, m)));
  endtask

  function void save_chains(output bit saved[16][]);
    for (int k = 0; k < env.build.memories; k++) saved[k] = srams[k].shift_reg;
  endfunction

  // Runs a session of memory m alone, checks it against the model and, when
  // it repaired, checks that a rerun passes.
  task normal_session(int m, string when, output int state);
    bit [31:0] status;
    int        rerun;
    env.run_session(1 << m, 1'b0, status);
    env.check_memory(m, state, status);
    sb_note($sformatf("%s: memory %0d model state %0d", when, m, state));
    if (state == RES_REPAIRED) begin
      env.run_session(1 << m, 1'b0, status);
      env.check_memory(m, rerun, status);
      void'(env.sb.compare(rerun, RES_PASS, $sformatf("%s: rerun of memory %0d", when, m)));
    end
  endtask

  function void sb_note(string text);
    env.sb.note(text);
  endfunction

  // Committed block of random entries in several memories, then a reload,
  // so every chain starts with content that a misaligned ring would show.
  task load_base(output bit image[16][], input int skip, input int length = 8);
    int headers;
    int blocks;
    empty_image(image);
    for (int k = 0; k < env.build.memories; k++) begin
      int rows = env.build.sr_m[k] > 1 ? 1 : env.build.sr_m[k];
      int cols = env.build.sc_m[k] > 1 ? 1 : env.build.sc_m[k];
      if (k == skip) continue;
      random_segment(k, 0, rows, 0, cols, image[k]);
    end
    fuse.erase();
    void'(env.preload_block(0, 32 * env.build.fuse_blocks, image, 1'b1));
    env.reset(length, 1'b1);
    env.wait_ready();
    env.decode_fuses(image, headers, blocks);
    expect_chains(image, "base reload");
  endtask
endclass

// =============================================================================
// hb_scr_tests_reset.svh : engine reset in each phase and repair abort
// =============================================================================

// Common steps: traffic on every other memory stays saturated through the
// reset, and an access is taken in the first cycle after it.
virtual class hb_scr_reset_test extends hb_scr_test;
  int m = 0;
  int row = 180;
  int mux = 6;
  int bit_index = 13;

  // one-cycle resets at points drawn from the test's random stream
  bit short_reset;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function int reset_point(int span);
    return short_reset ? rng().below(span) : env.seed % span;
  endfunction

  task reset_under_traffic(bit drain = 1);
    int other = m == 1 ? 2 : 1;
    env.agents[other].busy = 100;
    env.log_poll = 0;
    if (drain) env.drain_log();
    env.sb.compare_logs();
    env.sb.expected.delete();
    env.sb.observed.delete();
    env.sb.allowed.delete();
    if (short_reset) reset_pulse(other);
    else begin
      reset_engine(3 + env.seed % 4);
      @(env.sampled);
      void'(env.sb.check(env.agents[other].last_take == env.cycle,
                         "no functional access taken in the first cycle after reset"));
    end
    env.agents[other].busy = 30;
    env.log_poll = 1;
    env.cycles(4);
  endtask

  // rst_n low for exactly one cycle. The cycle after it holds the setup
  // phase of an ID read and a functional access of the saturated memory.
  task reset_pulse(int other);
    bit [31:0] id;
    bit        ready;
    longint    first;
    env.log_lock.get();
    env.apb.lock.get();
    @(posedge env.vif.clk);
    #1 env.vif.rst_n = 1'b0;
    @(posedge env.vif.clk);
    #1;
    env.vif.rst_n   = 1'b1;
    first           = env.vif.cycle;
    env.vif.psel    = 1'b1;
    env.vif.penable = 1'b0;
    env.vif.pwrite  = 1'b0;
    env.vif.paddr   = SCR_REG_ID;
    env.vif.pprot   = 3'd2;
    @(posedge env.vif.clk);
    #1 env.vif.penable = 1'b1;
    @(negedge env.vif.clk);
    ready = env.vif.pready === 1'b1;
    id    = env.vif.prdata;
    @(posedge env.vif.clk);
    #1 env.apb.idle();
    env.apb.lock.put();
    env.log_lock.put();
    env.alloc.repair_enable = 0;
    env.alloc.history.delete();
    for (int k = 0; k < env.group.memories; k++)
      for (int e = 0; e < 8; e++) begin
        env.alloc.bad_row[k][e] = 0;
        env.alloc.bad_col[k][e] = 0;
      end
    $display("%s: one-cycle engine reset in cycle %0d", env.test, first - 1);
    void'(env.sb.check(ready && id == SCR_ID_VALUE, $sformatf(
                       "ID read with its setup phase in the first cycle after reset: PREADY %0d, %h",
                       ready, id)));
    void'(env.sb.check(env.agents[other].took(first), $sformatf(
                       "no functional access taken in cycle %0d, the first after reset", first)));
  endtask

  // After the reset the repair is not in place and the ring is reloaded, as a
  // controller reload would. The cell is then found and repaired again. Its
  // word stays out of the random traffic throughout, because a write of the
  // stuck value would hide it.
  task repair_again();
    check_chain_active();
    for (int k = 0; k < env.group.memories; k++) srams[k].load_chain(env.alloc.segment[k]);
    find_hard(m, row, mux, bit_index);
    void'(env.alloc.hard_cell(m, row, mux, bit_index));
    take_model_logs();
    wait_outcome(1, 400000);
  endtask

  function void check_chain_active();
    bit active[];
    string text = "";
    srams[m].get_chain(1'b1, active);
    foreach (active[k]) if (active[k] != env.alloc.segment[m][k]) text = "differs";
    void'(env.sb.check(text == "", "active repair changed by the engine reset"));
  endfunction

  task start_repair();
    env.hard_cell(m, row, mux, bit_index);
    protect(m, row, mux);
    env.agents[m].busy = 20;
    find_hard(m, row, mux, bit_index);
  endtask
endclass

// -------------------------------------------------------------- reset_fix
class hb_scr_reset_fix extends hb_scr_reset_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    bit seen;
    m = 2;
    row = 90;
    mux = 1;
    env.soft_flip(m, row, mux, 7);
    protect(m, row, mux);
    env.configure(1'b1, 1'b0, 0, 64, only(m));
    wait_engine(m, 1'b0, row, mux, 1'b0, 40000, seen);
    env.cycles(reset_point(12));
    reset_under_traffic();
    env.sb.allow_log(soft_entry(m, row, mux, 7));
    env.exact_contents = 1;
    one_pass(only(m));
    env.check_counters(-1, 0, 0, 0, -1);
  endtask
endclass

// ------------------------------------------------------------- reset_test
class hb_scr_reset_test_phase extends hb_scr_reset_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    bit seen;
    start_repair();
    wait_spare_access(m, 100000, seen);
    env.cycles(reset_point(20));
    reset_under_traffic();
    repair_again();
  endtask
endclass

// ------------------------------------------------------------- reset_copy
class hb_scr_reset_copy extends hb_scr_reset_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    bit seen;
    env.agents[m].row_low  = row;
    env.agents[m].row_high = row;
    start_repair();
    env.agents[m].busy = 40;
    wait_write_rotation(m, 100000, seen);
    env.cycles(reset_point(8));
    reset_under_traffic();
    env.agents[m].busy = 20;
    repair_again();
    env.exact_contents = 1;
  endtask
endclass

// --------------------------------------------------------- reset_rotation
class hb_scr_reset_rotation extends hb_scr_reset_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    longint shifts = env.shifts;
    start_repair();
    for (int k = 0; k < 100000 && env.shifts == shifts; k++) @(env.sampled);
    env.cycles(reset_point(100));
    void'(env.sb.check(env.vif.chain_request === 1'b1, "capture rotation already over"));
    reset_under_traffic();
    repair_again();
  endtask
endclass

// ----------------------------------------------------------- reset_window
// A reset while ready is held for the update. With or without the strobe,
// the line keeps every functional write.
class hb_scr_reset_window extends hb_scr_reset_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    bit     seen;
    bit     saved[];
    longint shifts;
    int     ring = env.group.chain_bits() + 1;
    env.agents[m].row_low  = row;
    env.agents[m].row_high = row;
    start_repair();
    saved = env.alloc.segment[m];
    void'(env.alloc.hard_cell(m, row, mux, bit_index));
    env.alloc.logs.delete();
    env.agents[m].busy = 30;
    wait_write_rotation(m, 100000, seen);
    shifts = env.shifts;
    for (int k = 0; k < 400000; k++) begin
      @(env.sampled);
      if (env.shifts - shifts >= ring - 1 && env.vif.fn_ready[m] !== 1'b1) break;
    end
    // odd seeds reset before the strobe, even seeds after it
    if (short_reset) env.cycles(env.seed % 2 ? 0 : 8 + rng().below(12));
    else env.cycles(env.seed % 2 ? 0 : 12);
    reset_under_traffic(1'b0);
    if (env.update_cycles.size() == 0) env.alloc.segment[m] = saved;
    $display("reset_window: reset %s the update strobe",
             env.update_cycles.size() > 0 ? "after" : "before");
    check_chain_active();
    for (int k = 0; k < env.group.memories; k++) srams[k].load_chain(env.alloc.segment[k]);
    env.agents[m].busy = 0;
    env.cycles(8);
    for (int s = 0; s < env.group.cm[m]; s++) env.agents[m].push_read(row, s);
    env.cycles(40);
  endtask
endclass

// ---------------------------------------------------------- abort_restore
// Repair turned off after the write rotation started: the rotation ends, the
// captured segment is written back, and no update is pulsed.
class hb_scr_abort_restore extends hb_scr_reset_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    bit     seen;
    longint updates;
    start_repair();
    void'(env.alloc.hard_cell(m, row, mux, bit_index, 1'b0));
    updates = env.update_cycles.size();
    wait_write_rotation(m, 100000, seen);
    env.cycles(env.seed % 40);
    env.set_ctrl(1'b0, 1'b0);
    env.sb.expect_log(scr_log(LOG_ABORT, m, row, 0, WHY_REPAIR_OFF));
    wait_outcome(1, 100000);
    void'(env.sb.check(env.update_cycles.size() == updates, "update pulsed after the abort"));
    env.expect_reg(SCR_REG_REPAIR_RESULT, RESULT_ABORTED, 32'hF, "REPAIR_RESULT after abort");
    env.expect_reg(SCR_REG_STATUS, 0, 32'h0000_0006, "STATUS after abort");
  endtask
endclass

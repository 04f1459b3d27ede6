// =============================================================================
// hb_scr_tests_extra.svh : registers, aborts and waiting requests
// =============================================================================

// -------------------------------------------------------------- registers
class hb_scr_registers extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task expect_unmapped(bit [11:0] address);
    bit [31:0] value;
    bit        error;
    env.apb.transfer(1'b0, address, 32'h0, value, error);
    void'(env.sb.check(error && value == 0,
                       $sformatf("read of unmapped %h: PSLVERR %0d, data %h", address, error,
                                 value)));
    env.apb.transfer(1'b1, address, 32'hFFFF_FFFF, value, error);
    void'(env.sb.check(error, $sformatf("write of unmapped %h without PSLVERR", address)));
  endtask

  // An APB setup phase in the first cycle after an engine reset.
  task access_after_reset();
    int waited = 0;
    env.apb.lock.get();
    @(posedge env.vif.clk);
    #1 env.vif.rst_n = 1'b0;
    repeat (3) @(posedge env.vif.clk);
    #1;
    env.vif.rst_n   = 1'b1;
    env.vif.psel    = 1'b1;
    env.vif.pwrite  = 1'b0;
    env.vif.paddr   = SCR_REG_ID;
    @(posedge env.vif.clk);
    #1 env.vif.penable = 1'b1;
    forever begin
      @(negedge env.vif.clk);
      if (env.vif.pready === 1'b1 || ++waited > 16) break;
    end
    void'(env.sb.check(env.vif.pready === 1'b1 && env.vif.prdata == SCR_ID_VALUE,
                       "ID read in the first cycle after reset"));
    @(posedge env.vif.clk);
    #1 env.apb.idle();
    env.apb.lock.put();
  endtask

  task body();
    bit [31:0] all = (32'h1 << env.group.memories) - 1;

    // reset values
    env.expect_reg(SCR_REG_ID, SCR_ID_VALUE, '1, "ID");
    env.expect_reg(SCR_REG_CTRL, 0, 32'hF, "CTRL");
    env.expect_reg(SCR_REG_STATUS, 32'h8, 32'h0000_FF7F, "STATUS (grant tied high)");
    env.expect_reg(SCR_REG_RATE, 0, 32'hFFFF, "RATE");
    env.expect_reg(SCR_REG_STEAL, 64, 32'hFFFF, "STEAL");
    env.expect_reg(SCR_REG_MEM_ENABLE, all, 32'hFFFF, "MEM_ENABLE");
    env.expect_reg(SCR_REG_IRQ_STATUS, 0, 32'hFF, "IRQ_STATUS");
    env.expect_reg(SCR_REG_IRQ_ENABLE, 0, 32'hFF, "IRQ_ENABLE");
    env.expect_reg(SCR_REG_LOG_COUNT, 0, 32'hFF, "LOG_COUNT");
    env.expect_reg(SCR_REG_LOG_DATA, 0, '1, "LOG_DATA");
    env.expect_reg(SCR_REG_REPAIR_REQ, 0, 32'h8000_0000, "REPAIR_REQ");
    env.expect_reg(SCR_REG_REPAIR_RESULT, 0, 32'hF, "REPAIR_RESULT");
    for (bit [11:0] address = SCR_REG_SOFT_COUNT; address <= SCR_REG_PASS_COUNT; address += 4)
      env.expect_reg(address, 0, 32'hFFFF, $sformatf("counter %h", address));
    for (int m = 0; m < env.group.memories; m++)
      env.expect_reg(SCR_REG_BAD_SPARES + 12'(4 * m), 0, '1, $sformatf("BAD_SPARES %0d", m));

    // read and write
    env.write_reg(SCR_REG_RATE, 32'h1234_5678);
    env.expect_reg(SCR_REG_RATE, 32'h5678, 32'hFFFF, "RATE written");
    env.write_reg(SCR_REG_STEAL, 32'h0000_0009);
    env.expect_reg(SCR_REG_STEAL, 9, 32'hFFFF, "STEAL written");
    env.write_reg(SCR_REG_MEM_ENABLE, 32'h5);
    env.expect_reg(SCR_REG_MEM_ENABLE, 5, all, "MEM_ENABLE written");
    env.write_reg(SCR_REG_IRQ_ENABLE, 32'hA5);
    env.expect_reg(SCR_REG_IRQ_ENABLE, 32'hA5, 32'hFF, "IRQ_ENABLE written");
    env.write_reg(SCR_REG_CTRL, 32'h8);
    env.expect_reg(SCR_REG_CTRL, 0, 32'hF, "CTRL.CLEAR reads 0");

    // read-only registers ignore writes
    env.write_reg(SCR_REG_ID, 0);
    env.expect_reg(SCR_REG_ID, SCR_ID_VALUE, '1, "ID after a write");
    env.write_reg(SCR_REG_PASS_COUNT, 32'h77);
    env.expect_reg(SCR_REG_PASS_COUNT, 0, 32'hFFFF, "PASS_COUNT after a write");

    // unmapped offsets
    expect_unmapped(12'h058);
    expect_unmapped(12'h07C);
    expect_unmapped(12'hFFC);
    if (env.group.memories < 16) expect_unmapped(SCR_REG_BAD_SPARES + 12'(4 * env.group.memories));

    // engine reset returns every register to its reset value
    access_after_reset();
    env.expect_reg(SCR_REG_RATE, 0, 32'hFFFF, "RATE after reset");
    env.expect_reg(SCR_REG_STEAL, 64, 32'hFFFF, "STEAL after reset");
    env.expect_reg(SCR_REG_IRQ_ENABLE, 0, 32'hFF, "IRQ_ENABLE after reset");
    env.expect_reg(SCR_REG_MEM_ENABLE, all, 32'hFFFF, "MEM_ENABLE after reset");
  endtask
endclass

// ------------------------------------------------------------ copy_uncorr
// Another word of the copied row is uncorrectable: the copy logs it, the
// repair aborts, the ring is restored and no update is made.
class hb_scr_copy_uncorr extends hb_scr_model_row;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    longint updates = env.update_cycles.size();
    int     other = (mux + 2) % env.group.cm[m];
    env.hard_cell(m, row, mux, bit_index);
    protect(m, row, mux);
    protect(m, row, other);
    find_hard(m, row, mux, bit_index);
    void'(env.alloc.hard_cell(m, row, mux, bit_index, 1'b0));
    env.soft_flip(m, row, other, 1);
    env.soft_flip(m, row, other, 30);
    env.agents[m].poison[env.agents[m].word_of(row, other)] = 1;
    env.sb.expect_log(uncorr_entry(m, row, other, 2));
    env.sb.expect_log(scr_log(LOG_ABORT, m, row, 0, WHY_COPY_UNCORR));
    wait_outcome(1, 400000);
    void'(env.sb.check(env.update_cycles.size() == updates, "update pulsed after the abort"));
    env.expect_reg(SCR_REG_REPAIR_RESULT, RESULT_ABORTED, 32'hF, "REPAIR_RESULT");
    env.check_counters(0, -1, 1, 0, -1);
  endtask
endclass

// ------------------------------------------------------------ abort_early
// Repair turned off during the spare test: no rotation to undo.
class hb_scr_abort_early extends hb_scr_model_row;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    bit     seen;
    longint updates = env.update_cycles.size();
    env.hard_cell(m, row, mux, bit_index);
    protect(m, row, mux);
    find_hard(m, row, mux, bit_index);
    void'(env.alloc.hard_cell(m, row, mux, bit_index, 1'b0));
    wait_spare_access(m, 100000, seen);
    env.set_ctrl(1'b0, 1'b0);
    env.sb.expect_log(scr_log(LOG_ABORT, m, row, 0, WHY_REPAIR_OFF));
    wait_outcome(1, 100000);
    void'(env.sb.check(env.update_cycles.size() == updates, "update pulsed after the abort"));
    env.expect_reg(SCR_REG_STATUS, 0, 32'h0000_0F06, "STATUS after abort");
  endtask
endclass

// ---------------------------------------------------------------- sw_wait
// A software request made while a hard-cell repair runs waits for it and
// runs next.
class hb_scr_sw_wait extends hb_scr_model_row;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    bit        seen;
    bit [31:0] value;
    int        first = -1;
    int        second = -1;
    start_repair();
    wait_spare_access(m, 100000, seen);
    env.write_reg(SCR_REG_REPAIR_REQ, {1'b1, 5'h0, 10'd300, 11'h0, 1'b0, 4'(m)});
    env.read_reg(SCR_REG_REPAIR_REQ, value);
    void'(env.sb.check(value[31], "REPAIR_REQ.GO reads 0 while the request waits"));
    env.alloc.software_request(m, 1'b0, 300);
    take_model_logs();
    wait_outcome(2, 400000);
    foreach (env.sb.observed[k]) begin
      scr_log_t entry = scr_log_unpack(env.sb.observed[k]);
      if (entry.kind != LOG_REPAIR) continue;
      if (entry.row == row) first = k;
      if (entry.row == 300) second = k;
    end
    void'(env.sb.check(first >= 0 && second > first, "software repair did not run second"));
    env.check_counters(0, -1, 0, 2, -1);
  endtask
endclass

// --------------------------------------------------------------- fix_drop
// Corrected words in a run of consecutive addresses fill both fix slots.
// Dropped words are counted and found on the next pass.
class hb_scr_fix_drop extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int        m = 2;
    int        flips = 12;
    bit        done;
    bit [31:0] drops;
    bit [31:0] soft_count;
    for (int k = 0; k < flips; k++) begin
      int word = 40 + k;
      int row = word / env.group.cm[m];
      int mux = word % env.group.cm[m];
      env.soft_flip(m, row, mux, k % env.group.width[m]);
      env.sb.expect_log(soft_entry(m, row, mux, k % env.group.width[m]));
    end
    env.exact_contents = 1;
    env.configure(1'b1, 1'b0, 0, 64, only(m));
    env.wait_passes(1, 40000, done);
    env.read_reg(SCR_REG_FIX_DROPS, drops);
    env.read_reg(SCR_REG_SOFT_COUNT, soft_count);
    $display("fix_drop: first pass, %0d soft and %0d dropped of %0d", soft_count[15:0],
             drops[15:0], flips);
    void'(env.sb.check(soft_count[15:0] + drops[15:0] == flips && drops[15:0] > 0,
                       $sformatf("first pass: %0d soft and %0d dropped of %0d",
                                 soft_count[15:0], drops[15:0], flips)));
    // every pass fixes at least the two words that take the slots
    env.wait_passes(flips / 2 + 2, 100000, done);
    env.set_ctrl(1'b0, 1'b0);
    env.cycles(40);
    env.check_counters(flips, 0, 0, 0, 0);
  endtask
endclass

// ------------------------------------------------------------- event_hard
// A hard cell reported by an event is repaired like one found by the walk.
class hb_scr_event_hard extends hb_scr_model_row;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    bit seen;
    env.exact_contents = 1;
    env.hard_cell(m, row, mux, bit_index);
    protect(m, row, mux);
    env.configure(1'b1, 1'b1, 0, 64, only(1));
    env.send_event(m, row, mux);
    wait_entry(hard_entry(m, row, mux, bit_index, 1'b1), 40000, seen);
    env.sb.expect_log(hard_entry(m, row, mux, bit_index, 1'b1));
    void'(env.alloc.hard_cell(m, row, mux, bit_index));
    take_model_logs();
    finish_repair();
    env.set_ctrl(1'b0, 1'b1);
  endtask
endclass

// ------------------------------------------------------------- check_fail
// A coupling fault in spare row 0 escapes the spare test, because the
// aggressor's word is tested after the victim's. The copy then writes the
// aggressor after the victim, so the check read of the target word finds a
// corrected error.
class hb_scr_check_fail extends hb_scr_model_row;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    bit        seen;
    int        victim = env.group.column_of(m, mux, 5);
    int        aggressor = env.group.column_of(m, mux + 1, 7);
    bit [31:0] result;
    srams[m].coupling(AREA_SPARE_ROW, 0, victim, AREA_SPARE_ROW, 0, aggressor, TRIGGER_ANY, 1'b0,
                      1'b0);
    env.hard_cell(m, row, mux, bit_index);
    protect(m, row, mux);
    find_hard(m, row, mux, bit_index);
    void'(env.alloc.hard_cell(m, row, mux, bit_index));
    take_model_logs();
    void'(env.sb.check(env.alloc.last.kind == KIND_ROW && env.alloc.last.entry == 0,
                       "model did not choose spare row 0"));
    env.sb.expect_log(scr_log(LOG_CHECK_FAIL, m, row, mux, CLS_CORRECTED));
    wait_outcome(1, 400000);
    env.read_reg(SCR_REG_REPAIR_RESULT, result);
    void'(env.sb.check(result[31] && result[3:0] == RESULT_REPAIRED,
                       $sformatf("REPAIR_RESULT %h after a failed check read", result)));
  endtask
endclass

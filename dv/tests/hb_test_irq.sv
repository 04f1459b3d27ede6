// =============================================================================
// hb_test_irq.sv : interrupt status, enable, clear and the irq output
// =============================================================================

class hb_test_irq extends hb_test_periphery;
  function new(hb_env env);
    super.new(env);
  endfunction

  // irq against IRQ_STATUS AND IRQ_ENABLE, read back after it settles
  task check_irq(string when);
    bit [31:0] status;
    bit [31:0] enable;
    env.cycles(2);
    env.read_reg(REG_IRQ_STATUS, status);
    env.read_reg(REG_IRQ_ENABLE, enable);
    void'(env.sb.compare(env.vif.irq, (status & enable & 32'hF) != 0, $sformatf(
                         "irq with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h, %s", status, enable,
                         when)));
  endtask

  // irq must stay low through a session whose events are all masked.
  task wait_idle_quiet(bit [31:0] enable, output bit [31:0] status);
    int waited = 0;
    bit raised = 0;
    status = 0;
    do begin
      env.cycles(4);
      waited += 4;
      if (env.vif.irq === 1'b1) raised = 1;
      env.read_reg(REG_STATUS, status);
    end while (!status[1] && waited < env.wait_limit);
    env.stop_on_hang(status[1], "session ended");
    void'(env.sb.check(!raised,
                       $sformatf("irq low during a session with IRQ_ENABLE 0x%0h", enable)));
  endtask

  // Waits for irq to rise while the session runs. Returns the STATUS read
  // after it.
  task wait_irq(string what, output bit [31:0] status);
    int waited = 0;
    while (env.vif.irq !== 1'b1 && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
    end
    env.stop_on_hang(env.vif.irq === 1'b1, {"irq raised by ", what});
    env.read_reg(REG_STATUS, status);
  endtask

  task body();
    int        m = default_memory();
    int        bad = env.build.is_large ? 13 : 2;
    int        row[];
    int        col[];
    int        state;
    bit [31:0] status;
    bit [31:0] data;
    bit        found;

    @(posedge env.vif.clk);
    reset_now(8);
    wait_reload("first reload");
    env.expect_reg(REG_IRQ_STATUS, IRQ_READY);
    env.expect_reg(REG_IRQ_ENABLE, 32'h0);
    void'(env.sb.check(env.vif.irq === 1'b0, "irq low after reset with every enable clear"));

    // ------------------------------------------------ faults for events
    pick_free_cells(m, 2, row, col);
    srams[m].stuck_at(AREA_MAIN, row[0], col[0], 1'b1);
    srams[m].stuck_at(AREA_MAIN, row[1], col[1], 1'b0);
    // more pivots than spares on distinct lines make memory bad unrepairable
    pick_free_cells(bad, env.build.spare_rows + env.build.spare_cols + 1, row, col);
    foreach (row[k]) srams[bad].stuck_at(AREA_MAIN, row[k], col[k], 1'b1);

    // ------------------------------------------ READY alone, every mask
    for (int enable = 0; enable < 16; enable++) begin
      env.write_reg(REG_IRQ_ENABLE, 32'(enable));
      check_irq($sformatf("READY set, enable 0x%0h", enable));
    end

    // --------------------------------------- masked events still set
    env.write_reg(REG_IRQ_ENABLE, 32'h0);
    env.write_reg(REG_IRQ_STATUS, 32'hF);
    env.expect_reg(REG_IRQ_STATUS, 32'h0);
    start_timed(1 << bad, 32'h0);
    env.write_reg(REG_CTRL, CTRL_START);
    env.expect_reg(REG_IRQ_STATUS, IRQ_REFUSED);
    wait_idle_quiet(32'h0, status);
    env.check_memory(bad, state, status);
    expect_state(state, RES_UNREPAIRABLE, "memory with more pivots than spares");
    env.expect_reg(REG_IRQ_STATUS, IRQ_DONE | IRQ_ERROR | IRQ_REFUSED);
    check_irq("three bits set, every enable clear");

    // ---------------------------------------- every mask, three bits set
    for (int enable = 0; enable < 16; enable++) begin
      env.write_reg(REG_IRQ_ENABLE, 32'(enable));
      check_irq($sformatf("DONE, ERROR and REFUSED set, enable 0x%0h", enable));
    end

    // ------------------------------------------- clear one bit at a time
    env.write_reg(REG_IRQ_ENABLE, 32'hF);
    env.write_reg(REG_IRQ_STATUS, IRQ_ERROR);
    env.expect_reg(REG_IRQ_STATUS, IRQ_DONE | IRQ_REFUSED);
    check_irq("ERROR cleared");
    env.write_reg(REG_IRQ_STATUS, IRQ_DONE);
    env.expect_reg(REG_IRQ_STATUS, IRQ_REFUSED);
    check_irq("DONE cleared");
    env.write_reg(REG_IRQ_STATUS, IRQ_REFUSED);
    env.expect_reg(REG_IRQ_STATUS, 32'h0);
    check_irq("every bit cleared");
    void'(env.sb.check(env.vif.irq === 1'b0, "irq low with IRQ_STATUS clear"));

    // ------------------------------------------- DONE raises irq alone
    env.write_reg(REG_IRQ_ENABLE, IRQ_DONE);
    start_timed(1 << m, 32'h0);
    wait_irq("DONE", status);
    void'(env.sb.check(status[1], "STATUS.DONE when the DONE irq rose"));
    env.check_memory(m, state, status);
    expect_state(state, RES_REPAIRED, "repair with the DONE irq");
    env.expect_reg(REG_IRQ_STATUS, IRQ_DONE);
    check_irq("after DONE");
    env.write_reg(REG_IRQ_STATUS, IRQ_DONE);
    check_irq("DONE cleared");
    void'(env.sb.check(env.vif.irq === 1'b0, "irq low after DONE cleared"));

    // ----------------------------------- ERROR raises irq, DONE masked
    // An unrepairable memory, then an aborted session, each set ERROR.
    env.write_reg(REG_IRQ_ENABLE, IRQ_ERROR);
    start_timed(1 << bad, 32'h0);
    wait_irq("ERROR of an unrepairable memory", status);
    void'(env.sb.check(status[1] && status[2], "STATUS.DONE and ERROR when the ERROR irq rose"));
    env.check_memory(bad, state, status);
    env.expect_reg(REG_IRQ_STATUS, IRQ_DONE | IRQ_ERROR);
    env.write_reg(REG_IRQ_STATUS, IRQ_ERROR);
    check_irq("ERROR cleared, DONE masked");
    void'(env.sb.check(env.vif.irq === 1'b0, "irq low with only the masked DONE set"));

    start_timed(1 << m, 32'h0);
    wait_phase(2, m, status, found);
    void'(env.sb.check(found, "spare test seen before ABORT"));
    void'(env.sb.check(env.vif.irq === 1'b0, "irq low while the session runs"));
    env.write_reg(REG_CTRL, CTRL_ABORT);
    wait_irq("ERROR of an aborted session", status);
    void'(env.sb.check(status[1] && status[2], "STATUS.DONE and ERROR after ABORT"));
    expect_result(m, RES_ABORTED, "aborted session");
    env.expect_reg(REG_IRQ_STATUS, IRQ_DONE | IRQ_ERROR);
    env.write_reg(REG_IRQ_STATUS, IRQ_DONE | IRQ_ERROR);
    check_irq("DONE and ERROR cleared");

    // ------------------------------------- REFUSED raises irq while busy
    env.write_reg(REG_IRQ_ENABLE, IRQ_REFUSED);
    start_timed(1 << m, 32'h0);
    env.cycles(10);
    void'(env.sb.check(env.vif.irq === 1'b0, "irq low before the refused START"));
    env.write_reg(REG_CTRL, CTRL_START);
    env.cycles(2);
    void'(env.sb.check(env.vif.irq === 1'b1, "irq raised by a START while busy"));
    env.read_reg(REG_STATUS, status);
    void'(env.sb.check(status[0], "session continues after the refused START"));
    env.write_reg(REG_IRQ_STATUS, IRQ_REFUSED);
    env.cycles(2);
    void'(env.sb.check(env.vif.irq === 1'b0, "irq low after REFUSED cleared while busy"));
    wait_idle_quiet(IRQ_REFUSED, status);
    env.check_memory(m, state, status);
    expect_state(state, RES_PASS, "memory repaired before the aborted session");
    env.expect_reg(REG_IRQ_STATUS, IRQ_DONE);

    // -------------------------------- READY raises irq after the reload
    // Reset clears the enable, so it is set again during the reload.
    @(posedge env.vif.clk);
    reset_now(4);
    env.read_reg(REG_IRQ_ENABLE, data);
    void'(env.sb.compare(data, 32'h0, "IRQ_ENABLE cleared by reset"));
    env.read_reg(REG_IRQ_STATUS, data);
    void'(env.sb.compare(data, 32'h0, "IRQ_STATUS cleared by reset"));
    env.write_reg(REG_IRQ_ENABLE, IRQ_READY);
    env.write_reg(REG_CTRL, CTRL_START);
    env.cycles(2);
    void'(env.sb.check(env.vif.irq === 1'b0,
                       "irq low with REFUSED set and masked during the reload"));
    void'(env.sb.check(env.vif.ready === 1'b0, "reload still running"));
    wait_reload("READY irq");
    env.cycles(2);
    void'(env.sb.check(env.vif.irq === 1'b1, "irq raised by READY"));
    env.expect_reg(REG_IRQ_STATUS, IRQ_READY | IRQ_REFUSED);
    env.write_reg(REG_IRQ_STATUS, IRQ_READY);
    check_irq("READY cleared");
    void'(env.sb.check(env.vif.irq === 1'b0, "irq low after READY cleared"));
    env.write_reg(REG_IRQ_ENABLE, IRQ_REFUSED);
    check_irq("REFUSED enabled");
    void'(env.sb.check(env.vif.irq === 1'b1, "irq raised by enabling REFUSED"));
    env.write_reg(REG_IRQ_ENABLE, 32'h0);
    check_irq("enable cleared");
  endtask
endclass

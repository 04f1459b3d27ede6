// =============================================================================
// hb_test_abort.sv : ABORT during the array phase, then a full repair
// =============================================================================

class hb_test_abort extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int        m = default_memory();
    int        later = env.build.is_large ? 13 : 2;
    int        state;
    int        row[];
    int        col[];
    int        waited = 0;
    bit [31:0] status;
    bit [31:0] result;
    bit        saved[16][];
    bit        error;
    bit        completed;

    bring_up();
    pick_cells(m, 2, row, col);
    srams[m].stuck_at(AREA_MAIN, row[0], col[0], 1'b1);
    srams[m].stuck_at(AREA_MAIN, row[1], col[1], 1'b0);
    for (int k = 0; k < env.build.memories; k++) saved[k] = srams[k].shift_reg;

    // Two memories are enabled and the first is aborted in its array test.
    env.start_session((1 << m) | (1 << later), 1'b0);
    do begin
      env.read_reg(REG_STATUS, status);
      waited++;
    end while (!(status[6:4] == 3'd4 && status[11:8] == 4'(m)) && !status[1] && waited < 100000);
    void'(env.sb.check(status[6:4] == 3'd4 && status[11:8] == 4'(m), $sformatf(
                       "STATUS shows the array test of memory %0d", m)));

    // Configuration is locked and a second START is refused while busy.
    env.write_reg(REG_OPTIONS, 32'h2, 1'b1);
    env.write_reg(REG_MEM_MASK, 32'h1, 1'b1);
    env.write_reg(REG_FUSE_TIMING, 32'h0008_0005, 1'b1);
    env.write_reg(REG_MCODE, 32'h0, 1'b1);
    env.write_reg(REG_IRQ_STATUS, IRQ_REFUSED);
    env.apb.transfer(1'b1, REG_CTRL, CTRL_START, 4'hF, result, error, completed);
    void'(env.sb.check(completed, "START while busy completed"));
    env.expect_reg(REG_IRQ_STATUS, IRQ_REFUSED, IRQ_REFUSED);
    env.expect_reg(REG_OPTIONS, 32'(env.options));
    env.expect_reg(REG_MEM_MASK, (1 << m) | (1 << later));
    env.expect_reg(REG_MCODE, 32'h0012);
    env.read_reg(REG_STATUS, status);
    void'(env.sb.compare(status[1:0], 2'b01, "session still running after a refused START"));

    env.write_reg(REG_CTRL, CTRL_ABORT);
    env.wait_done(status);

    void'(env.sb.check(status[2], "STATUS.ERROR after ABORT"));
    env.read_reg(REG_RESULT + 12'(4 * m), result);
    void'(env.sb.compare(result[2:0], RES_ABORTED, "aborted memory"));
    env.read_reg(REG_RESULT + 12'(4 * later), result);
    void'(env.sb.compare(result[2:0], RES_NOT_RUN, "memory after the aborted one"));
    void'(env.sb.compare(srams[later].reads + srams[later].writes, 0, "operations after ABORT"));
    for (int k = 0; k < env.build.memories; k++)
      void'(env.sb.check(env.same_bits(srams[k].shift_reg, saved[k]),
                         $sformatf("memory %0d chain unchanged by ABORT", k)));

    env.repair_flow(m, state);
    expect_state(state, RES_REPAIRED, "repair after ABORT");
  endtask
endclass

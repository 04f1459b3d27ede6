// =============================================================================
// hb_test_cov_scan_abort.sv : ABORT while the session skips disabled memories
// =============================================================================

class hb_test_cov_scan_abort extends hb_test_base;
  // RESULT codes of the register description
  localparam int STATE_NOT_RUN = 0;
  localparam int STATE_ABORTED = 4;

  function new(hb_env env);
    super.new(env);
  endfunction

  // Only the last memory is enabled, so the session first walks past every
  // other memory. The ABORT follows START in the next transfer and is taken
  // before the last memory has started or while its capture runs. Either
  // way the session ends with ERROR, no operation reaches any macro and no
  // chain changes. Whether a memory that has not started is reported
  // NOT_RUN or ABORTED is not settled by the specification, so both are
  // accepted.
  task body();
    int        last = env.build.memories - 1;
    int        state;
    int        row[];
    int        col[];
    bit        saved[16][];
    bit [31:0] status;
    bit [31:0] result;

    bring_up();
    pick_free_cells(last, 1, row, col);
    srams[last].stuck_at(AREA_MAIN, row[0], col[0], 1'b1);
    for (int k = 0; k < env.build.memories; k++) begin
      srams[k].fails.delete();
      srams[k].reads  = 0;
      srams[k].writes = 0;
      saved[k]        = srams[k].shift_reg;
    end

    env.write_reg(REG_OPTIONS, 32'(env.options));
    env.write_reg(REG_MEM_MASK, 32'(1 << last));
    env.write_reg(REG_CTRL, 32'h0);
    env.write_reg(REG_CTRL, CTRL_START);
    env.write_reg(REG_CTRL, CTRL_ABORT);
    env.wait_done(status);

    void'(env.sb.check(status[2], "STATUS.ERROR after ABORT"));
    env.read_reg(REG_RESULT + 12'(4 * last), result);
    env.sb.note($sformatf("RESULT[%0d] 0x%05h after an ABORT right after START", last, result));
    void'(env.sb.check(result[2:0] == STATE_NOT_RUN || result[2:0] == STATE_ABORTED, $sformatf(
                       "RESULT[%0d].STATE %0d is not run or aborted", last, result[2:0])));
    for (int k = 0; k < env.build.memories; k++) begin
      void'(env.sb.compare(srams[k].reads + srams[k].writes, 0, $sformatf(
                           "operations on memory %0d after ABORT", k)));
      void'(env.sb.check(env.same_bits(srams[k].shift_reg, saved[k]), $sformatf(
                         "memory %0d chain unchanged by ABORT", k)));
    end

    // The next session runs normally.
    env.run_session(1 << last, 1'b0, status);
    env.check_memory(last, state, status);
    expect_state(state, RES_REPAIRED, "repair after the ABORT");
  endtask
endclass

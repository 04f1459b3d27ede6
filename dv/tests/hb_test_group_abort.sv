// =============================================================================
// hb_test_group_abort.sv : ABORT in the middle of a programming group session
// =============================================================================

class hb_test_group_abort extends hb_test_group_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int        first  = by_build(5, 0);
    int        middle = by_build(9, 1);
    int        last   = by_build(13, 3);
    int        mask   = (1 << first) | (1 << middle) | (1 << last);
    int        waited = 0;
    bit        saved[16][];
    bit        after[];
    int        model_state;
    int        model_reason;
    bit [31:0] status;
    bit [31:0] result;

    bring_up();
    repeat (2) random_cell(first);
    repeat (2) random_cell(middle);
    random_cell(last);
    list_faults(mask);

    // ABORT in the array test of the middle memory
    start(mask, 1'b1);
    do begin
      env.read_reg(REG_STATUS, status);
      waited++;
    end while (!(status[6:4] == 3'd4 && status[11:8] == 4'(middle)) && !status[1] &&
               waited < 200000);
    void'(env.sb.check(status[6:4] == 3'd4 && status[11:8] == 4'(middle), $sformatf(
                       "STATUS shows the array test of memory %0d", middle)));
    for (int k = 0; k < env.build.memories; k++) saved[k] = srams[k].shift_reg;
    env.write_reg(REG_CTRL, CTRL_FUSE_PROG | CTRL_ABORT);
    env.wait_done(status);
    void'(env.sb.check(status[2], "STATUS.ERROR after ABORT"));

    // The first memory keeps its normal result and repair.
    env.predict(first, model_state, model_reason, after);
    state[first] = model_state;
    reason[first] = model_reason;
    check_result(first, after);
    void'(env.sb.compare(model_state, RES_REPAIRED, "memory before the ABORT"));
    void'(env.sb.check(env.same_bits(srams[first].shift_reg, after), $sformatf(
                       "memory %0d chain %s, expected %s", first,
                       srams[first].chain_text(srams[first].shift_reg),
                       srams[first].chain_text(after))));

    env.read_reg(REG_RESULT + 12'(4 * middle), result);
    void'(env.sb.compare(result[2:0], RES_ABORTED, "memory in progress at the ABORT"));
    env.read_reg(REG_RESULT + 12'(4 * last), result);
    void'(env.sb.compare(result[2:0], RES_NOT_RUN, "memory after the ABORT"));
    void'(env.sb.compare(srams[last].reads + srams[last].writes, 0, "operations after the ABORT"));
    for (int k = 0; k < env.build.memories; k++)
      if (k != first)
        void'(env.sb.check(env.same_bits(srams[k].shift_reg, saved[k]), $sformatf(
                           "memory %0d chain unchanged by the ABORT", k)));

    // The session ends at the ABORT, so nothing is programmed.
    void'(env.sb.compare(fuse.pulses, 0, "pulses in a session aborted before programming"));
    void'(env.sb.compare(headers_in_use(), 0, "headers after the aborted session"));

    // The next session finishes the group and programs the first memory's
    // repair with the others.
    session(mask, 1'b1);
    void'(env.sb.compare(state[first], RES_PASS, "first memory after the ABORT"));
    void'(env.sb.compare(state[middle], RES_REPAIRED, "aborted memory repaired"));
    void'(env.sb.compare(state[last], RES_REPAIRED, "memory not run before"));
    check_programming(1'b1);
    reload("after the aborted session");
    session(mask, 1'b0);
    expect_states(mask, RES_PASS, "rerun after reload");
  endtask
endclass

// =============================================================================
// hb_test_collector_base.sv : shared steps of the collector corner tests
// =============================================================================

virtual class hb_test_collector_base extends hb_test_base;
  hb_ref_pkg::hb_ref_memory model;
  int                       latency;
  int                       stalls;

  function new(hb_env env);
    super.new(env);
  endfunction

  // ------------------------------------------------------------- placement
  function int column(int m, int mux, int bit_index);
    return srams[m].column_of(mux, bit_index);
  endfunction

  function void stuck(int m, int row, int col, bit value);
    srams[m].stuck_at(AREA_MAIN, row, col, value);
  endfunction

  // Victim fails only on the final up(r0) of March C- when it lies above the
  // aggressor in ascending order: the aggressor's w0 in down(r1,w0) comes
  // after the victim's and forces it back to one.
  function void last_element_fault(int m, int row, int col, int aggressor_row, int aggressor_col);
    srams[m].coupling(AREA_MAIN, row, col, AREA_MAIN, aggressor_row, aggressor_col, TRIGGER_FALL,
                      1'b1, 1'b1);
  endfunction

  // Fresh spares: faults cleared and the empty fuse array reloaded.
  task fresh_start(int m);
    srams[m].clear_faults();
    env.reset();
    env.wait_ready();
  endtask

  // --------------------------------------------------------------- sessions
  // The environment's prediction, kept so that tests can look at the model's
  // repair and collector.
  function hb_ref_pkg::hb_ref_memory replay(int m);
    hb_ref_pkg::hb_ref_memory memory = new(env.ref_config(), m);
    bit                       row_en                            [];
    int                       row_addr                          [];
    bit                       col_en                            [];
    int                       col_addr                          [];
    srams[m].decode_segment(env.chain_before[m], row_en, row_addr, col_en, col_addr);
    memory.begin_memory(row_en, row_addr, col_en, col_addr);
    foreach (srams[m].fails[k]) begin
      hb_fail_t fail = srams[m].fails[k];
      case (fail.kind)
        READ_SPARE_ROW: memory.spare_row_read(fail.row, fail.mux, fail.failing);
        READ_SPARE_COL: memory.spare_col_read(fail.row, 1'b0, fail.failing);
        READ_CROSS:     memory.spare_col_read(fail.row, 1'b1, fail.failing);
        default:        memory.array_read(fail.row, fail.mux, fail.failing);
      endcase
    end
    memory.finish();
    return memory;
  endfunction

  // One session on memory m with every environment check, then the model's
  // verdict and the analysis registers of the session.
  task session(int m, output int state, output int reason);
    bit [31:0] status;
    bit [31:0] value;
    env.run_session(1 << m, 1'b0, status);
    env.check_memory(m, state, status);
    model  = replay(m);
    reason = model.reason;
    void'(env.sb.compare(model.state, state, "replayed model state"));
    env.read_reg(REG_LATENCY, value);
    latency = value;
    env.read_reg(REG_STALLS, value);
    stalls = value;
    env.sb.note($sformatf("memory %0d: model %s, %s", m, model.result_text(),
                          model.segment_text()));
    env.sb.note($sformatf("widest word %0d bits, LATENCY %0d, STALLS %0d", widest(m), latency,
                          stalls));
  endtask

  // Session over several memories. check_memory expects one memory per
  // session, so each result, chain and count is checked here instead.
  task group_session(int memories[$], output int states[$]);
    bit [31:0] status;
    bit [31:0] result;
    int        mask = 0;
    bit        error = 0;
    foreach (memories[k]) mask |= 1 << memories[k];
    states.delete();
    env.run_session(mask, 1'b0, status);
    for (int m = 0; m < env.build.memories; m++) begin
      int state = RES_NOT_RUN;
      int reason = WHY_NONE;
      bit after[] = env.chain_before[m];
      int rows_used = 0;
      int cols_used = 0;
      bit chain_ok;
      bit active_ok;
      if (m inside {memories}) begin
        env.predict(m, state, reason, after);
        states.push_back(state);
        if (state == RES_UNREPAIRABLE) error = 1;
        env.sb.note($sformatf("memory %0d: model state %0d reason %0d", m, state, reason));
      end else begin
        int operations = srams[m].reads + srams[m].writes;
        void'(env.sb.compare(operations, 0, $sformatf("operations on memory %0d", m)));
      end
      env.read_reg(REG_RESULT + 12'(4 * m), result);
      void'(env.sb.compare(result[2:0], state, $sformatf("RESULT[%0d].STATE", m)));
      void'(env.sb.compare(result[6:4], reason, $sformatf("RESULT[%0d].REASON", m)));
      chain_ok  = env.same_bits(srams[m].shift_reg, after);
      active_ok = env.same_bits(srams[m].active_reg, srams[m].shift_reg);
      void'(env.sb.check(chain_ok, $sformatf("memory %0d chain %s, expected %s", m,
                                             srams[m].chain_text(srams[m].shift_reg),
                                             srams[m].chain_text(after))));
      void'(env.sb.check(active_ok, $sformatf("memory %0d active repair", m)));
      if (!(m inside {memories})) continue;
      for (int e = 0; e < env.build.entries(m); e++) begin
        if (env.enabled(m, e) && e < env.build.sr_m[m]) rows_used++;
        else if (env.enabled(m, e)) cols_used++;
      end
      void'(env.sb.compare(result[11:8], rows_used, $sformatf("RESULT[%0d].ROWS", m)));
      void'(env.sb.compare(result[15:12], cols_used, $sformatf("RESULT[%0d].COLS", m)));
      env.check_distinct(m);
    end
    void'(env.sb.compare(status[2], error, "STATUS.ERROR"));
  endtask

  // A repaired memory must pass the next session.
  task rerun(int m, int state);
    int again;
    int reason;
    if (state != RES_REPAIRED) return;
    session(m, again, reason);
    expect_state(again, RES_PASS, $sformatf("memory %0d rerun after its repair", m));
  endtask

  function int widest(int m);
    int most = 0;
    foreach (srams[m].fails[k]) begin
      if ($countones(srams[m].fails[k].failing) > most)
        most = $countones(srams[m].fails[k].failing);
    end
    return most;
  endfunction

  // ------------------------------------------------------------------ checks
  function void expect_lines(int rows, int cols, string what);
    void'(env.sb.compare(model.rows_enabled, rows, {what, ": model row entries"}));
    void'(env.sb.compare(model.cols_enabled, cols, {what, ": model column entries"}));
  endfunction

  function void expect_no_stalls(string what);
    void'(env.sb.compare(stalls, 0, {what, ": STALLS"}));
  endfunction

  task expect_unrepairable(int state, int reason, int why, string what);
    expect_state(state, RES_UNREPAIRABLE, {what, ": state"});
    void'(env.sb.compare(reason, why, {what, ": reason"}));
  endtask
endclass

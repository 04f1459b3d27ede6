// =============================================================================
// hb_scr_test_base.svh : common steps of the engine tests
// =============================================================================

virtual class hb_scr_test;
  hb_scr_env env;
  bit        check_logs  = 1;
  bit        check_chain = 1;

  function new(hb_scr_env env);
    this.env = env;
  endfunction

  // Chain presets and faults placed before the start.
  virtual function void setup();
  endfunction

  pure virtual task body();

  task run(output bit passed);
    setup();
    env.start();
    env.log_poll = 1;
    body();
    env.quiesce();
    if (env.vif.rst_n === 1'b1) env.drain_log();
    if (check_logs) env.sb.compare_logs();
    if (check_chain) begin
      env.check_chain();
      env.check_bad_spares();
    end
    for (int m = 0; m < env.group.memories; m++) env.check_contents(m);
    passed = env.verdict();
  endtask

  // ============================================================== helpers
  function hb_rng rng();
    return env.rng;
  endfunction

  function int column(int m, int mux, int bit_index);
    return env.group.column_of(m, mux, bit_index);
  endfunction

  function scr_log_t soft_entry(int m, int row, int mux, int bit_index, bit from_event = 0);
    return scr_log(LOG_SOFT, m, row, column(m, mux, bit_index), from_event);
  endfunction

  function scr_log_t hard_entry(int m, int row, int mux, int bit_index, bit from_event = 0);
    return scr_log(LOG_HARD, m, row, column(m, mux, bit_index), from_event);
  endfunction

  function scr_log_t uncorr_entry(int m, int row, int mux, int detail = 0);
    return scr_log(LOG_UNCORR, m, row, mux, detail);
  endfunction

  // The model's allocation entries become expected log entries.
  function void take_model_logs();
    foreach (env.alloc.logs[k]) env.sb.expect_log(env.alloc.logs[k]);
    env.alloc.logs.delete();
  endfunction

  function void protect(int m, int row, int mux, bit on = 1);
    int word = env.agents[m].word_of(row, mux);
    if (on) env.agents[m].protect[word] = 1;
    else env.agents[m].protect.delete(word);
  endfunction

  // Without a repair, saturation or a steal, ready never falls.
  function void expect_ready_high();
    for (int m = 0; m < env.group.memories; m++)
      void'(env.sb.check(env.agents[m].low_cycles == 0,
                         $sformatf("memory %0d: ready low for %0d cycles without a cause", m,
                                   env.agents[m].low_cycles)));
  endfunction

  function bit [15:0] only(int m);
    return 16'(1 << m);
  endfunction

  // Polls the log until count entries of the kind have been read.
  task wait_log(int kind, int count, int limit, output bit seen);
    seen = 0;
    for (int k = 0; k < limit; k += 40) begin
      int found = 0;
      env.drain_log();
      foreach (env.sb.observed[n]) if (env.sb.observed[n][31:28] == kind) found++;
      if (found >= count) begin
        seen = 1;
        return;
      end
      env.cycles(32);
    end
    env.sb.error($sformatf("no %0d %s log entries within %0d cycles", count, scr_log_name(kind),
                           limit));
  endtask

  // Waits for the outcome of a repair: REPAIR, NO_SPARE, REFUSED or ABORT.
  task wait_outcome(int outcomes, int limit);
    for (int k = 0; k < limit; k += 40) begin
      int found = 0;
      env.drain_log();
      foreach (env.sb.observed[n])
        if (env.sb.observed[n][31:28] inside {LOG_REPAIR, LOG_NO_SPARE, LOG_REFUSED, LOG_ABORT})
          found++;
      if (found >= outcomes) begin
        bit idle;
        env.wait_repair_idle(2000, idle);
        void'(env.sb.check(idle, "repair still busy after its outcome was logged"));
        return;
      end
      env.cycles(32);
    end
    begin
      bit [31:0] value;
      env.status(value);
      env.sb.error($sformatf("%0d repair outcomes not logged within %0d cycles, STATUS %h",
                             outcomes, limit, value));
    end
  endtask

  task wait_engine(int m, bit write, int row, int mux, bit spare, int limit, output bit seen);
    seen = 0;
    for (int k = 0; k < limit; k++) begin
      @(env.sampled);
      if (env.engine_now[m] && env.last_engine[m].write == write &&
          env.last_engine[m].row == row && env.last_engine[m].mux == mux &&
          (env.last_engine[m].spare_row || env.last_engine[m].spare_col) == spare) begin
        seen = 1;
        return;
      end
    end
    env.sb.error($sformatf("memory %0d: no engine %s of row %0d mux %0d within %0d cycles", m,
                           write ? "write" : "read", row, mux, limit));
  endtask

  task wait_spare_access(int m, int limit, output bit seen);
    longint count = env.spare_accesses[m];
    seen = 0;
    for (int k = 0; k < limit; k++) begin
      @(env.sampled);
      if (env.spare_accesses[m] != count) begin
        seen = 1;
        return;
      end
    end
    env.sb.error($sformatf("memory %0d: no spare access within %0d cycles", m, limit));
  endtask

  // Waits for the write rotation: the first shift after the spare test has
  // begun.
  task wait_write_rotation(int m, int limit, output bit seen);
    longint shifts;
    wait_spare_access(m, limit, seen);
    if (!seen) return;
    shifts = env.shifts;
    seen = 0;
    for (int k = 0; k < limit; k++) begin
      @(env.sampled);
      if (env.shifts != shifts) begin
        seen = 1;
        return;
      end
    end
    env.sb.error($sformatf("memory %0d: no write rotation within %0d cycles", m, limit));
  endtask

  // Engine reset of the given length with the APB idle. The log and the
  // counters are lost, so the entries read so far are compared now.
  task reset_engine(int length);
    env.log_lock.get();
    env.apb.lock.get();
    @(posedge env.vif.clk);
    #1 env.vif.rst_n = 1'b0;
    repeat (length) @(posedge env.vif.clk);
    #1 env.vif.rst_n = 1'b1;
    env.apb.lock.put();
    env.log_lock.put();
    env.alloc.repair_enable = 0;
    env.alloc.history.delete();
    for (int m = 0; m < env.group.memories; m++)
      for (int e = 0; e < 8; e++) begin
        env.alloc.bad_row[m][e] = 0;
        env.alloc.bad_col[m][e] = 0;
      end
  endtask

  // Scrubs the given memories for one pass and stops the walk. After an
  // earlier walk, two more passes make sure every word was read.
  task one_pass(bit [15:0] mem_enable, bit repair = 0, int rate = 0);
    bit        done;
    bit [31:0] passes;
    env.read_reg(SCR_REG_PASS_COUNT, passes);
    env.configure(1'b1, repair, rate, 64, mem_enable);
    env.wait_passes(passes[15:0] == 0 ? 1 : passes[15:0] + 2, 200000, done);
    void'(env.sb.check(done, "walk pass not completed"));
    env.set_ctrl(1'b0, repair);
    env.cycles(40);
  endtask

  task wait_entry(scr_log_t entry, int limit, output bit seen);
    bit [31:0] value = scr_log_pack(entry);
    seen = 0;
    for (int k = 0; k < limit; k += 40) begin
      env.drain_log();
      foreach (env.sb.observed[n])
        if (env.sb.observed[n] == value) begin
          seen = 1;
          return;
        end
      env.cycles(32);
    end
    env.sb.error($sformatf("no %s within %0d cycles", scr_log_text(value), limit));
  endtask

  // Scrubs until the HARD entry of a cell is read, then stops the walk so the
  // cell is not found again while its repair runs.
  task find_hard(int m, int row, int mux, int bit_index, bit repair = 1);
    bit seen;
    env.configure(1'b1, repair, 0, 64, only(m));
    wait_entry(hard_entry(m, row, mux, bit_index), 400000, seen);
    env.set_ctrl(1'b0, repair);
    env.sb.expect_log(hard_entry(m, row, mux, bit_index));
    env.sb.allow_log(hard_entry(m, row, mux, bit_index));
  endtask
endclass

// =============================================================================
// hb_scr_tests_race.svh : functional writes racing the engine
// =============================================================================

// ---------------------------------------------------------- race_writeback
// A functional write between the scrub read and the write-back cancels the
// fix, and the word keeps the functional data.
class hb_scr_race_writeback extends hb_scr_test;
  bit after_writeback;
  int delay = -1;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int        m = 2;
    int        row = 70;
    int        mux = 1;
    bit        seen;
    bit        done;
    longint    taken;
    env.soft_flip(m, row, mux, 4);
    env.exact_contents = 1;
    env.configure(1'b1, 1'b0, 0, 64, only(m));
    // The write is taken 1 to 7 cycles after the read, up to the first cycle
    // in which the write-back could be made.
    if (delay < 0) delay = after_writeback ? 0 : env.seed % 7;
    wait_engine(m, after_writeback, row, mux, 1'b0, 40000, seen);
    taken = env.cycle + delay + 1;
    env.cycles(delay);
    env.agents[m].push_write(row, mux, env.agents[m].random_codeword());
    env.cycles(4);
    void'(env.sb.check(env.agents[m].last_write_word == env.agents[m].word_of(row, mux) &&
                       env.agents[m].last_write_cycle == taken,
                       $sformatf("racing write not taken in cycle %0d", taken)));
    env.wait_passes(1, 40000, done);
    env.set_ctrl(1'b0, 1'b0);
    env.cycles(40);
    env.check_counters(0, 0, 0, 0, 1);
    expect_ready_high();
  endtask
endclass

// ------------------------------------------------------------ race_reread
// A functional write right after the write-back cancels the classification.
class hb_scr_race_reread extends hb_scr_race_writeback;
  function new(hb_scr_env env);
    super.new(env);
    after_writeback = 1;
  endfunction
endclass

// ------------------------------------------------------------- race_copy
// Every word read by a copy is written by the functional side in the next
// cycle. After the update the line holds the functional data.
class hb_scr_race_copy extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task race(int m, int row, int mux, int bit_index, bit column_kind, int limit);
    bit seen;
    int raced = 0;
    int target_mux = mux;
    env.hard_cell(m, row, mux, bit_index);
    protect(m, row, mux);
    find_hard(m, row, mux, bit_index);
    void'(env.alloc.hard_cell(m, row, mux, bit_index));
    take_model_logs();
    protect(m, row, mux, 0);
    void'(env.sb.check((env.alloc.last.kind == KIND_COLUMN) == column_kind, "model kind differs"));
    wait_spare_access(m, 100000, seen);
    for (int k = 0; k < 400000 && raced < limit && env.vif.chain_request === 1'b1; k++) begin
      @(env.sampled);
      if (!env.engine_now[m] || env.last_engine[m].write || env.last_engine[m].spare_row ||
          env.last_engine[m].spare_col)
        continue;
      if (column_kind ? env.last_engine[m].mux != target_mux : env.last_engine[m].row != row)
        continue;
      env.agents[m].push_write(env.last_engine[m].row, env.last_engine[m].mux,
                               env.agents[m].random_codeword());
      raced++;
    end
    $display("race_copy: %0d copy reads raced on memory %0d", raced, m);
    void'(env.sb.check(raced > 0, "no copy read seen"));
    wait_outcome(column_kind ? 2 : 1, 400000);
  endtask

  task body();
    env.exact_contents = 1;
    race(0, 250, 3, 8, 1'b0, env.group.cm[0]);
    race(env.group.memories > 4 ? 3 : 1, 150, 1, 6, 1'b1, 24);
  endtask
endclass

// ------------------------------------------------------------ mirror_full
// Back-to-back writes to the copied line with the chip enable held high fill
// the mirror queue. The repair must still finish, and outside the update
// window each full-queue stall lasts at most 4 cycles for a row copy and 6
// for a column copy.
class hb_scr_mirror_full extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task saturate(int m, int row, int mux, int bit_index, bit column_kind, int bound);
    int longest = 0;
    int updates = env.update_cycles.size();
    env.hard_cell(m, row, mux, bit_index);
    protect(m, row, mux);
    find_hard(m, row, mux, bit_index);
    void'(env.alloc.hard_cell(m, row, mux, bit_index));
    take_model_logs();
    void'(env.sb.check((env.alloc.last.kind == KIND_COLUMN) == column_kind, "model kind differs"));
    protect(m, row, mux, 0);
    env.agents[m].run_start.delete();
    env.agents[m].run_length.delete();
    env.agents[m].row_low   = column_kind ? 0 : row;
    env.agents[m].row_high  = column_kind ? env.group.rows[m] - 1 : row;
    env.agents[m].fixed_mux = column_kind ? mux : -1;
    env.agents[m].writes    = 100;
    env.agents[m].busy      = 100;
    wait_outcome(column_kind ? 2 : 1, 600000);
    env.agents[m].busy = 0;
    env.agents[m].fixed_mux = -1;
    foreach (env.agents[m].run_length[k]) begin
      longint start = env.agents[m].run_start[k];
      bit     window = env.update_cycles.size() > updates &&
          start <= env.update_cycles[updates] &&
          env.update_cycles[updates] < start + env.agents[m].run_length[k];
      if (!window && env.agents[m].run_length[k] > longest)
        longest = env.agents[m].run_length[k];
    end
    begin
      int    count[int];
      string text = "";
      foreach (env.agents[m].run_length[k]) count[env.agents[m].run_length[k]]++;
      foreach (count[length]) text = {text, $sformatf(" %0dx%0d", count[length], length)};
      $display("mirror_full: memory %0d %s copy, longest stall %0d cycles outside the window, runs%s",
               m, column_kind ? "column" : "row", longest, text);
    end
    void'(env.sb.check(env.agents[m].run_length.size() > 0, "ready never low under saturated writes"));
    void'(env.sb.check(longest <= bound, $sformatf("full-queue stall of %0d cycles", longest)));
  endtask

  task body();
    env.exact_contents = 1;
    saturate(0, 333, 5, 21, 1'b0, 4);
    saturate(env.group.memories > 4 ? 3 : 1, 77, 1, 3, 1'b1, 6);
  endtask
endclass

// --------------------------------------------------------------- race_rmw
// Saturated writes to a few rows during a spare column test and copy cancel
// read-modify-writes, whose retries hold ready low and always complete.
class hb_scr_race_rmw extends hb_scr_test;
  int m = 1;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    for (int e = 0; e < env.group.sr[m]; e++) env.alloc.set_entry(m, KIND_ROW, e, 1'b1, 200 + e);
    for (int j = 0; j < env.group.sc[m]; j++) env.alloc.set_entry(m, KIND_COLUMN, j, 1'b0, 0);
    env.alloc.set_entry(m, KIND_COLUMN, 0, 1'b1, env.group.column_of(m, 0, 1));
  endfunction

  task body();
    int row = 100;
    int longest = 0;
    env.exact_contents = 1;
    env.hard_cell(m, row, 1, 2);
    protect(m, row, 1);
    find_hard(m, row, 1, 2);
    void'(env.alloc.hard_cell(m, row, 1, 2));
    take_model_logs();
    void'(env.sb.check(env.alloc.last.kind == KIND_COLUMN, "model did not choose a column"));
    env.write_reg(SCR_REG_STEAL, 8);
    env.agents[m].row_low  = 50;
    env.agents[m].row_high = 52;
    env.agents[m].writes   = 60;
    env.agents[m].busy     = 100;
    wait_outcome(1, 600000);
    env.agents[m].busy = 0;
    env.cycles(2);
    // Outside the update window a run is a retry of at most 7 cycles or a
    // full queue of at most 6, and the two never follow each other.
    foreach (env.agents[m].run_length[k]) begin
      longint start = env.agents[m].run_start[k];
      bit     window = env.update_cycles.size() > 0 && start <= env.update_cycles[0] &&
          env.update_cycles[0] < start + env.agents[m].run_length[k];
      if (!window && env.agents[m].run_length[k] > longest) longest = env.agents[m].run_length[k];
    end
    $display("race_rmw: %0d ready-low runs, longest %0d cycles outside the update window",
             env.agents[m].run_length.size(), longest);
    void'(env.sb.check(longest <= 7, $sformatf("ready held low for %0d cycles", longest)));
  endtask
endclass

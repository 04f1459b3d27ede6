// =============================================================================
// hb_scr_tests_model.svh : cases found by the protocol model
// =============================================================================

// ---------------------------------------------------- model_fix_same_cycle
// The functional write is taken in the cycle of the read's ECC result.
class hb_scr_model_fix_same_cycle extends hb_scr_race_writeback;
  function new(hb_scr_env env);
    super.new(env);
    delay = 5;
  endfunction
endclass

// Common steps: a row repair of memory 0 found by the walk, with the port of
// memory 0 idle until the case needs it.
virtual class hb_scr_model_row extends hb_scr_test;
  int m = 0;
  int row = 61;
  int mux = 3;
  int bit_index = 20;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    for (int e = 0; e < env.group.sr[m]; e++) env.alloc.set_entry(m, KIND_ROW, e, 1'b0, 0);
    for (int j = 0; j < env.group.sc[m]; j++) env.alloc.set_entry(m, KIND_COLUMN, j, 1'b0, 0);
  endfunction

  task start_repair();
    env.exact_contents = 1;
    env.hard_cell(m, row, mux, bit_index);
    protect(m, row, mux);
    find_hard(m, row, mux, bit_index);
    void'(env.alloc.hard_cell(m, row, mux, bit_index));
    take_model_logs();
    protect(m, row, mux, 0);
    void'(env.sb.check(env.alloc.last.kind == KIND_ROW, "model did not choose a row"));
  endtask

  task finish_repair();
    wait_outcome(1, 400000);
    env.agents[m].busy = 0;
    env.cycles(4);
    for (int s = 0; s < env.group.cm[m]; s++) env.agents[m].push_read(row, s);
    env.cycles(env.group.cm[m] + 8);
  endtask
endclass

// --------------------------------------------------- model_queue_full_late
// Bursts of three writes to the copied row in consecutive cycles, each to
// another word, while the mirror queue may hold an entry.
class hb_scr_model_queue_full_late extends hb_scr_model_row;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    bit seen;
    int cm = env.group.cm[m];
    start_repair();
    wait_write_rotation(m, 100000, seen);
    for (int burst = 0; burst < 40 && env.vif.chain_request === 1'b1; burst++) begin
      for (int k = 0; k < 3; k++)
        env.agents[m].push_write(row, (burst + k) % cm, env.agents[m].random_codeword());
      env.cycles(3 + burst % 5);
    end
    finish_repair();
  endtask
endclass

// ------------------------------------------------ model_window_first_cycle
// Writes to the row, one in every cycle with the chip enable held, run from
// just before the end of the write rotation to the update strobe. One of
// them is taken in the first cycle of the update window.
class hb_scr_model_window_first_cycle extends hb_scr_model_row;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    bit     seen;
    longint shifts;
    int     ring = env.group.chain_bits() + 1;
    int     window_start = -1;
    start_repair();
    wait_write_rotation(m, 100000, seen);
    shifts = env.shifts;
    for (int k = 0; k < 100000 && env.shifts - shifts < ring - 3 - env.seed % 4; k++)
      @(env.sampled);
    env.agents[m].row_low  = row;
    env.agents[m].row_high = row;
    env.agents[m].writes   = 100;
    env.agents[m].busy     = 100;
    for (int k = 0; k < 100000 && env.update_cycles.size() == 0; k++) @(env.sampled);
    env.agents[m].busy = 0;
    // the window's ready-low run is recorded when ready rises again
    env.cycles(2);
    foreach (env.agents[m].run_start[k])
      if (env.update_cycles.size() > 0 && env.agents[m].run_start[k] <= env.update_cycles[0])
        window_start = env.agents[m].run_start[k];
    begin
      longint found[$] = env.agents[m].write_cycles.find_first(x) with (x == window_start - 1);
      void'(env.sb.check(found.size() == 1, $sformatf(
            "no write taken in cycle %0d, the first cycle of the update window",
            window_start - 1)));
    end
    finish_repair();
  endtask
endclass

// ------------------------------------------------------ model_shadow_cancel
// A spare column serves a bit of word (row, 0). The copy reads that word,
// and a functional write to it two cycles later cancels the copy write. The
// crossing cell must end with the functional data.
class hb_scr_model_shadow_cancel extends hb_scr_model_row;
  int live_column;
  int live_bit = 9;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    super.setup();
    live_column = column(m, 0, live_bit);
    env.alloc.set_entry(m, KIND_COLUMN, 0, 1'b1, live_column);
  endfunction

  task body();
    bit        seen;
    scr_word_t data = env.agents[m].random_codeword();
    data[live_bit] = !env.agents[m].shadow[env.agents[m].word_of(row, 0)][live_bit];
    data = scr_encode(env.group.width[m], data);
    start_repair();
    wait_spare_access(m, 100000, seen);
    wait_engine(m, 1'b0, row, 0, 1'b0, 100000, seen);
    env.cycles(1);
    env.agents[m].push_write(row, 0, data);
    finish_repair();
    void'(env.sb.check(srams[m].peek_cell(AREA_CROSS, env.alloc.last.entry, 0) ==
                       env.agents[m].shadow[env.agents[m].word_of(row, 0)][live_bit],
                       "crossing cell does not hold the last data written"));
  endtask
endclass

// ------------------------------------------------ model_mirror_starves_copy
// STEAL 2 and a repeating pattern of a read, a write to the copied line and
// one free cycle. The free and stolen cycles must not all go to the mirror.
class hb_scr_model_mirror_starves_copy extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task pattern(int m, int row, int mux, int bit_index, bit column_kind);
    bit seen;
    int k = 0;
    int outcomes = env.sb.observed.size();
    env.hard_cell(m, row, mux, bit_index);
    protect(m, row, mux);
    find_hard(m, row, mux, bit_index);
    void'(env.alloc.hard_cell(m, row, mux, bit_index));
    take_model_logs();
    void'(env.sb.check((env.alloc.last.kind == KIND_COLUMN) == column_kind, "model kind differs"));
    env.write_reg(SCR_REG_STEAL, 2);
    wait_write_rotation(m, 100000, seen);
    while (env.vif.chain_request === 1'b1 && k < 40000) begin
      int target = column_kind ? (row + 1 + k) % env.group.rows[m] : row;
      env.agents[m].push_read((row + 7) % env.group.rows[m], k % env.group.cm[m]);
      env.agents[m].push_write(target, column_kind ? mux : k % env.group.cm[m],
                               env.agents[m].random_codeword());
      env.cycles(3);
      k++;
    end
    void'(env.sb.check(env.vif.chain_request !== 1'b1,
                       $sformatf("memory %0d: repair still running after %0d patterns", m, k)));
    wait_outcome(column_kind ? 2 : 1, 100000);
  endtask

  task body();
    env.exact_contents = 1;
    pattern(0, 150, 2, 9, 1'b0);
    pattern(env.group.memories > 4 ? 3 : 1, 40, 1, 4, 1'b1);
  endtask
endclass

// ------------------------------------------------ model_rmw_after_writeback
// Spare column 0 serves a column of memory 3 while spare column 1 is tested.
// Soft flips are placed in the spare column 0 cell of the rows just ahead of
// the test and reported as events, so fix write-backs land between the
// test's reads and writes of those rows. No write of the test may put a
// flipped bit back.
class hb_scr_model_rmw_after_writeback extends hb_scr_test;
  int m = 3;
  int live_column;
  int live_bit = 2;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  // The flips log many entries, so the log is read often to lose none.
  function void setup();
    env.log_period = 16;
    for (int j = 0; j < env.group.sc[m]; j++) env.alloc.set_entry(m, KIND_COLUMN, j, 1'b0, 0);
    live_column = column(m, 0, live_bit);
    env.alloc.set_entry(m, KIND_COLUMN, 0, 1'b1, live_column);
  endfunction

  task body();
    int row = 30;
    int mux = 1;
    int flips = 0;
    bit seen;
    env.exact_contents = 1;
    env.hard_cell(m, row, mux, 3);
    protect(m, row, mux);
    find_hard(m, row, mux, 3);
    void'(env.alloc.hard_cell(m, row, mux, 3));
    take_model_logs();
    void'(env.sb.check(env.alloc.last.kind == KIND_COLUMN && env.alloc.last.entry == 1,
                       "model did not choose spare column 1"));
    // events are served only while scrubbing, so the walk runs on another
    // memory
    env.configure(1'b1, 1'b1, 0, 64, only(2));
    wait_spare_access(m, 100000, seen);
    for (int k = 0; k < 4000 && env.vif.chain_request === 1'b1; k++) begin
      int ahead;
      @(env.sampled);
      if (!env.engine_now[m] || !env.last_engine[m].spare_col || env.last_engine[m].spare_row ||
          env.last_engine[m].write)
        continue;
      ahead = env.last_engine[m].row + 1;
      if (ahead >= env.group.rows[m] || ahead == row || rng().chance(50)) continue;
      if (env.decode_word(m, ahead, 0).kind != CLASS_CLEAN) continue;
      srams[m].flip(AREA_SPARE_COL, ahead, 0);
      env.cycles(env.seed % 4);
      env.send_event(m, ahead, 0);
      env.sb.allow_log(soft_entry(m, ahead, 0, live_bit, 1'b1));
      env.sb.allow_log(soft_entry(m, ahead, 0, live_bit, 1'b0));
      flips++;
    end
    $display("model_rmw_after_writeback: %0d flips ahead of the spare test", flips);
    void'(env.sb.check(flips > 0, "no flip placed"));
    wait_outcome(1, 400000);
    // flips whose events were dropped are fixed by a pass over memory 3
    one_pass(only(m), 1'b1);
    env.expect_reg(SCR_REG_LOG_DROPS, 0, 32'hFFFF, "LOG_DROP_COUNT");
  endtask
endclass

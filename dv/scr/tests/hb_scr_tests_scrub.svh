// =============================================================================
// hb_scr_tests_scrub.svh : walk, classification, events and log tests
// =============================================================================

// ------------------------------------------------------------ soft_scrub
class hb_scr_soft_scrub extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int count = 0;
    for (int m = 0; m < 4; m++) begin
      int rows = env.group.rows[m];
      int row  = rng().range(rows / 4, rows - 1);
      int mux  = rng().below(env.group.cm[m]);
      int bit_index = rng().below(env.group.width[m]);
      env.soft_flip(m, row, mux, bit_index);
      protect(m, row, mux);
      env.sb.expect_log(soft_entry(m, row, mux, bit_index));
      count++;
    end
    for (int m = 0; m < env.group.memories; m++) env.agents[m].busy = 20;
    one_pass(env.group.memories > 4 ? 16'h000F : 16'hFFFF);
    env.check_counters(count, 0, 0, 0, -1);
    env.expect_reg(SCR_REG_IRQ_STATUS, 32'h20, 32'h20, "IRQ_STATUS.PASS");
    expect_ready_high();
  endtask
endclass

// ------------------------------------------------------------ event_first
// A slow walk and an event far ahead of it: the event's word is read at
// once and the walk goes on from where it was.
class hb_scr_event_first extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int        m = 0;
    int        row = env.group.rows[0] - 3;
    int        mux = 1;
    int        bit_index = 9;
    bit        seen;
    bit [31:0] position_before;
    bit [31:0] position_after;
    longint    sent;

    env.soft_flip(m, row, mux, bit_index);
    env.configure(1'b1, 1'b0, 40, 64, only(m));
    env.cycles(200);
    env.read_reg(SCR_REG_WALK_POSITION, position_before);
    env.send_event(m, row, mux);
    sent = env.cycle;
    wait_engine(m, 1'b0, row, mux, 1'b0, 200, seen);
    void'(env.sb.check(env.cycle - sent <= 2 * 41 + 8,
                       $sformatf("event read %0d cycles after the event", env.cycle - sent)));
    wait_log(LOG_SOFT, 1, 400, seen);
    env.read_reg(SCR_REG_WALK_POSITION, position_after);
    env.set_ctrl(1'b0, 1'b0);
    void'(env.sb.check(position_after[31:16] >= position_before[31:16] &&
                       position_after[31:16] < position_before[31:16] + 12,
                       $sformatf("walk position %h before and %h after the event",
                                 position_before, position_after)));
    env.sb.expect_log(soft_entry(m, row, mux, bit_index, 1'b1));
    env.check_counters(1, 0, 0, 0, -1);
  endtask
endclass

// ---------------------------------------------------------- uncorrectable
class hb_scr_uncorrectable extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int        m = env.group.memories > 4 ? 1 : 2;
    int        row = env.group.rows[m] / 2;
    int        mux = 1;
    scr_word_t stored;

    env.soft_flip(m, row, mux, 0);
    env.soft_flip(m, row, mux, 3);
    env.agents[m].poison[env.agents[m].word_of(row, mux)] = 1;
    protect(m, row, mux);
    stored = srams[m].peek(row, mux);
    env.agents[m].busy = 30;
    env.irq_enable = 32'h1;
    one_pass(only(m));
    env.sb.expect_log(uncorr_entry(m, row, mux));
    env.check_counters(0, 0, 1, 0, -1);
    env.expect_reg(SCR_REG_IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS.UNCORR");
    void'(env.sb.check(env.vif.irq === 1'b1, "irq low with UNCORR enabled"));
    void'(env.sb.check(srams[m].peek(row, mux) == stored,
                       "uncorrectable word was written back"));
    env.write_reg(SCR_REG_IRQ_STATUS, 32'hFF);
    env.cycles(2);
    void'(env.sb.check(env.vif.irq === 1'b0, "irq high after IRQ_STATUS cleared"));
    expect_ready_high();
  endtask
endclass

// --------------------------------------------------------- event_overflow
class hb_scr_event_overflow extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int rows[6];
    // Two events name words outside their memory. Six more are queued while
    // SCRUB_EN is low, and the fifth and sixth find the queue full.
    env.configure(1'b0, 1'b0, 0, 64, only(env.group.memories - 1));
    env.send_event(2, env.group.rows[2], 0);
    env.send_event(1, 3, env.group.cm[1]);
    for (int k = 0; k < 6; k++) begin
      rows[k] = 10 + 7 * k;
      env.send_event(k % 2, rows[k], 1);
    end
    env.cycles(12);
    for (int k = 0; k < 4; k++) begin
      env.soft_flip(k % 2, rows[k], 1, 2 + k);
      env.sb.expect_log(soft_entry(k % 2, rows[k], 1, 2 + k, 1'b1));
    end
    env.expect_reg(SCR_REG_EVENT_DROPS, 4, 32'hFFFF, "EVENT_DROP_COUNT");
    env.expect_reg(SCR_REG_IRQ_STATUS, 32'h10, 32'h10, "IRQ_STATUS.DROP");
    env.set_ctrl(1'b1, 1'b0);
    env.cycles(200);
    env.set_ctrl(1'b0, 1'b0);
    env.cycles(20);
    env.check_counters(4, 0, 0, 0, -1);
  endtask
endclass

// ----------------------------------------------------------- log_overflow
class hb_scr_log_overflow extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int        m = 2;
    scr_log_t  order[$];
    bit [31:0] value;

    for (int k = 0; k < 10; k++) begin
      int row = 8 + 9 * k;
      int mux = k % env.group.cm[m];
      int bit_index = k % env.group.width[m];
      env.soft_flip(m, row, mux, bit_index);
      order.push_back(soft_entry(m, row, mux, bit_index));
    end
    env.log_poll = 0;
    env.configure(1'b1, 1'b0, 0, 64, only(m));
    begin
      bit done;
      env.wait_passes(1, 20000, done);
    end
    env.set_ctrl(1'b0, 1'b0);
    env.cycles(40);
    env.expect_reg(SCR_REG_LOG_COUNT, 8, 32'hFF, "LOG_COUNT");
    env.expect_reg(SCR_REG_LOG_DROPS, 2, 32'hFFFF, "LOG_DROP_COUNT");
    env.expect_reg(SCR_REG_IRQ_STATUS, 32'h10, 32'h10, "IRQ_STATUS.DROP");
    env.check_counters(10, 0, 0, 0, -1);
    // the oldest eight, in walk order
    for (int k = 0; k < 8; k++) begin
      env.read_reg(SCR_REG_LOG_DATA, value);
      void'(env.sb.check(value == scr_log_pack(order[k]),
                         $sformatf("log entry %0d is %s, expected %s", k, scr_log_text(value),
                                   scr_log_text(scr_log_pack(order[k])))));
    end
    env.expect_reg(SCR_REG_LOG_DATA, 0, 32'hFFFF_FFFF, "LOG_DATA when empty");
    env.expect_reg(SCR_REG_LOG_COUNT, 0, 32'hFF, "LOG_COUNT after draining");
  endtask
endclass

// ------------------------------------------------------------- throughput
// Idle functional port, no errors: a pass of N words takes N (RATE + 1)
// cycles plus the drain gap, within the budget of N + 16 at RATE 0.
class hb_scr_throughput extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task measure(int m, int rate);
    int                words = env.group.words(m);
    longint            others = 0;
    longint            starts[$];
    int                position = 0;
    bit                ordered = 1;
    scr_word_address_t order[$];
    scr_walk_pass(env.group, only(m), order);
    env.configure(1'b1, 1'b0, rate, 64, only(m));
    for (int k = 0; k < env.group.memories; k++) if (k != m) others -= env.engine_reads[k];
    while (starts.size() < 3) begin
      @(env.sampled);
      if (env.cycle > 40 * words * (rate + 1) + 100000) break;
      if (!env.engine_now[m] || env.last_engine[m].write) continue;
      if (env.last_engine[m].row == 0 && env.last_engine[m].mux == 0) begin
        starts.push_back(env.cycle);
        position = 0;
      end
      if (starts.size() == 2 && (position >= order.size() ||
                                 env.last_engine[m].row != order[position].row ||
                                 env.last_engine[m].mux != order[position].mux))
        ordered = 0;
      position++;
    end
    env.set_ctrl(1'b0, 1'b0);
    env.cycles(20);
    for (int k = 0; k < env.group.memories; k++) if (k != m) others += env.engine_reads[k];
    void'(env.sb.check(others == 0, $sformatf("%0d reads of disabled memories", others)));
    if (!env.sb.check(starts.size() == 3, $sformatf("memory %0d: fewer than two passes", m)))
      return;
    begin
      longint period = starts[2] - starts[1];
      $display("throughput: memory %0d, %0d words, RATE %0d: pass of %0d cycles", m, words, rate,
               period);
      void'(env.sb.check(period >= words * (rate + 1) && period <= words * (rate + 1) + 16,
                         $sformatf("memory %0d RATE %0d: pass of %0d cycles for %0d words", m,
                                   rate, period, words)));
      void'(env.sb.check(ordered, $sformatf("memory %0d: walk order differs", m)));
    end
  endtask

  // All memories: each change of scrub memory adds the drain gap, within
  // the same budget of 16 cycles per memory.
  task measure_all();
    int     memories = env.group.memories > 4 ? 4 : env.group.memories;
    int     words = 0;
    longint starts[$];
    for (int m = 0; m < memories; m++) words += env.group.words(m);
    env.configure(1'b1, 1'b0, 0, 64, (1 << memories) - 1);
    while (starts.size() < 3 && env.cycle < 4 * words + 200000) begin
      @(env.sampled);
      if (env.engine_now[0] && !env.last_engine[0].write && env.last_engine[0].row == 0 &&
          env.last_engine[0].mux == 0)
        starts.push_back(env.cycle);
    end
    env.set_ctrl(1'b0, 1'b0);
    env.cycles(20);
    if (!env.sb.check(starts.size() == 3, "fewer than two passes over all memories")) return;
    $display("throughput: %0d memories, %0d words, RATE 0: pass of %0d cycles", memories, words,
             starts[2] - starts[1]);
    void'(env.sb.check(starts[2] - starts[1] <= words + 16 * memories,
                       $sformatf("pass of %0d cycles for %0d words in %0d memories",
                                 starts[2] - starts[1], words, memories)));
  endtask

  task body();
    for (int m = 0; m < env.group.memories && m < 4; m++) measure(m, 0);
    measure(2, 3);
    measure_all();
    expect_ready_high();
  endtask
endclass

// ------------------------------------------------------------------ guard
// Saturated traffic on every memory: the guard gives the engine one cycle
// in every STEAL + 1, and with STEAL 0 the walk does not move.
class hb_scr_guard extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int        steal = 15;
    int        m = 2;
    longint    reads;
    longint    window = 3000;
    longint    previous_low = -1;
    bit [31:0] position[2];

    for (int k = 0; k < env.group.memories; k++) env.agents[k].busy = 100;
    env.configure(1'b1, 1'b0, 0, steal, only(m));
    env.cycles(200);
    reads = env.engine_reads[m];
    for (longint k = 0; k < window; k++) begin
      @(env.sampled);
      if (env.vif.fn_ready[m] !== 1'b1) begin
        void'(env.sb.check(previous_low < 0 || env.cycle - previous_low >= steal + 1,
                           $sformatf("ready low at %0d and again at %0d", previous_low,
                                     env.cycle)));
        previous_low = env.cycle;
      end
    end
    reads = env.engine_reads[m] - reads;
    $display("guard: STEAL %0d, %0d engine reads in %0d saturated cycles, longest ready low %0d",
             steal, reads, window, env.agents[m].max_low_run);
    void'(env.sb.check(reads >= window / (steal + 1) - 2 && reads <= window / (steal + 1) + 2,
                       $sformatf("%0d engine reads in %0d cycles with STEAL %0d", reads, window,
                                 steal)));
    void'(env.sb.check(env.agents[m].max_low_run == 1,
                       $sformatf("ready low for %0d cycles in a row", env.agents[m].max_low_run)));

    // guard off
    env.write_reg(SCR_REG_STEAL, 0);
    env.cycles(100);
    env.read_reg(SCR_REG_WALK_POSITION, position[0]);
    reads = env.engine_reads[m];
    env.cycles(1000);
    env.read_reg(SCR_REG_WALK_POSITION, position[1]);
    void'(env.sb.check(position[0] == position[1] && env.engine_reads[m] == reads,
                       "walk moved with STEAL 0 under saturated traffic"));
    env.set_ctrl(1'b0, 1'b0);
  endtask
endclass

// --------------------------------------------------------------- traffic
// Engine idle: random traffic on every memory, every read returns the last
// data written, and ready never falls.
class hb_scr_traffic extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    for (int m = 0; m < env.group.memories; m++) begin
      env.agents[m].busy = rng().range(30, 100);
      env.agents[m].row_high = rng().range(0, 3);
    end
    env.cycles(3000);
    for (int m = 0; m < env.group.memories; m++) begin
      void'(env.sb.check(env.agents[m].low_cycles == 0,
                         $sformatf("memory %0d: ready low with the engine idle", m)));
      void'(env.sb.check(env.agents[m].reads_checked > 100,
                         $sformatf("memory %0d: only %0d reads checked", m,
                                   env.agents[m].reads_checked)));
    end
  endtask
endclass

// --------------------------------------------------------------- log_race
// The log is read without pause while the walk fills it, so pops meet
// pushes. Every entry read is real and none is counted twice.
class hb_scr_log_race extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int        m = 3;
    int        flips = 0;
    int        read = 0;
    int        empty_reads = 0;
    bit [31:0] count;
    bit [31:0] value;
    bit [31:0] drops;
    bit [31:0] soft_count;

    for (int word = 3; word < env.group.words(m); word += 5) begin
      int row = word / env.group.cm[m];
      int mux = word % env.group.cm[m];
      env.soft_flip(m, row, mux, word % env.group.width[m]);
      env.sb.allow_log(soft_entry(m, row, mux, word % env.group.width[m]));
      flips++;
    end
    env.log_poll = 0;
    env.configure(1'b1, 1'b0, 0, 64, only(m));
    for (int k = 0; k < 4000; k++) begin
      env.read_reg(SCR_REG_LOG_COUNT, count);
      if (count[7:0] == 0) begin
        env.read_reg(SCR_REG_PASS_COUNT, value);
        if (value[15:0] > 0) break;
        continue;
      end
      env.read_reg(SCR_REG_LOG_DATA, value);
      if (value[27:24] != m) empty_reads++;
      else env.sb.observed.push_back(value);
      read++;
    end
    env.set_ctrl(1'b0, 1'b0);
    env.cycles(40);
    env.drain_log();
    env.read_reg(SCR_REG_LOG_DROPS, drops);
    env.read_reg(SCR_REG_SOFT_COUNT, soft_count);
    $display("log_race: %0d flips, %0d entries read, %0d drops, %0d read from an empty log",
             flips, env.sb.observed.size(), drops[15:0], empty_reads);
    void'(env.sb.check(empty_reads == 0,
                       $sformatf("%0d LOG_DATA reads returned no entry with LOG_COUNT above 0",
                                 empty_reads)));
    void'(env.sb.check(soft_count[15:0] == flips, $sformatf("SOFT_COUNT %0d for %0d flips",
                                                          soft_count[15:0], flips)));
    void'(env.sb.check(env.sb.observed.size() + drops[15:0] == flips,
                       $sformatf("%0d entries read and %0d dropped for %0d findings",
                                 env.sb.observed.size(), drops[15:0], flips)));
  endtask
endclass

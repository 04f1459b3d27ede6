// =============================================================================
// hb_scr_tests_meet.svh : register writes meeting events in one cycle
// =============================================================================

// ------------------------------------------------------------ clear_event
// One memory is walked at rate 0 on an idle port, so every finding recurs
// once a pass at a fixed cycle. A write or read is placed with its setup
// phase one cycle before, in, or one cycle after an event. A write takes
// effect at the edge that ends its setup phase and a read returns the values
// of its setup phase (interface 1.2), so:
//
//   setup phase   CTRL.CLEAR   W1C of the bit   LOG_DATA, log empty
//   event - 1     counter 1    bit set          0, entry kept
//   event         counter 1    bit set          0, entry kept
//   event + 1     counter 0    bit clear        the entry
//
// Event cycles come from the ports. A finding of a read performed in cycle t
// is counted and logged in cycle t + 6, the cycle of its ECC result, so that
// the entry is in the log in t + 7 (specification 4.3 and 4.4). The reads
// are seen on the macro port. A dropped event is counted in the cycle it is
// on the event port (specification 4.2). The cycle that sets an IRQ_STATUS
// bit, PASS included, is the one before irq is first seen high with only
// that bit enabled.
class hb_scr_clear_event extends hb_scr_test;
  localparam int RESULT_DELAY = 6;

  int     m;
  longint period;
  bit     irq_at[longint];
  int     offsets[3] = '{-1, 0, 1};

  // findings
  int     uncorr_row;
  int     hard_row;
  int     hard_mux;
  int     soft_row;
  int     soft_mux;
  int     hard_bit = 5;
  int     soft_bit = 2;
  longint uncorr_base;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int words;
    select(words);
    pass_cases(words);
    uncorr_cases();
    log_drop_cases();
    event_drop_cases();
    hard_cases();
    soft_cases();
    env.set_ctrl(1'b0, 1'b0);
    env.cycles(40);
  endtask

  // The smallest memory is walked alone.
  task select(output int words);
    words = 1 << 30;
    for (int k = 0; k < env.group.memories; k++)
      if (env.group.words(k) < words && env.group.cm[k] < 16) begin
        words = env.group.words(k);
        m = k;
      end
    uncorr_row = env.group.rows[m] / 4;
    hard_row   = env.group.rows[m] / 2;
    hard_mux   = 1 % env.group.cm[m];
    soft_row   = 3 * env.group.rows[m] / 4;
    soft_mux   = env.group.cm[m] - 1;
    env.log_poll = 0;
    fork
      watch_irq();
    join_none

    env.configure(1'b1, 1'b0, 0, 64, only(m));
  endtask

  // ---------------------------------------------------------------- timing
  task watch_irq();
    forever begin
      @(env.sampled);
      irq_at[env.cycle] = env.vif.irq === 1'b1;
    end
  endtask

  function bit irq_in(longint cycle);
    return irq_at.exists(cycle) && irq_at[cycle];
  endfunction

  // Cycle that sets the next event of one IRQ_STATUS bit, the one before
  // irq is first seen high.
  task next_irq_event(int irq_bit, int limit, output longint event_cycle);
    event_cycle = -1;
    env.write_reg(SCR_REG_IRQ_ENABLE, 32'h1 << irq_bit);
    for (int tries = 0; tries < 4 && event_cycle < 0; tries++) begin
      env.write_reg(SCR_REG_IRQ_STATUS, 32'h1 << irq_bit);
      @(env.sampled);
      if (env.vif.irq === 1'b1) continue;
      for (int k = 0; k < limit; k++) begin
        @(env.sampled);
        if (env.vif.irq === 1'b1) begin
          event_cycle = env.cycle - 1;
          break;
        end
      end
    end
    void'(env.sb.check(event_cycle >= 0, $sformatf("no event of IRQ_STATUS bit %0d", irq_bit)));
  endtask

  // Two events in a row give the phase and the period of a finding.
  task calibrate(int irq_bit, string name, output longint base);
    longint first;
    next_irq_event(irq_bit, 4 * env.group.words(m) + 400, first);
    next_irq_event(irq_bit, 4 * env.group.words(m) + 400, base);
    period = base - first;
    $display("clear_event: %s bit set in cycles %0d and %0d, period %0d", name, first, base,
             period);
  endtask

  // First event of the series at least lead cycles ahead.
  function longint ahead(longint base, int lead = 40);
    longint due = env.vif.cycle + lead;
    if (base >= due) return base;
    return base + ((due - base + period - 1) / period) * period;
  endfunction

  // Cycle of the next scrub read of a word, from the macro port.
  task read_cycle(int row, int mux, int limit, output longint cycle);
    bit seen;
    wait_engine(m, 1'b0, row, mux, 1'b0, limit, seen);
    cycle = seen ? env.cycle : -1;
  endtask

  // Reread of a corrected word: the first read of it after its write-back.
  task reread_cycle(int row, int mux, output longint cycle);
    bit seen;
    cycle = -1;
    wait_engine(m, 1'b1, row, mux, 1'b0, 4 * period, seen);
    if (seen) read_cycle(row, mux, 8, cycle);
  endtask

  // ----------------------------------------------------------------- cases
  // CTRL.CLEAR meets an event of the counter (interface 6.5).
  task clear_at(string name, bit [11:0] counter, longint event_cycle, int offset);
    bit [31:0] value;
    bit [15:0] expected = offset <= 0 ? 1 : 0;
    env.write_at(SCR_REG_CTRL, 32'h9, event_cycle + offset);
    env.read_at(counter, event_cycle + 8, value);
    $display("clear_event: %s, CLEAR at event %0d: counter %0d", name, offset, value[15:0]);
    void'(env.sb.check(value[15:0] == expected, $sformatf(
                       "%s reads %0d after CTRL.CLEAR with its setup phase %0d cycles from the event in cycle %0d, expected %0d",
                       name, value[15:0], offset, event_cycle, expected)));
  endtask

  // A W1C of the bit meets the cycle that sets it: the bit stays set.
  task w1c_at(string name, int irq_bit, longint event_cycle, int offset);
    bit [31:0] value;
    bit        expected = offset <= 0;
    env.write_at(SCR_REG_IRQ_STATUS, 32'h1 << irq_bit, event_cycle + offset);
    env.read_at(SCR_REG_IRQ_STATUS, event_cycle + 6, value);
    $display("clear_event: IRQ_STATUS.%s W1C at event %0d: bit %0d", name, offset,
             value[irq_bit]);
    void'(env.sb.check(value[irq_bit] == expected, $sformatf(
                       "IRQ_STATUS.%s reads %0d after a W1C with its setup phase %0d cycles from the event in cycle %0d, expected %0d",
                       name, value[irq_bit], offset, event_cycle, expected)));
    void'(env.sb.check(irq_in(event_cycle + 2) == expected, $sformatf(
                       "irq %0d in cycle %0d after the W1C of IRQ_STATUS.%s, expected %0d",
                       irq_in(event_cycle + 2), event_cycle + 2, name, expected)));
    if (offset < 0)
      void'(env.sb.check(!irq_in(event_cycle) && irq_in(event_cycle + 1), $sformatf(
                         "irq not low for the one cycle between the W1C and the event of %s",
                         name)));
  endtask

  task w1c_cases(string name, int irq_bit, longint base);
    foreach (offsets[k]) begin
      env.drain_log();
      env.write_reg(SCR_REG_IRQ_ENABLE, 32'h1 << irq_bit);
      w1c_at(name, irq_bit, ahead(base), offsets[k]);
    end
  endtask

  // ------------------------------------------------------------------ PASS
  task pass_cases(int words);
    longint base;
    calibrate(IRQ_PASS, "PASS", base);
    void'(env.sb.check(period == words, $sformatf(
                       "pass of %0d cycles over one memory of %0d words at rate 0", period,
                       words)));
    foreach (offsets[k]) clear_at("PASS_COUNT", SCR_REG_PASS_COUNT, ahead(base), offsets[k]);
    w1c_cases("PASS", IRQ_PASS, base);
  endtask

  // ---------------------------------------------------------------- UNCORR
  // An uncorrectable word is not written back, so it is found every pass.
  task uncorr_setup(output longint irq_base);
    longint read;
    env.soft_flip(m, uncorr_row, 0, 0);
    env.soft_flip(m, uncorr_row, 0, 3);
    env.agents[m].poison[env.agents[m].word_of(uncorr_row, 0)] = 1;
    env.sb.allow_log(uncorr_entry(m, uncorr_row, 0));
    calibrate(IRQ_UNCORR, "UNCORR", irq_base);
    read_cycle(uncorr_row, 0, 2 * period, read);
    uncorr_base = read + RESULT_DELAY;
    $display("clear_event: UNCORR read in cycle %0d, IRQ_STATUS.UNCORR set %0d cycles after its result",
             read, ((irq_base - uncorr_base) % period + period) % period);
  endtask

  task uncorr_cases();
    longint irq_base;
    uncorr_setup(irq_base);
    foreach (offsets[k]) begin
      env.drain_log();
      clear_at("UNCORR_COUNT", SCR_REG_UNCORR_COUNT, ahead(uncorr_base), offsets[k]);
    end
    w1c_cases("UNCORR", IRQ_UNCORR, irq_base);
    env.drain_log();
  endtask

  // ------------------------------------------------------------- full log
  // With the log full the UNCORR entry of every pass is dropped.
  task fill_log();
    bit [31:0] count;
    for (int k = 0; k < 40; k++) begin
      env.read_reg(SCR_REG_LOG_COUNT, count);
      if (count[7:0] == 8) return;
      env.cycles(period / 2);
    end
    env.sb.error($sformatf("log holds %0d entries, not 8", count[7:0]));
  endtask

  task log_drop_cases();
    foreach (offsets[k]) begin
      fill_log();
      clear_at("LOG_DROP_COUNT", SCR_REG_LOG_DROPS, ahead(uncorr_base), offsets[k]);
    end
    env.drain_log();
  endtask

  task log_full_cases();
    bit [31:0] entry = scr_log_pack(uncorr_entry(m, uncorr_row, 0));

    // LOG_DATA read in the cycle of an entry with the log full: the entry is
    // dropped and counted (interface 6.5). A read one cycle earlier makes
    // room for it.
    foreach (offsets[k]) begin
      bit [31:0] drops_before;
      bit [31:0] drops_after;
      bit [31:0] value;
      bit [31:0] count;
      longint    event_cycle;
      bit        dropped = offsets[k] >= 0;
      fill_log();
      env.read_reg(SCR_REG_LOG_DROPS, drops_before);
      event_cycle = ahead(uncorr_base);
      env.read_at(SCR_REG_LOG_DATA, event_cycle + offsets[k], value);
      env.read_at(SCR_REG_LOG_COUNT, event_cycle + 4, count);
      env.read_reg(SCR_REG_LOG_DROPS, drops_after);
      $display("clear_event: LOG_DATA read at entry %0d, log full: %s, %0d held, %0d dropped",
               offsets[k], scr_log_text(value), count[7:0], drops_after[15:0] - drops_before[15:0]);
      void'(env.sb.check(value == entry, $sformatf(
                         "LOG_DATA read %0d cycles from an entry with the log full returns %h, expected %h",
                         offsets[k], value, entry)));
      void'(env.sb.check(count[7:0] == (dropped ? 7 : 8) &&
                         drops_after[15:0] - drops_before[15:0] == 16'(dropped), $sformatf(
                         "LOG_DATA read %0d cycles from an entry with the log full: %0d held, %0d dropped, expected %0d and %0d",
                         offsets[k], count[7:0], drops_after[15:0] - drops_before[15:0],
                         dropped ? 7 : 8, dropped)));
    end
  endtask

  // ------------------------------------------------------------ empty log
  // A LOG_DATA read with its setup phase in the entry's cycle sees the log
  // empty. It returns 0 and the entry stays. No read loses the entry.
  task log_empty_cases();
    bit [31:0] entry = scr_log_pack(uncorr_entry(m, uncorr_row, 0));
    foreach (offsets[k]) begin
      bit [31:0] value;
      bit [31:0] count;
      bit [31:0] held;
      bit [31:0] drops_before;
      bit [31:0] drops_after;
      longint    event_cycle;
      bit        seen = offsets[k] > 0;
      event_cycle = ahead(uncorr_base, 60);
      while (env.cycle < event_cycle - period + 2) @(env.sampled);
      env.drain_log();
      env.read_reg(SCR_REG_LOG_COUNT, held);
      env.read_reg(SCR_REG_LOG_DROPS, drops_before);
      env.read_at(SCR_REG_LOG_DATA, event_cycle + offsets[k], value);
      env.read_at(SCR_REG_LOG_COUNT, event_cycle + 4, count);
      env.read_reg(SCR_REG_LOG_DROPS, drops_after);
      $display("clear_event: LOG_DATA read at entry %0d, log empty: %h, %0d held, %0d dropped",
               offsets[k], value, count[7:0], drops_after[15:0] - drops_before[15:0]);
      void'(env.sb.check(held[7:0] == 0, "log not empty before the case"));
      void'(env.sb.check(value == (seen ? entry : 0) && count[7:0] == (seen ? 0 : 1) &&
                         drops_after[15:0] == drops_before[15:0], $sformatf(
                         "LOG_DATA read %0d cycles from the entry with the log empty returns %h and leaves %0d entries, %0d dropped, expected %h, %0d and 0",
                         offsets[k], value, count[7:0], drops_after[15:0] - drops_before[15:0],
                         seen ? entry : 0, seen ? 0 : 1)));
    end
    env.drain_log();
  endtask

  // --------------------------------------------------------- EVENT_DROP
  // An event outside its memory, placed by the bench.
  task event_drop_cases();
    longint event_cycle;
    longint set_cycle;
    int     lag;
    foreach (offsets[k]) begin
      env.drain_log();
      event_cycle = env.vif.cycle + 30;
      fork
        drop_event(event_cycle);
        clear_at("EVENT_DROP_COUNT", SCR_REG_EVENT_DROPS, event_cycle, offsets[k]);
      join
    end

    // the cycle that sets IRQ_STATUS.DROP
    env.drain_log();
    event_cycle = env.vif.cycle + 30;
    fork
      drop_event(event_cycle);
      next_irq_event(IRQ_DROP, 60, set_cycle);
    join
    lag = int'(set_cycle - event_cycle);
    $display("clear_event: IRQ_STATUS.DROP set %0d cycles after the dropped event", lag);
    foreach (offsets[k]) begin
      env.drain_log();
      event_cycle = env.vif.cycle + 30;
      fork
        drop_event(event_cycle);
        w1c_at("DROP", IRQ_DROP, event_cycle + lag, offsets[k]);
      join
    end
    env.drain_log();
  endtask

  // The driver puts a queued event on the port in the cycle after it is
  // queued. The mux select is out of range.
  task drop_event(longint event_cycle);
    while (env.cycle < event_cycle - 1) @(env.sampled);
    env.send_event(m, env.group.rows[m] - 1, env.group.cm[m]);
  endtask

  // ------------------------------------------------------------------ HARD
  task hard_cases();
    longint irq_base;
    longint reread;
    env.hard_cell(m, hard_row, hard_mux, hard_bit);
    env.sb.allow_log(hard_entry(m, hard_row, hard_mux, hard_bit));
    env.drain_log();
    calibrate(IRQ_HARD, "HARD", irq_base);
    env.drain_log();
    reread_cycle(hard_row, hard_mux, reread);
    $display("clear_event: HARD reread in cycle %0d, IRQ_STATUS.HARD set %0d cycles after its result",
             reread, ((irq_base - reread - RESULT_DELAY) % period + period) % period);
    foreach (offsets[k]) begin
      env.drain_log();
      clear_at("HARD_COUNT", SCR_REG_HARD_COUNT, ahead(reread + RESULT_DELAY), offsets[k]);
    end
    w1c_cases("HARD", IRQ_HARD, irq_base);
    env.drain_log();
  endtask

  // ------------------------------------------------------------------ SOFT
  // The write-back clears a soft error, so every case flips the bit again.
  task soft_cases();
    env.sb.allow_log(soft_entry(m, soft_row, soft_mux, soft_bit));
    foreach (offsets[k]) begin
      longint reread;
      env.drain_log();
      env.soft_flip(m, soft_row, soft_mux, soft_bit);
      reread_cycle(soft_row, soft_mux, reread);
      clear_at("SOFT_COUNT", SCR_REG_SOFT_COUNT, reread + RESULT_DELAY, offsets[k]);
    end
    env.drain_log();
  endtask
endclass

// --------------------------------------------------------- log_read_event
// LOG_DATA reads meeting a new entry, with the log full and with the log
// empty, on the UNCORR word of clear_event.
class hb_scr_log_read_event extends hb_scr_clear_event;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int     words;
    longint irq_base;
    select(words);
    uncorr_setup(irq_base);
    log_full_cases();
    env.drain_log();
    log_empty_cases();
    env.set_ctrl(1'b0, 1'b0);
    env.cycles(40);
  endtask
endclass

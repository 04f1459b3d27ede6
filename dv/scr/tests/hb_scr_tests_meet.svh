// =============================================================================
// hb_scr_tests_meet.svh : register writes meeting events in one cycle
// =============================================================================

// ------------------------------------------------------------ clear_event
// One memory is walked at rate 0 on an idle port. A write acts at the edge
// that ends its setup phase and a read returns the values of its setup
// phase, so with an event counted at the edge that ends cycle E:
//
//   CLEAR setup phase   E - 1   E   E + 1
//   counter reads       1       1   0
//
// and with a status bit set at the edge that ends cycle B, a W1C in B - 1 or
// B leaves it set and one in B + 1 clears it.
//
// E is taken from the ports. A scrub read in cycle t writes its UNCORR entry
// at the end of t + 7. A corrected word is written back in t + 7 and reread
// in t + 8, and the reread's entry is written at the end of t + 15. A count
// changes at the edge that writes or drops its entry, and an event dropped
// while on the event port in cycle c is counted at the end of c + 1. B is
// E + 1 for every bit but PASS, which is set with its count. The pass count
// has no port of its own, so its E is the cycle before irq rises with only
// PASS enabled.
class hb_scr_clear_event extends hb_scr_test;
  localparam int WRITE_BACK   = 7;
  localparam int REREAD       = 8;
  localparam int UNCORR_ENTRY = 7;
  localparam int REREAD_ENTRY = 15;
  localparam int EVENT_COUNT  = 1;

  typedef enum {FIND_PASS, FIND_UNCORR, FIND_HARD, FIND_SOFT} finding_e;

  int     m;
  longint period;
  longint pass_base;
  bit     irq_at[longint];
  bit     event_at[longint];
  int     offsets[3] = '{-1, 0, 1};

  // findings
  int     uncorr_row;
  int     hard_row;
  int     hard_mux;
  int     soft_row;
  int     soft_mux;
  int     hard_bit = 5;
  int     soft_bit = 2;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int words;
    select(words);
    pass_cases(words);
    uncorr_word();
    counter_cases("UNCORR_COUNT", SCR_REG_UNCORR_COUNT, FIND_UNCORR);
    w1c_cases("UNCORR", IRQ_UNCORR, FIND_UNCORR);
    log_drop_cases();
    event_drop_cases();
    hard_cases();
    soft_cases();
    env.set_ctrl(1'b0, 1'b0);
    env.cycles(40);
  endtask

  // The smallest memory is walked alone. A clean pass of N words takes N
  // cycles at rate 0.
  task select(output int words);
    words = 1 << 30;
    for (int k = 0; k < env.group.memories; k++)
      if (env.group.words(k) < words && env.group.cm[k] < 16) begin
        words = env.group.words(k);
        m = k;
      end
    period     = words;
    uncorr_row = env.group.rows[m] / 4;
    hard_row   = env.group.rows[m] / 2;
    hard_mux   = 1 % env.group.cm[m];
    soft_row   = 3 * env.group.rows[m] / 4;
    soft_mux   = env.group.cm[m] - 1;
    env.log_poll = 0;
    fork
      watch_ports();
    join_none

    env.configure(1'b1, 1'b0, 0, 64, only(m));
  endtask

  // ----------------------------------------------------------------- ports
  task watch_ports();
    forever begin
      @(env.sampled);
      irq_at[env.cycle]   = env.vif.irq === 1'b1;
      event_at[env.cycle] = env.vif.event_valid === 1'b1;
    end
  endtask

  function bit irq_in(longint cycle);
    return irq_at.exists(cycle) && irq_at[cycle];
  endfunction

  function bit event_in(longint cycle);
    return event_at.exists(cycle) && event_at[cycle];
  endfunction

  function bit engine_on(int row, int mux);
    return env.engine_now[m] && env.last_engine[m].row == row && env.last_engine[m].mux == mux &&
           !env.last_engine[m].spare_row && !env.last_engine[m].spare_col;
  endfunction

  // Next normal read of a word on the macro port.
  task scrub_read(int row, int mux, output longint cycle);
    bit seen;
    wait_engine(m, 1'b0, row, mux, 1'b0, 2 * period + 100, seen);
    cycle = seen ? env.cycle : -1;
  endtask

  // Scrub read of a corrected word, the last read of it before a write-back.
  // Returns in the cycle of the reread.
  task fixed_read(int row, int mux, output longint read);
    longint last   = -1;
    longint write  = -1;
    longint reread = -1;
    for (int k = 0; k < 3 * period + 100 && reread < 0; k++) begin
      @(env.sampled);
      if (!engine_on(row, mux)) continue;
      if (env.last_engine[m].write) begin
        if (last >= 0) write = env.cycle;
      end else if (write >= 0) reread = env.cycle;
      else last = env.cycle;
    end
    read = last;
    void'(env.sb.check(reread >= 0, $sformatf(
                       "memory %0d row %0d mux %0d: no scrub read, write-back and reread", m, row,
                       mux)));
    if (reread < 0) return;
    void'(env.sb.check(write == last + WRITE_BACK && reread == last + REREAD, $sformatf(
                       "memory %0d row %0d mux %0d: scrub read in cycle %0d, write-back in %0d and reread in %0d, expected %0d and %0d on an idle port",
                       m, row, mux, last, write, reread, last + WRITE_BACK, last + REREAD)));
  endtask

  // Cycle that sets the next event of one IRQ_STATUS bit, the one before
  // irq is first seen high with only that bit enabled.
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

  // First pass end at least lead cycles ahead.
  function longint ahead(longint base, int lead = 40);
    longint due = env.vif.cycle + lead;
    if (base >= due) return base;
    return base + ((due - base + period - 1) / period) * period;
  endfunction

  // Cycle E of the next event of a finding. A soft error is flipped in
  // first, just after an edge, so the read that finds it is seen.
  task next_event(finding_e finding, output longint event_cycle);
    longint read;
    case (finding)
      FIND_PASS: event_cycle = ahead(pass_base);
      FIND_UNCORR: begin
        scrub_read(uncorr_row, 0, read);
        event_cycle = read + UNCORR_ENTRY;
      end
      FIND_HARD: begin
        fixed_read(hard_row, hard_mux, read);
        event_cycle = read + REREAD_ENTRY;
      end
      default: begin
        @(posedge env.vif.clk);
        #1 env.soft_flip(m, soft_row, soft_mux, soft_bit);
        fixed_read(soft_row, soft_mux, read);
        event_cycle = read + REREAD_ENTRY;
      end
    endcase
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

  task counter_cases(string name, bit [11:0] counter, finding_e finding);
    foreach (offsets[k]) begin
      longint event_cycle;
      env.drain_log();
      next_event(finding, event_cycle);
      clear_at(name, counter, event_cycle, offsets[k]);
    end
  endtask

  // A W1C of the bit meets the cycle that sets it: the bit stays set.
  task w1c_at(string name, int irq_bit, longint set_cycle, int offset);
    bit [31:0] value;
    bit        expected = offset <= 0;
    env.write_at(SCR_REG_IRQ_STATUS, 32'h1 << irq_bit, set_cycle + offset);
    env.read_at(SCR_REG_IRQ_STATUS, set_cycle + 6, value);
    $display("clear_event: IRQ_STATUS.%s W1C at event %0d: bit %0d", name, offset,
             value[irq_bit]);
    void'(env.sb.check(value[irq_bit] == expected, $sformatf(
                       "IRQ_STATUS.%s reads %0d after a W1C with its setup phase %0d cycles from the edge that ends cycle %0d, expected %0d",
                       name, value[irq_bit], offset, set_cycle, expected)));
    void'(env.sb.check(irq_in(set_cycle + 2) == expected, $sformatf(
                       "irq %0d in cycle %0d after the W1C of IRQ_STATUS.%s, expected %0d",
                       irq_in(set_cycle + 2), set_cycle + 2, name, expected)));
    if (offset < 0)
      void'(env.sb.check(!irq_in(set_cycle) && irq_in(set_cycle + 1), $sformatf(
                         "irq not low in cycle %0d and high in %0d around the event of %s",
                         set_cycle, set_cycle + 1, name)));
  endtask

  task w1c_cases(string name, int irq_bit, finding_e finding);
    foreach (offsets[k]) begin
      longint event_cycle;
      env.drain_log();
      env.write_reg(SCR_REG_IRQ_ENABLE, 32'h1 << irq_bit);
      next_event(finding, event_cycle);
      w1c_at(name, irq_bit, finding == FIND_PASS ? event_cycle : event_cycle + 1, offsets[k]);
    end
  endtask

  // ------------------------------------------------------------------ PASS
  task pass_cases(int words);
    longint first;
    next_irq_event(IRQ_PASS, 4 * words + 400, first);
    next_irq_event(IRQ_PASS, 4 * words + 400, pass_base);
    $display("clear_event: PASS counted at the end of cycles %0d and %0d", first, pass_base);
    void'(env.sb.check(pass_base - first == words, $sformatf(
                       "pass of %0d cycles over one memory of %0d words at rate 0",
                       pass_base - first, words)));
    foreach (offsets[k]) clear_at("PASS_COUNT", SCR_REG_PASS_COUNT, ahead(pass_base), offsets[k]);
    w1c_cases("PASS", IRQ_PASS, FIND_PASS);
  endtask

  // ---------------------------------------------------------------- UNCORR
  // An uncorrectable word is not written back, so it is found every pass.
  function void uncorr_word();
    env.soft_flip(m, uncorr_row, 0, 0);
    env.soft_flip(m, uncorr_row, 0, 3);
    env.agents[m].poison[env.agents[m].word_of(uncorr_row, 0)] = 1;
    env.sb.allow_log(uncorr_entry(m, uncorr_row, 0));
  endfunction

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
      longint event_cycle;
      fill_log();
      next_event(FIND_UNCORR, event_cycle);
      clear_at("LOG_DROP_COUNT", SCR_REG_LOG_DROPS, event_cycle, offsets[k]);
    end
    env.drain_log();
  endtask

  // ------------------------------------------------------------ EVENT_DROP
  // An event whose mux select is out of range, on the port in a planned
  // cycle.
  task event_drop_cases();
    foreach (offsets[k]) begin
      longint port_cycle;
      env.drain_log();
      port_cycle = env.vif.cycle + 30;
      fork
        drop_event(port_cycle);
        clear_at("EVENT_DROP_COUNT", SCR_REG_EVENT_DROPS, port_cycle + EVENT_COUNT, offsets[k]);
      join
      check_event(port_cycle);
    end

    foreach (offsets[k]) begin
      longint port_cycle;
      env.drain_log();
      env.write_reg(SCR_REG_IRQ_ENABLE, 32'h1 << IRQ_DROP);
      port_cycle = env.vif.cycle + 30;
      fork
        drop_event(port_cycle);
        w1c_at("DROP", IRQ_DROP, port_cycle + EVENT_COUNT + 1, offsets[k]);
      join
      check_event(port_cycle);
    end
    env.drain_log();
  endtask

  // The driver puts a queued event on the port in the cycle after it is
  // queued.
  task drop_event(longint port_cycle);
    while (env.cycle < port_cycle - 1) @(env.sampled);
    env.send_event(m, env.group.rows[m] - 1, env.group.cm[m]);
  endtask

  function void check_event(longint port_cycle);
    void'(env.sb.check(event_in(port_cycle) && !event_in(port_cycle - 1) &&
                       !event_in(port_cycle + 1), $sformatf(
                       "dropped event not on s_event_valid in cycle %0d alone", port_cycle)));
  endfunction

  // ------------------------------------------------------------------ HARD
  task hard_cases();
    env.hard_cell(m, hard_row, hard_mux, hard_bit);
    env.sb.allow_log(hard_entry(m, hard_row, hard_mux, hard_bit));
    counter_cases("HARD_COUNT", SCR_REG_HARD_COUNT, FIND_HARD);
    w1c_cases("HARD", IRQ_HARD, FIND_HARD);
    env.drain_log();
  endtask

  // ------------------------------------------------------------------ SOFT
  // The write-back clears a soft error, so every case flips the bit again.
  task soft_cases();
    env.sb.allow_log(soft_entry(m, soft_row, soft_mux, soft_bit));
    counter_cases("SOFT_COUNT", SCR_REG_SOFT_COUNT, FIND_SOFT);
    env.drain_log();
  endtask
endclass

// --------------------------------------------------------- log_read_event
// LOG_DATA reads with their setup phase in the cycle at whose end the
// UNCORR entry of clear_event is written, the cycle before and the cycle
// after. With the log full the entry is dropped unless a read one cycle
// earlier made room. With the log empty only the read after that cycle sees
// the entry.
class hb_scr_log_read_event extends hb_scr_clear_event;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int words;
    select(words);
    uncorr_word();
    log_full_cases();
    env.drain_log();
    log_empty_cases();
    env.set_ctrl(1'b0, 1'b0);
    env.cycles(40);
  endtask

  task log_full_cases();
    bit [31:0] entry = scr_log_pack(uncorr_entry(m, uncorr_row, 0));
    foreach (offsets[k]) begin
      bit [31:0] drops_before;
      bit [31:0] drops_after;
      bit [31:0] value;
      bit [31:0] count;
      longint    read;
      longint    entry_cycle;
      bit        dropped = offsets[k] >= 0;
      fill_log();
      scrub_read(uncorr_row, 0, read);
      entry_cycle = read + UNCORR_ENTRY;
      env.read_at(SCR_REG_LOG_DROPS, read + 1, drops_before);
      env.read_at(SCR_REG_LOG_DATA, entry_cycle + offsets[k], value);
      env.read_at(SCR_REG_LOG_COUNT, entry_cycle + 4, count);
      env.read_reg(SCR_REG_LOG_DROPS, drops_after);
      $display("log_read_event: LOG_DATA read at entry %0d, log full: %s, %0d held, %0d dropped",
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

  // The log is drained after one pass's entry and the case runs on the
  // next pass.
  task log_empty_cases();
    bit [31:0] entry = scr_log_pack(uncorr_entry(m, uncorr_row, 0));
    foreach (offsets[k]) begin
      bit [31:0] value;
      bit [31:0] count;
      bit [31:0] held;
      bit [31:0] drops_before;
      bit [31:0] drops_after;
      longint    read;
      longint    entry_cycle;
      bit        seen = offsets[k] > 0;
      scrub_read(uncorr_row, 0, read);
      while (env.cycle < read + UNCORR_ENTRY + 2) @(env.sampled);
      env.drain_log();
      env.read_reg(SCR_REG_LOG_COUNT, held);
      env.read_reg(SCR_REG_LOG_DROPS, drops_before);
      scrub_read(uncorr_row, 0, read);
      entry_cycle = read + UNCORR_ENTRY;
      env.read_at(SCR_REG_LOG_DATA, entry_cycle + offsets[k], value);
      env.read_at(SCR_REG_LOG_COUNT, entry_cycle + 4, count);
      env.read_reg(SCR_REG_LOG_DROPS, drops_after);
      $display("log_read_event: LOG_DATA read at entry %0d, log empty: %h, %0d held, %0d dropped",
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
endclass

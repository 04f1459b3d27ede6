// =============================================================================
// hb_scr_tests_random.svh : random traffic with random soft and hard errors
// =============================================================================

class hb_scr_random extends hb_scr_test;
  scr_cell_t hard_cells[$];

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    env.random_chain(30);
    env.log_period = 48;
  endfunction

  // One stuck cell in an unused spare row or spare column of some memories.
  // A stuck cell in a spare in use would be one more hard cell.
  function void spare_faults(int memories);
    for (int m = 0; m < memories; m++) begin
      int entry;
      if (!rng().chance(50)) continue;
      if (env.group.sr[m] > 0 && rng().chance(50)) begin
        entry = rng().below(env.group.sr[m]);
        if (!env.row_live(m, entry))
          env.spare_fault(m, AREA_ROW_CELL, entry, rng().below(env.group.columns(m)));
      end else if (env.group.sc[m] > 0) begin
        entry = rng().below(env.group.sc[m]);
        if (!env.col_live(m, entry))
          env.spare_fault(m, AREA_COL_CELL, rng().below(env.group.rows[m]), entry);
      end
    end
  endfunction

  // A word is a candidate when it is clean and no faulty cell lies on its
  // path, so a new error never makes it uncorrectable.
  function bit clean_word(int m, int row, int mux);
    int index[$];
    srams[m].word_cells(row, mux, index);
    foreach (index[k]) if (srams[m].is_victim[index[k]]) return 0;
    return env.decode_word(m, row, mux).kind == CLASS_CLEAN;
  endfunction

  task body();
    int        memories = env.group.memories > 4 ? 4 : env.group.memories;
    int        duration = 24000;
    int        hard_left = 6;
    int        focus[16];
    bit        done;
    bit [31:0] value;

    // Half of the memories take their traffic and their hard cells in a few
    // rows, so copies meet functional writes.
    spare_faults(memories);
    for (int m = 0; m < memories; m++) begin
      env.agents[m].busy   = rng().range(5, 60);
      env.agents[m].writes = rng().range(20, 80);
      focus[m] = rng().chance(50) ? rng().below(env.group.rows[m] - 4) : -1;
      if (focus[m] >= 0) begin
        env.agents[m].row_low  = focus[m];
        env.agents[m].row_high = focus[m] + 3;
      end
    end
    env.configure(1'b1, 1'b1, rng().below(2), rng().range(8, 64), (1 << memories) - 1);

    for (int t = 0; t < duration; t += 150) begin
      int m = rng().below(memories);
      int row = focus[m] >= 0 && rng().chance(50) ? focus[m] + rng().below(4) :
          rng().below(env.group.rows[m]);
      int mux = rng().below(env.group.cm[m]);
      int bit_index = rng().below(env.group.width[m]);
      env.cycles(150);
      if (!clean_word(m, row, mux)) continue;
      if (hard_left > 0 && rng().chance(12)) begin
        env.hard_cell(m, row, mux, bit_index);
        hard_cells.push_back('{m, row, column(m, mux, bit_index)});
        env.sb.allow_log(hard_entry(m, row, mux, bit_index));
        env.sb.allow_log(hard_entry(m, row, mux, bit_index, 1'b1));
        hard_left--;
      end else begin
        env.soft_flip(m, row, mux, bit_index);
        if (rng().chance(30)) env.send_event(m, row, mux);
      end
      env.sb.allow_log(soft_entry(m, row, mux, bit_index));
      env.sb.allow_log(soft_entry(m, row, mux, bit_index, 1'b1));
    end

    // two last passes with repair off fix the soft errors left
    for (int m = 0; m < memories; m++) env.agents[m].busy = 0;
    env.set_ctrl(1'b1, 1'b0);
    env.read_reg(SCR_REG_PASS_COUNT, value);
    env.wait_passes(value[15:0] + 2, 200000, done);
    env.set_ctrl(1'b0, 1'b0);
    env.cycles(40);
    env.drain_log();
    replay();
    env.read_reg(SCR_REG_LOG_DROPS, value);
    void'(env.sb.check(value[15:0] == 0, "log entries dropped while polled"));
    check_counts();
  endtask

  // With no entry dropped, each counter equals the entries of its type.
  task check_counts();
    int count[16];
    foreach (env.sb.observed[k]) count[env.sb.observed[k][31:28]]++;
    env.check_counters(count[LOG_SOFT], count[LOG_HARD], count[LOG_UNCORR], count[LOG_REPAIR],
                       -1);
  endtask

  // Every outcome entry is allowed once it is checked here. REPAIR entries
  // are applied to the model in log order, which must keep every rule. The
  // last pass turns repair off, which may abort a repair in progress.
  function void replay();
    int repairs = 0;
    foreach (env.sb.observed[k]) begin
      scr_log_t entry = scr_log_unpack(env.sb.observed[k]);
      if (entry.kind == LOG_REPAIR) begin
        bit column_kind = entry.detail[3];
        int index = entry.detail & 7;
        int line = column_kind ? entry.column : entry.row;
        bit covers = 0;
        foreach (hard_cells[h])
          if (hard_cells[h].memory == entry.memory &&
              (column_kind ? hard_cells[h].column == line : hard_cells[h].row == line))
            covers = 1;
        void'(env.sb.check(covers, $sformatf("%s covers no hard cell",
                                             scr_log_text(env.sb.observed[k]))));
        void'(env.sb.check(!env.alloc.spare_fails(entry.memory, column_kind, index),
                           $sformatf("%s enables a spare that fails its test",
                                     scr_log_text(env.sb.observed[k]))));
        void'(env.sb.check(!(column_kind ? env.alloc.bad_col[entry.memory][index] :
                                          env.alloc.bad_row[entry.memory][index]),
                           $sformatf("%s enables a spare marked bad",
                                     scr_log_text(env.sb.observed[k]))));
        void'(env.sb.check(index < (column_kind ? env.group.sc[entry.memory] :
                                                 env.group.sr[entry.memory]) &&
                           !(column_kind ? env.alloc.col_enabled(entry.memory, index) :
                                           env.alloc.row_enabled(entry.memory, index)) &&
                           !(column_kind ? env.alloc.col_repaired(entry.memory, line) :
                                           env.alloc.row_repaired(entry.memory, line)),
                           $sformatf("%s breaks an allocation rule",
                                     scr_log_text(env.sb.observed[k]))));
        env.alloc.set_entry(entry.memory, column_kind ? KIND_COLUMN : KIND_ROW, index, 1'b1,
                            line);
        env.sb.allow_log(entry);
        repairs++;
      end else if (entry.kind == LOG_SPARE_BAD) begin
        bit column_kind = entry.detail[3];
        int index = entry.detail & 7;
        void'(env.sb.check(env.alloc.spare_fails(entry.memory, column_kind, index),
                           $sformatf("%s for a spare that passes its test",
                                     scr_log_text(env.sb.observed[k]))));
        if (column_kind) env.alloc.bad_col[entry.memory][index] = 1;
        else env.alloc.bad_row[entry.memory][index] = 1;
        env.sb.allow_log(entry);
      end else if (entry.kind == LOG_NO_SPARE) env.sb.allow_log(entry);
      else if (entry.kind == LOG_ABORT && (entry.detail & 7) == WHY_REPAIR_OFF)
        env.sb.allow_log(entry);
    end
    $display("random: %0d hard cells, %0d repairs, %0d log entries", hard_cells.size(), repairs,
             env.sb.observed.size());
  endfunction
endclass

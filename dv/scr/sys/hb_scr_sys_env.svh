// =============================================================================
// hb_scr_sys_env.svh : system environment, engine registers and checks
// =============================================================================

// STATUS fields of the engine
localparam int STATUS_REPAIR_BUSY   = 1;
localparam int STATUS_CHAIN_REQUEST = 2;
localparam int STATUS_CHAIN_GRANT   = 3;

class hb_scr_sys_env extends hb_env;
  virtual hb_scr_sys_if sys;
  virtual hb_tb_if      scr_vif;
  hb_apb_driver         scr_apb;
  hb_scr_group          group;
  hb_scr_alloc_model    model;
  hb_scr_fn_agent       agents[4];
  bit [31:0]            logged[$];

  function new(virtual hb_tb_if vif, virtual hb_tb_if scr_vif, virtual hb_scr_sys_if sys,
               hb_build_cfg build, string test, int seed);
    super.new(vif, build, test, seed);
    this.sys     = sys;
    this.scr_vif = scr_vif;
    sb.build     = "system";
    scr_apb      = new(scr_vif);
    group        = new("small");
    model        = new(group);
    for (int m = 0; m < group.memories; m++)
      agents[m] = new(sys, sb, m, group.width[m], group.rows[m], group.cm[m], group.word_bits,
                      group.addr_bits, seed);
    sys.event_valid  = 1'b0;
    sys.event_memory = '0;
    sys.event_addr   = '0;
    sys.fn_ce        = '0;
    sys.fn_we        = '0;
  endfunction

  // ---------------------------------------------------------------- agents
  task start_agents();
    foreach (agents[m]) begin
      automatic hb_scr_fn_agent agent = agents[m];
      fork
        agent.run();
      join_none
    end
  endtask

  function void traffic(bit running, int load = 40, int write_share = 30);
    foreach (agents[m]) begin
      agents[m].running     = running;
      agents[m].load        = load;
      agents[m].write_share = write_share;
    end
  endfunction

  task wait_agent(int m, int limit = 200000);
    int waited = 0;
    while (agents[m].busy() && waited < limit) begin
      cycles(1);
      waited++;
    end
    stop_on_hang(!agents[m].busy(), $sformatf("memory %0d directed accesses done", m));
  endtask

  // ---------------------------------------------------------- engine port
  task scr_write(bit [11:0] address, bit [31:0] data);
    bit [31:0] unused;
    bit        error;
    bit        completed;
    scr_apb.transfer(1'b1, address, data, 4'hF, unused, error, completed);
    void'(sb.check(completed, $sformatf("engine write to 0x%03h completed", address)));
    void'(sb.compare(error, 0, $sformatf("PSLVERR of engine write to 0x%03h", address)));
  endtask

  task scr_read(bit [11:0] address, output bit [31:0] data);
    bit error;
    bit completed;
    scr_apb.transfer(1'b0, address, 32'h0, 4'h0, data, error, completed);
    void'(sb.check(completed, $sformatf("engine read of 0x%03h completed", address)));
    void'(sb.compare(error, 0, $sformatf("PSLVERR of engine read of 0x%03h", address)));
  endtask

  task scr_control(bit scrub, bit repair);
    scr_write(SCR_REG_CTRL, (32'(scrub) << CTRL_SCRUB_EN) | (32'(repair) << CTRL_REPAIR_EN));
  endtask

  task scr_status(output bit [31:0] status);
    scr_read(SCR_REG_STATUS, status);
  endtask

  task drain_log();
    bit [31:0] count;
    bit [31:0] entry;
    scr_read(SCR_REG_LOG_COUNT, count);
    repeat (count[7:0]) begin
      scr_read(SCR_REG_LOG_DATA, entry);
      logged.push_back(entry);
      sb.note($sformatf("log %s", scr_log_text(entry)));
    end
  endtask

  // end of the current or next repair
  task wait_repair_end(int limit, output bit [31:0] result);
    bit [31:0] pending;
    bit [31:0] status;
    int        waited = 0;
    forever begin
      scr_read(SCR_REG_IRQ_STATUS, pending);
      if (pending[IRQ_REPAIRED] || pending[IRQ_REPAIR_FAIL]) begin
        scr_status(status);
        if (!status[STATUS_REPAIR_BUSY]) break;
      end
      stop_on_hang(waited < limit, $sformatf("repair ended within %0d cycles", limit));
      cycles(64);
      waited += 64;
    end
    scr_write(SCR_REG_IRQ_STATUS, (32'd1 << IRQ_REPAIRED) | (32'd1 << IRQ_REPAIR_FAIL));
    scr_read(SCR_REG_REPAIR_RESULT, result);
    sb.note($sformatf("repair ended after about %0d cycles, REPAIR_RESULT 0x%08h", waited, result));
  endtask

  // chain released
  task wait_release(int limit = 200000);
    bit [31:0] status;
    int        waited = 0;
    forever begin
      scr_status(status);
      if (!status[STATUS_CHAIN_REQUEST] && !status[STATUS_REPAIR_BUSY]) break;
      stop_on_hang(waited < limit, "engine released the chain");
      cycles(32);
      waited += 32;
    end
  endtask

  task wait_shifts(longint count, int limit = 400000);
    int waited = 0;
    while (sys.shifts < count && waited < limit) begin
      cycles(1);
      waited++;
    end
    stop_on_hang(sys.shifts >= count, $sformatf("chain reached shift %0d", count));
  endtask

  // -------------------------------------------------------------- resets
  // all resets, traffic stopped
  task common_reset(int length = 8);
    traffic(1'b0);
    @(posedge vif.clk);
    #1;
    vif.rst_n       = 1'b0;
    scr_vif.rst_n   = 1'b0;
    sys.macro_rst_n = 1'b0;
    apb.idle();
    scr_apb.idle();
    for (int m = 0; m < group.memories; m++) srams[m].randomize_chain();
    cycles(length);
    #1;
    vif.rst_n       = 1'b1;
    scr_vif.rst_n   = 1'b1;
    sys.macro_rst_n = 1'b1;
  endtask

  // controller reset alone, with the shift count at its first cycle
  task controller_reset(int length, output longint shifts);
    @(posedge vif.clk);
    #1 vif.rst_n = 1'b0;
    shifts = sys.shifts;
    apb.idle();
    cycles(length);
    #1 vif.rst_n = 1'b1;
  endtask

  // access taken on every memory
  function void check_first_cycle(longint cycle, string what);
    foreach (agents[m])
      void'(sb.check(agents[m].took(cycle), $sformatf(
                     "memory %0d functional access taken in cycle %0d, the first after %s", m,
                     cycle, what)));
  endfunction

  // After the controller's reset the grant falls only in the first cycle
  // after it, so a hold on s_fn_ready of memory m, the memory under repair,
  // can still be in force in that cycle. Every other memory takes its access
  // there. Memory m takes it, or holds it in a ready-low run of at most
  // `bound` cycles and takes it in the cycle after the run. The count of
  // held cycles of memory m from the given cycle on is returned.
  function int check_first_cycle_held(longint cycle, int m, int bound, string what);
    longint first;
    longint last;
    int     run;
    foreach (agents[k]) begin
      if (k == m) continue;
      void'(sb.check(agents[k].took(cycle), $sformatf(
                     "memory %0d functional access taken in cycle %0d, the first after %s", k,
                     cycle, what)));
    end
    if (agents[m].took(cycle)) return 0;
    run = agents[m].held_run(cycle, first, last);
    sb.note($sformatf(
            "memory %0d access in cycle %0d, the first after %s, held in cycles %0d to %0d", m,
            cycle, what, first, last));
    void'(sb.check(run > 0, $sformatf(
                   "memory %0d functional access in cycle %0d neither taken nor held", m, cycle)));
    void'(sb.check(run <= bound, $sformatf(
                   "memory %0d ready low for %0d cycles around cycle %0d, bound %0d", m, run,
                   cycle, bound)));
    void'(sb.check(agents[m].took(last + 1), $sformatf(
                   "memory %0d held access taken in cycle %0d, when ready rose", m, last + 1)));
    return int'(last - cycle + 1);
  endfunction

  // ------------------------------------------------------------ memories
  function void write_cells(int m, int row, int mux, scr_word_t word);
    hb_sram_model macro = srams[m];
    for (int b = 0; b < group.width[m]; b++) begin
      int index = macro.cell_index(AREA_MAIN, row, macro.column_of(mux, b));
      macro.good[index]   = word[b];
      macro.actual[index] = word[b];
    end
  endfunction

  // codewords straight into the macro models
  function void preload();
    for (int m = 0; m < group.memories; m++) begin
      agents[m].forget();
      for (int row = 0; row < group.rows[m]; row++)
        for (int mux = 0; mux < group.cm[m]; mux++) begin
          scr_word_t word = agents[m].random_codeword();
          write_cells(m, row, mux, word);
          agents[m].shadow[agents[m].address(row, mux)] = word;
        end
    end
  endfunction

  // stuck-at cell against the stored bit
  function void inject_hard(int m, int row, int mux, int bit_index, output bit value);
    int address = agents[m].address(row, mux);
    value = !agents[m].shadow[address][bit_index];
    srams[m].stuck_at(AREA_MAIN, row, srams[m].column_of(mux, bit_index), value);
    agents[m].protect[address] = 1'b1;
    sb.note($sformatf("stuck-at-%0d at memory %0d row %0d mux %0d bit %0d (column %0d)", value, m,
                      row, mux, bit_index, srams[m].column_of(mux, bit_index)));
  endfunction

  function void line_words(int m, bit column_kind, int line, ref int words[$]);
    words.delete();
    if (column_kind)
      for (int row = 0; row < group.rows[m]; row++)
        words.push_back(agents[m].address(row, group.mux_of(m, line)));
    else for (int mux = 0; mux < group.cm[m]; mux++) words.push_back(agents[m].address(line, mux));
  endfunction

  function void forget_words(int m, int words[$]);
    foreach (words[k]) begin
      agents[m].shadow.delete(words[k]);
      agents[m].exact.delete(words[k]);
    end
  endfunction

  // Every word is written and read back with no error allowed. Bit
  // avoid_bit of the word at avoid_address never gets avoid_value, so a
  // stuck cell there would show.
  task rewrite_exact(int m, int words[$], int avoid_address = -1, int avoid_bit = 0,
                     bit avoid_value = 0);
    int checked = agents[m].reads_checked;
    foreach (words[k]) begin
      hb_scr_access_t access;
      access.write   = 1'b1;
      access.address = words[k];
      do access.data = agents[m].random_codeword();
      while (words[k] == avoid_address && access.data[avoid_bit] == avoid_value);
      agents[m].script.push_back(access);
      agents[m].exact[words[k]] = 1'b1;
    end
    foreach (words[k]) agents[m].script.push_back('{1'b0, words[k], '0});
    wait_agent(m);
    void'(sb.check(agents[m].reads_checked - checked >= words.size(), $sformatf(
                   "memory %0d: %0d line reads checked", m, agents[m].reads_checked - checked)));
  endtask

  // ---------------------------------------------------------------- chain
  function void check_chain(string when);
    for (int m = 0; m < group.memories; m++) begin
      void'(sb.check(same_bits(srams[m].shift_reg, model.segment[m]), $sformatf(
                     "%s: memory %0d chain %s, expected %s", when, m,
                     srams[m].chain_text(srams[m].shift_reg),
                     srams[m].chain_text(model.segment[m]))));
      void'(sb.check(same_bits(srams[m].active_reg, model.segment[m]), $sformatf(
                     "%s: memory %0d active repair %s, expected %s", when, m,
                     srams[m].chain_text(srams[m].active_reg),
                     srams[m].chain_text(model.segment[m]))));
    end
  endfunction

  function void clear_model_chain();
    for (int m = 0; m < group.memories; m++)
      foreach (model.segment[m][k]) model.segment[m][k] = 1'b0;
  endfunction

  // line served by the chosen spare
  function void check_in_use(int m, scr_repair_t repair);
    if (repair.kind == KIND_COLUMN)
      void'(sb.compare(srams[m].col_entry[repair.line], repair.entry, $sformatf(
                       "memory %0d column %0d served by spare column", m, repair.line)));
    else
      void'(sb.compare(srams[m].row_entry[repair.line], repair.entry, $sformatf(
                       "memory %0d row %0d served by spare row", m, repair.line)));
  endfunction

  // The specification gives ENTRY only for a completed repair.
  function void check_result(bit [31:0] result, scr_repair_t want, int expected_result);
    void'(sb.compare(result[3:0], expected_result, "REPAIR_RESULT.RESULT"));
    void'(sb.compare(result[7:4], want.memory, "REPAIR_RESULT.MEMORY"));
    void'(sb.compare(result[8], want.kind == KIND_COLUMN, "REPAIR_RESULT.COLUMN"));
    void'(sb.compare(result[25:16], want.line, "REPAIR_RESULT.LINE"));
    if (expected_result == RESULT_REPAIRED) begin
      void'(sb.compare(result[11:9], want.entry, "REPAIR_RESULT.ENTRY"));
      void'(sb.compare(result[31], 0, "REPAIR_RESULT.CHECK_FAIL"));
    end
  endfunction

  function bit [31:0] hard_entry(int m, int row, int column);
    return scr_log_pack(scr_log(LOG_HARD, m, row, column, 0));
  endfunction

  function bit [31:0] line_entry(int kind, scr_repair_t repair, int detail);
    return scr_log_pack(scr_log(kind, repair.memory, repair.kind == KIND_ROW ? repair.line : 0,
                                repair.kind == KIND_COLUMN ? repair.line : 0,
                                (repair.kind == KIND_COLUMN ? 8 : 0) | detail));
  endfunction

  // The walk can find the hard cell again before the repair ends, so its
  // HARD entry may repeat.
  function void check_log(bit [31:0] hard, bit [31:0] expected[$], string when);
    int next = 0;
    int hards = 0;
    foreach (logged[k]) begin
      if (logged[k] == hard) begin
        hards++;
        continue;
      end
      if (next < expected.size() && logged[k] == expected[next]) begin
        void'(sb.check(hards > 0 || expected[next][31:28] != LOG_REPAIR, $sformatf(
                       "%s: REPAIR logged after the HARD entry", when)));
        next++;
        continue;
      end
      void'(sb.check(0, $sformatf("%s: unexpected log entry %s", when, scr_log_text(logged[k]))));
    end
    void'(sb.check(hards > 0, $sformatf("%s: HARD entry %s logged", when, scr_log_text(hard))));
    for (int k = next; k < expected.size(); k++)
      void'(sb.check(0, $sformatf("%s: missing log entry %s", when, scr_log_text(expected[k]))));
    logged.delete();
  endfunction

  // --------------------------------------------------------------- verdict
  function void finish();
    foreach (agents[m])
      sb.note($sformatf({"memory %0d: %0d reads checked (%0d with one bit corrected), ",
                         "%0d writes, %0d cycles held by ready"}, m, agents[m].reads_checked,
                        agents[m].reads_corrected, agents[m].writes_taken, agents[m].ready_low));
    check_models("end of test");
    sb.report();
  endfunction
endclass

// =============================================================================
// hb_scr_env.svh : scrub engine testbench environment
// =============================================================================

typedef struct {
  longint    cycle;
  int        memory;
  bit        write;
  int        row;
  int        mux;
  bit        spare_row;
  bit        spare_col;
  scr_word_t data;
} hb_scr_access_t;

class hb_scr_env;
  virtual hb_scr_tb_if vif;
  hb_scr_group         group;
  hb_rng               rng;
  hb_scr_scoreboard    sb;
  hb_scr_apb           apb;
  hb_scr_alloc_model   alloc;
  hb_scr_agent         agents[16];
  string               build;
  string               test;
  int                  seed;

  // engine accesses seen on the macro ports
  bit                  engine_now [16];
  hb_scr_access_t      last_engine[16];
  longint              engine_reads [16];
  longint              engine_writes[16];
  longint              spare_accesses[16];
  hb_scr_access_t      trace[$];
  bit                  record;

  // repair chain
  longint              update_cycles[$];
  longint              request_rise;
  longint              request_fall;
  longint              shifts;
  bit                  previous_request;

  // events
  bit [17:0]           events[$];
  longint              cycle;
  event                sampled;
  bit                  log_poll;
  semaphore            log_lock;
  bit [31:0]           irq_enable = 32'hFF;
  bit                  exact_contents;
  int                  log_period = 200;

  function new(virtual hb_scr_tb_if vif, string build, string test, int seed);
    this.vif   = vif;
    this.build = build;
    this.test  = test;
    this.seed  = seed;
    group      = new(build);
    rng        = new(longint'(seed) * 64'd7919 + 64'd3);
    sb         = new();
    apb        = new(vif);
    alloc      = new(group);
    log_lock   = new(1);
    for (int m = 0; m < group.memories; m++) agents[m] = new(m, group, vif, rng, sb);
  endfunction

  // ============================================================ start
  task start();
    vif.por_n       = 1'b0;
    vif.rst_n       = 1'b0;
    vif.chain_grant = 1'b1;
    vif.event_valid = 1'b0;
    vif.event_memory = '0;
    vif.event_addr  = '0;
    apb.idle();
    for (int m = 0; m < 16; m++) begin
      vif.fn_ce[m]    = 1'b0;
      vif.fn_we[m]    = 1'b0;
      vif.fn_addr[m]  = '0;
      vif.fn_wdata[m] = '0;
    end
    for (int m = 0; m < group.memories; m++) wait (srams[m] != null);

    for (int m = 0; m < group.memories; m++) begin
      srams[m].load_chain(alloc.segment[m]);
      fill_memory(m);
    end

    fork
      monitor();
      driver();
      log_poller();
    join_none

    repeat (8) @(posedge vif.clk);
    #1;
    vif.por_n = 1'b1;
    vif.rst_n = 1'b1;
    repeat (2) @(posedge vif.clk);
  endtask

  // Random data, encoded, in every main word through the active repair.
  function void fill_memory(int m);
    for (int row = 0; row < group.rows[m]; row++)
      for (int mux = 0; mux < group.cm[m]; mux++) begin
        scr_word_t word = scr_encode(group.width[m], rng.wide());
        srams[m].poke(row, mux, word);
        agents[m].shadow[agents[m].word_of(row, mux)] = word;
      end
  endfunction

  // Random enabled entries on distinct lines, as a reload of earlier repairs.
  function void random_chain(int percent);
    for (int m = 0; m < group.memories; m++) begin
      bit used_row[int];
      bit used_col[int];
      foreach (alloc.segment[m][k]) alloc.segment[m][k] = rng.next() [0];
      for (int i = 0; i < group.sr[m]; i++) begin
        int line = rng.below(group.rows[m]);
        bit enable = rng.chance(percent) && !used_row.exists(line);
        alloc.set_entry(m, KIND_ROW, i, enable, enable ? line : alloc.row_line(m, i));
        if (enable) used_row[line] = 1;
      end
      for (int j = 0; j < group.sc[m]; j++) begin
        int line = rng.below(group.columns(m));
        bit enable = rng.chance(percent) && !used_col.exists(line);
        alloc.set_entry(m, KIND_COLUMN, j, enable, enable ? line : alloc.col_line(m, j));
        if (enable) used_col[line] = 1;
      end
    end
  endfunction

  // ========================================================== per cycle
  task driver();
    forever begin
      @(posedge vif.clk);
      #1;
      for (int m = 0; m < group.memories; m++) agents[m].drive();
      if (events.size() > 0) begin
        bit [17:0] item = events.pop_front();
        vif.event_valid  = 1'b1;
        vif.event_memory = item[17:14];
        vif.event_addr   = item[13:0];
      end else begin
        vif.event_valid  = 1'b0;
        vif.event_memory = '0;
        vif.event_addr   = '0;
      end
    end
  endtask

  task monitor();
    forever begin
      @(negedge vif.clk);
      cycle = vif.cycle;
      for (int m = 0; m < group.memories; m++) begin
        agents[m].sample(cycle);
        check_port(m);
      end
      watch_chain();
      ->sampled;
    end
  endtask

  // A taken functional access is on the macro port unchanged, and the engine
  // makes no access while it is in reset.
  function void check_port(int m);
    bit taken = vif.fn_ce[m] && vif.fn_ready[m] === 1'b1;
    int width = group.width[m];
    engine_now[m] = 0;
    if (vif.por_n !== 1'b1) return;
    if (vif.mem_ce[m] !== 1'b0 && vif.mem_ce[m] !== 1'b1) begin
      sb.error($sformatf("memory %0d: macro chip enable unknown", m));
      return;
    end
    if (taken) begin
      void'(sb.check(vif.mem_ce[m] && vif.mem_we[m] == vif.fn_we[m] &&
                     vif.mem_addr[m] == vif.fn_addr[m] &&
                     !vif.mem_spare_row[m] && !vif.mem_spare_col[m] &&
                     (!vif.fn_we[m] || (vif.mem_wdata[m] & ((128'h1 << width) - 1)) ==
                      (vif.fn_wdata[m] & ((128'h1 << width) - 1))),
                     $sformatf("memory %0d: taken functional access not on the macro port", m)));
      return;
    end
    if (!vif.mem_ce[m]) return;
    if (vif.rst_n !== 1'b1) begin
      sb.error($sformatf("memory %0d: engine access during engine reset", m));
      return;
    end
    engine_now[m]         = 1;
    last_engine[m].cycle  = cycle;
    last_engine[m].memory = m;
    last_engine[m].write  = vif.mem_we[m];
    last_engine[m].row    = int'(vif.mem_addr[m] >> 4);
    last_engine[m].mux    = int'(vif.mem_addr[m] & 14'hF);
    last_engine[m].spare_row = vif.mem_spare_row[m];
    last_engine[m].spare_col = vif.mem_spare_col[m];
    last_engine[m].data   = vif.mem_wdata[m];
    if (vif.mem_spare_row[m] || vif.mem_spare_col[m]) spare_accesses[m]++;
    if (vif.mem_we[m]) begin
      engine_writes[m]++;
      check_engine_write(m);
    end else engine_reads[m]++;
    if (record) trace.push_back(last_engine[m]);
  endfunction

  // An engine write never undoes a functional write. A write-back carries the
  // last data written to its word, and a write in a spare mode leaves every
  // spare cell that the active repair uses as it is.
  function void check_engine_write(int m);
    hb_scr_access_t access = last_engine[m];
    int             width = group.width[m];
    if (!access.spare_row && !access.spare_col) begin
      int word = agents[m].word_of(access.row, access.mux);
      if (!agents[m].poison[word])
        void'(sb.check((access.data & ((128'h1 << width) - 1)) == agents[m].shadow[word],
                       $sformatf("memory %0d row %0d mux %0d: engine write %h, last written %h",
                                 m, access.row, access.mux, access.data & ((128'h1 << width) - 1),
                                 agents[m].shadow[word])));
      return;
    end
    if (!access.spare_col) begin
      void'(sb.check(!row_live(m, access.row),
                     $sformatf("memory %0d: engine write to spare row %0d in use", m, access.row)));
      return;
    end
    if (access.spare_row && !row_live(m, access.row)) return;
    for (int k = 0; k < group.sc[m]; k++) begin
      bit stored;
      if (!col_live(m, k)) continue;
      stored = srams[m].peek_cell(access.spare_row ? AREA_CROSS : AREA_SPARE_COL, access.row, k);
      void'(sb.check(access.data[k] == stored,
                     $sformatf("memory %0d %s row %0d: engine write changes spare column %0d in use",
                               m, access.spare_row ? "crossing" : "spare-column", access.row, k)));
    end
  endfunction

  // An entry is live when the macro maps a line to it.
  function bit row_live(int m, int entry);
    for (int row = 0; row < group.rows[m]; row++) if (srams[m].row_entry[row] == entry) return 1;
    return 0;
  endfunction

  function bit col_live(int m, int entry);
    bit bits[];
    int offset = group.col_offset(m, entry);
    int line = 0;
    srams[m].get_chain(1'b1, bits);
    if (!bits[offset]) return 0;
    for (int k = 0; k < group.col_bits; k++) line = (line << 1) | bits[offset+1+k];
    return line < group.columns(m) && srams[m].col_entry[line] == entry;
  endfunction

  function void watch_chain();
    if (vif.por_n !== 1'b1) return;
    if (vif.chain_update === 1'b1) update_cycles.push_back(cycle);
    if (vif.chain_shift === 1'b1) shifts++;
    if (vif.chain_request === 1'b1 && !previous_request) request_rise = cycle;
    if (vif.chain_request !== 1'b1 && previous_request) request_fall = cycle;
    previous_request = vif.chain_request === 1'b1;
  endfunction

  // ============================================================= helpers
  task cycles(int count);
    repeat (count) @(sampled);
  endtask

  function void send_event(int memory, int row, int mux);
    events.push_back({4'(memory), 14'((row << 4) | mux)});
  endfunction

  task write_reg(bit [11:0] address, bit [31:0] data);
    apb.write(address, data);
  endtask

  task read_reg(bit [11:0] address, output bit [31:0] data);
    apb.read(address, data);
  endtask

  // Accesses with the setup phase in a given cycle
  task write_at(bit [11:0] address, bit [31:0] data, longint setup_cycle);
    bit [31:0] ignored;
    bit        error;
    bit        late;
    apb.transfer_at(1'b1, address, data, setup_cycle, ignored, error, late);
    void'(sb.check(!error && !late, $sformatf("write of %h with its setup phase in cycle %0d%s",
                                              address, setup_cycle, late ? " came late" : "")));
  endtask

  task read_at(bit [11:0] address, longint setup_cycle, output bit [31:0] data);
    bit error;
    bit late;
    apb.transfer_at(1'b0, address, 32'h0, setup_cycle, data, error, late);
    void'(sb.check(!error && !late, $sformatf("read of %h with its setup phase in cycle %0d%s",
                                              address, setup_cycle, late ? " came late" : "")));
  endtask

  task configure(bit scrub, bit repair, int rate = 0, int steal = 64, int mem_enable = -1);
    bit [31:0] enable = mem_enable < 0 ? (32'h1 << group.memories) - 1 : mem_enable;
    write_reg(SCR_REG_RATE, rate);
    write_reg(SCR_REG_STEAL, steal);
    write_reg(SCR_REG_MEM_ENABLE, enable);
    write_reg(SCR_REG_IRQ_ENABLE, irq_enable);
    write_reg(SCR_REG_CTRL, {30'h0, repair, scrub});
    alloc.repair_enable = repair;
  endtask

  task set_ctrl(bit scrub, bit repair);
    write_reg(SCR_REG_CTRL, {30'h0, repair, scrub});
    alloc.repair_enable = repair;
  endtask

  // The poller and a waiting test both drain, so a drain holds its own lock
  // from the count to the last pop.
  task drain_log();
    bit [31:0] count;
    bit [31:0] entry;
    log_lock.get();
    read_reg(SCR_REG_LOG_COUNT, count);
    repeat (count[7:0]) begin
      read_reg(SCR_REG_LOG_DATA, entry);
      sb.observed.push_back(entry);
      if ($test$plusargs("TRACE_LOG")) $display("%0t log %s", $time, scr_log_text(entry));
    end
    log_lock.put();
  endtask

  task log_poller();
    forever begin
      cycles(log_period);
      if (log_poll && vif.rst_n === 1'b1) drain_log();
    end
  endtask

  task status(output bit [31:0] value);
    read_reg(SCR_REG_STATUS, value);
  endtask

  // Polls STATUS until no repair runs and no software request waits.
  task wait_repair_idle(int limit, output bit idle);
    bit [31:0] value;
    idle = 0;
    for (int k = 0; k < limit; k += 8) begin
      status(value);
      if (!value[1] && !value[5] && !value[4]) begin
        idle = 1;
        return;
      end
      cycles(4);
    end
  endtask

  task wait_phase(int phase, int limit, output bit seen);
    bit [31:0] value;
    seen = 0;
    for (int k = 0; k < limit; k += 4) begin
      status(value);
      if (value[11:8] == phase) begin
        seen = 1;
        return;
      end
    end
  endtask

  task wait_passes(int passes, int limit, output bit done);
    bit [31:0] value;
    done = 0;
    for (int k = 0; k < limit; k += 16) begin
      read_reg(SCR_REG_PASS_COUNT, value);
      if (value[15:0] >= passes) begin
        done = 1;
        return;
      end
      cycles(12);
    end
  endtask

  task expect_reg(bit [11:0] address, bit [31:0] expected, bit [31:0] mask, string name);
    bit [31:0] value;
    read_reg(address, value);
    void'(sb.check((value & mask) == (expected & mask),
                   $sformatf("%s reads %h, expected %h (mask %h)", name, value, expected, mask)));
  endtask

  // ============================================================== faults
  // Flips bit b of word (row, mux) where a normal access finds it.
  function void soft_flip(int m, int row, int mux, int bit_index);
    int index[$];
    srams[m].word_cells(row, mux, index);
    srams[m].actual[index[bit_index]] = !srams[m].actual[index[bit_index]];
  endfunction

  // A cell stuck at the inverse of the value it holds, so the next read
  // sees it.
  function void hard_cell(int m, int row, int mux, int bit_index);
    int        index[$];
    hb_fault_t fault;
    srams[m].word_cells(row, mux, index);
    fault.kind   = srams[m].actual[index[bit_index]] ? FAULT_SA0 : FAULT_SA1;
    fault.victim = index[bit_index];
    srams[m].inject(fault);
  endfunction

  function void spare_fault(int m, int area, int line, int position);
    hb_fault_t fault;
    fault.victim = srams[m].cell_index(hb_area_e'(area), line, position);
    fault.kind   = srams[m].actual[fault.victim] ? FAULT_SA0 : FAULT_SA1;
    srams[m].inject(fault);
    alloc.spare_faults.push_back('{m, area, line, position});
  endfunction

  function scr_decode_t decode_word(int m, int row, int mux);
    return scr_decode(group.width[m], srams[m].peek(row, mux));
  endfunction

  // ========================================================== end checks
  function void check_chain();
    for (int m = 0; m < group.memories; m++) begin
      bit active[];
      bit shifted[];
      string text = "";
      srams[m].get_chain(1'b1, active);
      srams[m].get_chain(1'b0, shifted);
      foreach (active[k]) text = {text, active[k] == alloc.segment[m][k] ? "" : "x"};
      void'(sb.check(text == "", $sformatf("memory %0d: active repair differs from the model:%s",
                                           m, alloc.segment_text(m))));
      text = "";
      foreach (shifted[k]) text = {text, shifted[k] == alloc.segment[m][k] ? "" : "x"};
      void'(sb.check(text == "", $sformatf("memory %0d: ring differs from the model", m)));
    end
  endfunction

  task check_bad_spares();
    for (int m = 0; m < group.memories; m++)
      expect_reg(SCR_REG_BAD_SPARES + 12'(4 * m), alloc.bad_spares(m), 32'h1F1F,
                 $sformatf("BAD_SPARES %0d", m));
  endtask

  task check_counters(int soft_count, int hard_count, int uncorr_count, int repair_count,
                      int cancel_count = -1);
    if (soft_count >= 0) expect_reg(SCR_REG_SOFT_COUNT, soft_count, 32'hFFFF, "SOFT_COUNT");
    if (hard_count >= 0) expect_reg(SCR_REG_HARD_COUNT, hard_count, 32'hFFFF, "HARD_COUNT");
    if (uncorr_count >= 0)
      expect_reg(SCR_REG_UNCORR_COUNT, uncorr_count, 32'hFFFF, "UNCORR_COUNT");
    if (repair_count >= 0)
      expect_reg(SCR_REG_REPAIR_COUNT, repair_count, 32'hFFFF, "REPAIR_COUNT");
    if (cancel_count >= 0)
      expect_reg(SCR_REG_CANCEL_COUNT, cancel_count, 32'hFFFF, "CANCEL_COUNT");
  endtask

  // Every main word decodes to the last data written to it.
  function void check_contents(int m);
    int bad = 0;
    for (int row = 0; row < group.rows[m]; row++)
      for (int mux = 0; mux < group.cm[m]; mux++) begin
        int          word = agents[m].word_of(row, mux);
        scr_decode_t decoded;
        if (agents[m].poison[word]) continue;
        decoded = decode_word(m, row, mux);
        if (decoded.kind == CLASS_UNCORR || decoded.fixed != agents[m].shadow[word] ||
            (exact_contents && decoded.kind != CLASS_CLEAN)) begin
          if (bad < 4)
            sb.error($sformatf("memory %0d row %0d mux %0d holds %h, last written %h", m, row, mux,
                               srams[m].peek(row, mux), agents[m].shadow[word]));
          bad++;
        end
      end
    if (bad > 4) sb.error($sformatf("memory %0d: %0d words differ", m, bad));
  endfunction

  task quiesce(int limit = 2000);
    for (int m = 0; m < group.memories; m++) agents[m].busy = 0;
    for (int k = 0; k < limit; k++) begin
      bit idle = 1;
      for (int m = 0; m < group.memories; m++) idle &= agents[m].idle();
      if (idle) break;
      cycles(1);
    end
    cycles(4);
  endtask

  // Macro model errors and APB time-outs fail the run.
  function void final_checks();
    for (int m = 0; m < group.memories; m++) begin
      foreach (srams[m].errors[k]) sb.error(srams[m].errors[k]);
      void'(sb.check(agents[m].reads_checked > 0 || agents[m].reads_taken == 0,
                     $sformatf("memory %0d: reads taken but none checked", m)));
    end
    if (apb.failures > 0) sb.error(apb.last_failure);
  endfunction

  function bit verdict();
    final_checks();
    if (sb.errors == 0)
      $display("PASS %s/%s seed=%0d (%0d checks)", build, test, seed, sb.checks);
    else
      $display("FAIL %s/%s seed=%0d: %0d errors, first: %s", build, test, seed, sb.errors,
               sb.first_error);
    return sb.errors == 0;
  endfunction
endclass

// =============================================================================
// hb_env.svh : top-level environment, sessions, prediction and checks
// =============================================================================

class hb_env;
  virtual hb_tb_if vif;
  hb_build_cfg     build;
  hb_apb_driver    apb;
  hb_scoreboard    sb;
  hb_rng           rng;
  int              seed;
  int              wait_limit = 1000000;
  bit [31:0]       fuse_timing = 32'h0040_0010;
  bit              use_irq;
  bit [2:0]        options;
  longint          reload_cycles = -1;
  longint          last_reload;

  // Reads and writes per address of the march program, March C- after reset
  int              march_reads = 5;
  int              march_writes = 5;

  // LATENCY read before the session, which a program without operations
  // must leave unchanged
  longint          latency_before = -1;
  int              free_header;

  // per memory, per entry: row entries then column entries
  bit              fused   [16][];
  bit              chain_before[16][];

  function new(virtual hb_tb_if vif, hb_build_cfg build, string test, int seed);
    this.vif   = vif;
    this.build = build;
    this.seed  = seed;
    apb        = new(vif);
    sb         = new(test, build.name, seed);
    rng        = new(64'(seed) * 64'd7919 + 64'd3);
  endfunction

  // ---------------------------------------------------------------- helpers
  task cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  function int entry_enable_offset(int m, int entry);
    if (entry < build.sr_m[m]) return entry * (1 + build.row_bits);
    return build.sr_m[m] * (1 + build.row_bits) + (entry - build.sr_m[m]) * (1 + build.col_bits);
  endfunction

  function bit enabled(int m, int entry);
    return srams[m].shift_reg[entry_enable_offset(m, entry)];
  endfunction

  function int unfused(int m);
    int count = 0;
    for (int e = 0; e < build.entries(m); e++) if (enabled(m, e) && !fused[m][e]) count++;
    return count;
  endfunction

  function int unfused_total();
    int count = 0;
    for (int m = 0; m < build.memories; m++) count += unfused(m);
    return count;
  endfunction

  function void mark_fused();
    for (int m = 0; m < build.memories; m++) begin
      fused[m] = new[build.entries(m)];
      for (int e = 0; e < build.entries(m); e++) fused[m][e] = enabled(m, e);
    end
  endfunction

  function void check_models(string when);
    for (int m = 0; m < build.memories; m++) begin
      foreach (srams[m].errors[k]) void'(sb.check(0, $sformatf("%s: %s", when, srams[m].errors[k])));
      srams[m].errors.delete();
    end
    foreach (fuse.errors[k]) void'(sb.check(0, $sformatf("%s: fuse %s", when, fuse.errors[k])));
    fuse.errors.delete();
  endfunction

  function bit same_bits(bit a[], bit b[]);
    if (a.size() != b.size()) return 0;
    foreach (a[k]) if (a[k] != b[k]) return 0;
    return 1;
  endfunction

  // A hang ends the test at once, so later steps do not wait again.
  task stop_on_hang(bit ok, string what);
    if (sb.check(ok, what)) return;
    check_models("hang");
    sb.report();
    $fatal(1, "hang");
  endtask

  // ----------------------------------------------------------- register port
  task write_reg(bit [11:0] address, bit [31:0] data, bit refuse = 0, bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    bit        error;
    bit        completed;
    apb.transfer(1'b1, address, data, strobe, unused, error, completed);
    void'(sb.check(completed, $sformatf("write to 0x%03h completed", address)));
    void'(sb.compare(error, refuse, $sformatf("PSLVERR of write to 0x%03h", address)));
  endtask

  task read_reg(bit [11:0] address, output bit [31:0] data, input bit refuse = 0);
    bit error;
    bit completed;
    apb.transfer(1'b0, address, 32'h0, 4'h0, data, error, completed);
    void'(sb.check(completed, $sformatf("read of 0x%03h completed", address)));
    void'(sb.compare(error, refuse, $sformatf("PSLVERR of read of 0x%03h", address)));
  endtask

  task expect_reg(bit [11:0] address, bit [31:0] value, bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] data;
    read_reg(address, data);
    void'(sb.compare(data & mask, value & mask, $sformatf("register 0x%03h", address)));
  endtask

  // ---------------------------------------------------------- reset, reload
  task reset(int length = 8, bit randomize_chain = 0);
    @(posedge vif.clk);
    #1 vif.rst_n = 1'b0;
    apb.idle();
    march_reads  = 5;
    march_writes = 5;
    if (randomize_chain) for (int m = 0; m < build.memories; m++) srams[m].randomize_chain();
    cycles(length);
    #1 vif.rst_n = 1'b1;
  endtask

  // FUSE_BLOCKS x (L + 92) cycles from the first cycle with rst_n high
  function longint nominal_reload();
    return longint'(build.fuse_blocks) * (build.chain_bits() + 92);
  endfunction

  // The reload takes the same time whatever the fuses hold, so every reload
  // of one run, counted from the release of the reset, is compared with the
  // first and with the nominal length.
  // Behind a leaf an answer after the own count can stretch the reload, so
  // such a reload is held between the nominal length and that length plus
  // R - 14 for every reload read of R > 16 cycles.
  task wait_ready();
    longint taken;
    int     waited = 0;
    bit     measured = vif.ready !== 1'b1;
    while (vif.ready !== 1'b1 && waited < wait_limit) begin
      @(posedge vif.clk);
      waited++;
    end
    stop_on_hang(vif.ready === 1'b1, "ready after reset");
    taken = vif.cycle - vif.released;
    last_reload = taken;
    if (!measured) sb.note("reload already finished, its length is not measured");
    else if (fuse.latency != null && fuse.latency.late_since_reset > 0) begin
      void'(sb.check(taken >= nominal_reload(), $sformatf(
                     "reload of %0d cycles with %0d late answers at least %0d", taken,
                     fuse.latency.late_since_reset, nominal_reload())));
      void'(sb.check(taken <= nominal_reload() + fuse.latency.reload_excess, $sformatf(
                     "reload of %0d cycles within %0d + %0d, the excess of the long reads", taken,
                     nominal_reload(), fuse.latency.reload_excess)));
    end else begin
      if (reload_cycles < 0) reload_cycles = taken;
      else void'(sb.compare(taken, reload_cycles, "reload cycles"));
      void'(sb.compare(taken, nominal_reload(), "reload cycles against FUSE_BLOCKS x (L + 92)"));
    end
    for (int m = 0; m < build.memories; m++)
      void'(sb.check(same_bits(srams[m].shift_reg, srams[m].active_reg),
                     $sformatf("memory %0d repair applied after reload", m)));
    mark_fused();
    check_models("reload");
  endtask

  // ---------------------------------------------------------------- sessions
  task start_session(int mask, bit fuse_prog, bit test_only = 0);
    bit [31:0] control = (fuse_prog ? CTRL_FUSE_PROG : 0) | (test_only ? CTRL_TEST_ONLY : 0);
    bit [31:0] status;
    for (int m = 0; m < build.memories; m++) begin
      srams[m].fails.delete();
      srams[m].reads  = 0;
      srams[m].writes = 0;
      chain_before[m] = srams[m].shift_reg;
    end
    fuse.clear_log();
    free_header = build.fuse_blocks;
    for (int k = build.fuse_blocks - 1; k >= 0; k--) if (fuse.word(k) == 0) free_header = k;
    write_reg(REG_OPTIONS, 32'(options));
    write_reg(REG_MEM_MASK, 32'(mask));
    write_reg(REG_IRQ_ENABLE, use_irq ? IRQ_DONE : 32'h0);
    if (fuse_prog) write_reg(REG_FUSE_TIMING, fuse_timing);
    write_reg(REG_CTRL, control);
    write_reg(REG_CTRL, control | CTRL_START);
    read_reg(REG_STATUS, status);
    void'(sb.compare(status[1:0], 2'b01, "STATUS BUSY and DONE right after START"));
  endtask

  task wait_done(output bit [31:0] status);
    int waited = 0;
    status = 0;
    if (use_irq) begin
      while (vif.irq !== 1'b1 && waited < wait_limit) begin
        @(posedge vif.clk);
        waited++;
      end
      stop_on_hang(vif.irq === 1'b1, "irq at the end of the session");
      read_reg(REG_STATUS, status);
      write_reg(REG_IRQ_STATUS, IRQ_DONE | IRQ_ERROR);
      cycles(2);
      void'(sb.check(vif.irq === 1'b0, "irq cleared by W1C"));
    end else begin
      while (!status[1] && waited < wait_limit) begin
        cycles(16);
        waited += 16;
        read_reg(REG_STATUS, status);
      end
    end
    stop_on_hang(status[1], $sformatf("DONE within %0d cycles", wait_limit));
    void'(sb.check(!status[0], "BUSY clear at DONE"));
    check_models("session");
  endtask

  task run_session(int mask, bit fuse_prog, output bit [31:0] status);
    start_session(mask, fuse_prog);
    wait_done(status);
  endtask

  // ------------------------------------------------------------- prediction
  `include "hb_predict.svh"

  // Checks memory m after a session against the model and returns the state.
  task check_memory(int m, output int state, input bit [31:0] status, input bit fuse_prog = 0);
    int        reason;
    bit        after[];
    bit [31:0] result;
    int        rows_used = 0;
    int        cols_used = 0;

    predict(m, state, reason, after);
    read_reg(REG_RESULT + 12'(4 * m), result);
    sb.note($sformatf({"memory %0d: %0d reads, %0d writes, %0d failing, RESULT 0x%05h, ",
                       "model state %0d reason %0d"}, m, srams[m].reads, srams[m].writes,
                      srams[m].fails.size(), result, state, reason));

    // The program (March C- unless loaded) runs over every address of each
    // phase.
    if (state == RES_PASS || state == RES_REPAIRED) begin
      int addresses = build.rows[m] * build.cm[m];
      if (build.sr_m[m] > 0) addresses += build.sr_m[m] * build.cm[m];
      if (build.sc_m[m] > 0) addresses += build.rows[m] + build.sr_m[m];
      void'(sb.compare(srams[m].reads, march_reads * addresses, $sformatf("reads of memory %0d", m)));
      void'(sb.compare(srams[m].writes, march_writes * addresses,
                       $sformatf("writes of memory %0d", m)));
    end
    for (int k = 0; k < build.memories; k++)
      if (k != m) void'(sb.compare(srams[k].reads + srams[k].writes, 0,
                                   $sformatf("operations on memory %0d", k)));
    check_targets(m, state, reason);
    void'(sb.compare(result[2:0], state, $sformatf("RESULT[%0d].STATE", m)));
    void'(sb.compare(result[6:4], reason, $sformatf("RESULT[%0d].REASON", m)));

    // repair registers, bit for bit
    for (int k = 0; k < build.memories; k++) begin
      bit want[] = k == m ? after : chain_before[k];
      void'(sb.check(same_bits(srams[k].shift_reg, want),
                     $sformatf("memory %0d chain %s, expected %s", k,
                               srams[k].chain_text(srams[k].shift_reg),
                               srams[k].chain_text(want))));
      void'(sb.check(same_bits(srams[k].active_reg, srams[k].shift_reg),
                     $sformatf("memory %0d active repair equals the chain", k)));
    end

    for (int e = 0; e < build.entries(m); e++)
      if (enabled(m, e)) begin
        if (e < build.sr_m[m]) rows_used++;
        else cols_used++;
      end
    void'(sb.compare(result_rows(result), rows_used, $sformatf("RESULT[%0d].ROWS", m)));
    void'(sb.compare(result_cols(result), cols_used, $sformatf("RESULT[%0d].COLS", m)));
    void'(sb.compare(result & ~RESULT_FIELDS, 0, $sformatf("RESULT[%0d] unlisted bits", m)));
    if (!fuse_prog)
      void'(sb.compare(result[19:16], unfused(m), $sformatf("RESULT[%0d].UNFUSED", m)));
    check_distinct(m);
    void'(sb.compare(status[2], state == RES_UNREPAIRABLE, "STATUS.ERROR"));
  endtask

  // Analysis latency bound, and no stall while every failing word has at most
  // two failing bits.
  task check_targets(int m, int state, int reason);
    bit [31:0] value;
    int        widest = 0;
    int        bound;
    int        slots = build.spare_rows + build.spare_cols;
    bound = choose(slots, build.spare_rows) + 32;

    if (march_reads + march_writes == 0) check_latency_kept();
    else if (state == RES_PASS || state == RES_REPAIRED ||
             (state == RES_UNREPAIRABLE && reason == WHY_NO_SOLUTION)) begin
      read_reg(REG_LATENCY, value);
      void'(sb.check(value <= bound && value > 0, $sformatf(
                     "LATENCY %0d within %0d cycles", value, bound)));
    end

    foreach (srams[m].fails[k])
      if ($countones(srams[m].fails[k].failing) > widest)
        widest = $countones(srams[m].fails[k].failing);
    read_reg(REG_STALLS, value);
    if (widest <= 2) void'(sb.compare(value, 0, "STALLS with at most two failing bits a word"));
    else sb.note($sformatf("%0d stall cycles, widest failing word %0d bits", value, widest));
  endtask

  // The analysis of a memory without array operations is not timed.
  task check_latency_kept();
    bit [31:0] value;
    read_reg(REG_LATENCY, value);
    void'(sb.check(latency_before >= 0, "LATENCY read before the session"));
    void'(sb.compare(value, latency_before, "LATENCY kept by a session without array operations"));
  endtask

  function int choose(int n, int k);
    longint value = 1;
    for (int i = 1; i <= k; i++) value = value * (n - k + i) / i;
    return int'(value);
  endfunction

  // No line may be named by two enabled entries of one kind.
  function void check_distinct(int m);
    bit row_en[];
    int row_addr[];
    bit col_en[];
    int col_addr[];
    srams[m].get_segment(1'b0, row_en, row_addr, col_en, col_addr);
    foreach (row_en[a])
      for (int b = a + 1; b < row_en.size(); b++)
        void'(sb.check(!(row_en[a] && row_en[b] && row_addr[a] == row_addr[b]),
                       $sformatf("memory %0d row entries %0d and %0d repeat a row", m, a, b)));
    foreach (col_en[a])
      for (int b = a + 1; b < col_en.size(); b++)
        void'(sb.check(!(col_en[a] && col_en[b] && col_addr[a] == col_addr[b]),
                       $sformatf("memory %0d column entries %0d and %0d repeat a column", m, a, b)));
  endfunction

  // ------------------------------------------------------------------ fuses
  `include "hb_fuse_decode.svh"

  task check_fuse(bit expect_commit);
    bit [31:0] status;
    bit        image[16][];
    int        headers;
    int        blocks;
    read_reg(REG_FUSE_STATUS, status);
    void'(sb.compare(status[2:0], expect_commit ? FST_COMMITTED : FST_NOTHING, "FUSE_STATUS.PROG"));
    void'(sb.compare(fuse.reprogrammed, 0, "pulses on bits already programmed"));
    if (!expect_commit) void'(sb.compare(fuse.pulses, 0, "pulses with nothing to add"));
    else begin
      bit [31:0] header = fuse.word(free_header);
      int        offset = header[11:0];
      int        length = header[23:12];
      void'(sb.check(fuse.pulses > 0, "pulses for a committed block"));
      void'(sb.check(header[31], $sformatf("header %0d, the lowest unused, committed", free_header)));
      foreach (fuse.pulse_address[k]) begin
        int address = fuse.pulse_address[k];
        void'(sb.check(address / 32 == free_header || (address >= offset && address < offset + length),
                       $sformatf("pulse on bit %0d inside header %0d and data %0d to %0d", address,
                                 free_header, offset, offset + length - 1)));
      end
    end
    check_models("fuse programming");

    decode_fuses(image, headers, blocks);
    for (int m = 0; m < build.memories; m++)
      void'(sb.check(same_bits(image[m], srams[m].shift_reg),
                     $sformatf("memory %0d fuse image %s, chain %s", m, srams[m].chain_text(image[m]),
                               srams[m].chain_text(srams[m].shift_reg))));
    if (expect_commit) mark_fused();
  endtask

  // ------------------------------------------------------------- full flow
  // Repair, rerun, program the fuses, reload and rerun once more.
  task repair_flow(int m, output int first_state);
    bit [31:0] status;
    int        state;
    bit        saved[16][];
    bit        repairable;

    run_session(1 << m, 1'b0, status);
    check_memory(m, first_state, status);
    repairable = first_state == RES_PASS || first_state == RES_REPAIRED;

    if (repairable) begin
      run_session(1 << m, 1'b0, status);
      check_memory(m, state, status);
      void'(sb.compare(state, RES_PASS, "model state of the rerun"));
    end

    begin
      bit expect_commit;
      run_session(1 << m, 1'b1, status);
      check_memory(m, state, status, 1'b1);
      expect_commit = unfused_total() > 0;
      check_fuse(expect_commit);
    end

    for (int k = 0; k < build.memories; k++) saved[k] = srams[k].shift_reg;
    reset(8, 1'b1);
    wait_ready();
    for (int k = 0; k < build.memories; k++)
      void'(sb.check(same_bits(srams[k].shift_reg, saved[k]),
                     $sformatf("memory %0d chain after reload %s, before %s", k,
                               srams[k].chain_text(srams[k].shift_reg),
                               srams[k].chain_text(saved[k]))));

    if (repairable) begin
      run_session(1 << m, 1'b0, status);
      check_memory(m, state, status);
      void'(sb.compare(state, RES_PASS, "model state after reload"));
    end
  endtask
endclass

// =============================================================================
// hb_test_empty_program.sv : sessions with a program that ends at element 0
// =============================================================================

class hb_test_empty_program extends hb_test_group_base;
  hb_ref_pkg::hb_ref_program march;
  bit [31:0]                 words[16];
  longint                    start_cycle;
  int                        chosen[3];

  // DOWN 1 and every operation bit set, with COUNT 0
  localparam bit [31:0] ENDING = 32'h0000_FFF1;

  // Hand-over between the steps of one memory, which the specification
  // does not time
  localparam int STEP_ALLOWANCE = 64;

  function new(hb_env env);
    super.new(env);
    march = new();
  endfunction

  // ------------------------------------------------------------- programs
  function void march_c(output bit [31:0] program_words[16]);
    program_words = '{32'h0012, 32'h00C4, 32'h0064, 32'h00C5, 32'h0065, 32'h0002, 0, 0, 0, 0, 0,
                      0, 0, 0, 0, 0};
  endfunction

  // The ending element first, then noise that must never be read
  function void empty_program(output bit [31:0] program_words[16]);
    program_words[0] = ENDING;
    for (int e = 1; e < 16; e++) program_words[e] = env.rng.next() & 32'h0000_FFFF;
  endfunction

  // Writes the program and tells the environment how many operations each
  // address gets.
  task load(bit [31:0] program_words[16]);
    foreach (program_words[e]) begin
      env.write_reg(REG_MCODE + 12'(4 * e), program_words[e]);
      env.expect_reg(REG_MCODE + 12'(4 * e), program_words[e]);
    end
    decode(program_words);
  endtask

  function void decode(bit [31:0] program_words[16]);
    words = program_words;
    march.decode(words);
    env.march_reads  = march.reads;
    env.march_writes = march.writes;
    env.sb.note($sformatf("program %s, %0d reads and %0d writes per address", march.to_string(),
                          march.reads, march.writes));
  endfunction

  // ---------------------------------------------------------------- bound
  // Cycles from START to DONE (specification 4.1 and 6.2). Each enabled
  // memory takes one capture rotation of L + 1 shifts, a seeding of four
  // passes over at most Sr + Sc spares and the analysis budget of
  // C(Sr+Sc, Sr) + 32 cycles, and nothing is written. The operations of a
  // loaded program add one cycle each, because no word of this test fails in
  // more than two bits and so nothing stalls. Programming reads the
  // directory and the data area, rotates once to find the entries, and for
  // a block pulses at most its header and data bits, reads them back and
  // rotates twice more.
  function longint session_bound(int mask, bit [31:0] control);
    longint bound = 0;
    int     ring = env.build.chain_bits() + 1;
    int     slots = env.build.spare_rows + env.build.spare_cols;
    int     words_total = env.build.fuse_bits / 32;
    int     read_cycles = int'(env.fuse_timing[4:0]);
    int     pulse_cycles = int'(env.fuse_timing[31:16]);
    bit     test_only = (control & CTRL_TEST_ONLY) != 0;
    for (int m = 0; m < env.build.memories; m++) begin
      if (!mask[m]) continue;
      bound += STEP_ALLOWANCE + march.session_operations(env.ref_config(), m, test_only);
      if (!test_only) bound += ring + 4 * slots + env.choose(slots, env.build.spare_rows) + 32;
    end
    if ((control & CTRL_FUSE_PROG) && !test_only) begin
      bound += 2 * words_total * (read_cycles + 1) + 3 * ring + STEP_ALLOWANCE;
      bound += (32 + ring + env.build.memories) * (pulse_cycles + 1);
    end
    return bound;
  endfunction

  // -------------------------------------------------------------- sessions
  task begin_session(int mask, bit [31:0] control);
    bit [31:0] value;
    note_directory();
    for (int m = 0; m < env.build.memories; m++) begin
      fused_before[m] = env.fused[m];
      env.chain_before[m] = srams[m].shift_reg;
      srams[m].fails.delete();
      srams[m].reads  = 0;
      srams[m].writes = 0;
    end
    fuse.clear_log();
    env.free_header = env.build.fuse_blocks;
    for (int k = env.build.fuse_blocks - 1; k >= 0; k--) if (fuse.word(k) == 0) env.free_header = k;
    env.write_reg(REG_IRQ_STATUS, 32'hF);
    env.write_reg(REG_IRQ_ENABLE, IRQ_DONE);
    env.write_reg(REG_OPTIONS, 32'(env.options));
    env.write_reg(REG_MEM_MASK, 32'(mask));
    if (control & CTRL_FUSE_PROG) env.write_reg(REG_FUSE_TIMING, env.fuse_timing);
    env.write_reg(REG_CTRL, control);
    env.read_reg(REG_LATENCY, value);
    env.latency_before = value;
    start_cycle = env.vif.cycle;
    env.write_reg(REG_CTRL, control | CTRL_START);
  endtask

  // DONE must come within the bound, counted from the cycle before the setup
  // phase of the START write.
  task end_session(int mask, bit [31:0] control, output bit [31:0] status);
    longint bound = session_bound(mask, control);
    longint taken;
    while (env.vif.irq !== 1'b1 && env.vif.cycle - start_cycle < bound) @(posedge env.vif.clk);
    taken = env.vif.cycle - start_cycle;
    if (env.vif.irq !== 1'b1) begin
      env.read_reg(REG_STATUS, status);
      env.sb.note($sformatf("no DONE %0d cycles after START, STATUS 0x%08h", taken, status));
    end
    env.stop_on_hang(env.vif.irq === 1'b1, $sformatf(
                     "DONE within %0d cycles of START, mask 0x%04h, CTRL 0x%0h", bound, mask,
                     control));
    env.sb.note($sformatf("mask 0x%04h, CTRL 0x%0h: irq %0d cycles after START, bound %0d", mask,
                          control, taken, bound));
    env.read_reg(REG_STATUS, status);
    void'(env.sb.compare(status & (STATUS_BUSY | STATUS_DONE | STATUS_READY),
                         STATUS_DONE | STATUS_READY, "STATUS at the end of the session"));
    env.expect_reg(REG_IRQ_STATUS, IRQ_DONE, IRQ_DONE | IRQ_REFUSED);
    env.write_reg(REG_IRQ_STATUS, 32'hF);
    env.check_models("session");
  endtask

  task empty_session(int mask, bit [31:0] control);
    bit [31:0] status;
    begin_session(mask, control);
    end_session(mask, control, status);
    check_group(mask, status);
    for (int m = 0; m < env.build.memories; m++)
      if (mask[m]) void'(env.sb.compare(state[m], RES_PASS, $sformatf(
                                        "model state of memory %0d without operations", m)));
  endtask

  // Test-only: the array phase alone, one result per memory from its
  // failing words.
  task test_only_session(int mask, bit clean);
    bit [31:0] status;
    bit [31:0] value;
    longint    words_total = 0;
    begin_session(mask, CTRL_TEST_ONLY);
    end_session(mask, CTRL_TEST_ONLY, status);
    void'(env.sb.compare(status[2], 0, "STATUS.ERROR in test-only mode"));
    for (int m = 0; m < env.build.memories; m++) begin
      hb_ref_pkg::hb_ref_memory model = new(env.ref_config(), m);
      int                       want = RES_NOT_RUN;
      if (mask[m]) begin
        foreach (srams[m].fails[k]) begin
          hb_fail_t fail = srams[m].fails[k];
          void'(env.sb.compare(fail.kind, READ_ARRAY, $sformatf(
                               "memory %0d failing read in the array phase", m)));
          model.array_read(fail.row, fail.mux, fail.failing);
        end
        model.finish_test_only();
        want = model.state;
        words_total += model.failing_words;
        if (clean) void'(env.sb.compare(want, RES_PASS, $sformatf("memory %0d model state", m)));
      end
      void'(env.sb.compare(srams[m].reads + srams[m].writes,
                           mask[m] ? march.session_operations(env.ref_config(), m, 1'b1) : 0,
                           $sformatf("operations on memory %0d in test-only mode", m)));
      env.read_reg(REG_RESULT + 12'(4 * m), value);
      void'(env.sb.compare(value[2:0], want, $sformatf("RESULT[%0d].STATE in test-only mode", m)));
      void'(env.sb.check(env.same_bits(srams[m].shift_reg, env.chain_before[m]),
                         $sformatf("memory %0d chain kept in test-only mode", m)));
    end
    env.read_reg(REG_FAILS, value);
    void'(env.sb.compare(value, words_total, "FAILS"));
    env.read_reg(REG_STALLS, value);
    if (clean) void'(env.sb.compare(value, 0, "STALLS without operations"));
    env.read_reg(REG_LATENCY, value);
    void'(env.sb.compare(value, env.latency_before, "LATENCY kept in test-only mode"));
    void'(env.sb.compare(fuse.pulses, 0, "no fuse pulse in test-only mode"));
  endtask

  function int spare_fails(int m);
    int count = 0;
    foreach (srams[m].fails[k]) count += srams[m].fails[k].kind != READ_ARRAY;
    return count;
  endfunction

  // A loaded March C- session over the mask, checked as every group session
  task march_c_session(int mask, bit [31:0] control);
    bit [31:0] program_words[16];
    march_c(program_words);
    load(program_words);
    session(mask, (control & CTRL_FUSE_PROG) != 0);
  endtask

  // ------------------------------------------------------------ the test
  task body();
    bit [31:0] program_words[16];
    int        m;
    int        mask;
    int        full;
    int        incremental;
    bit [31:0] value;

    bring_up();
    env.fuse_timing = 32'h0008_0005;
    if (env.build.is_large) chosen = '{4, 9, 12};
    else chosen = '{2, 0, 1};
    m      = chosen[0];
    mask   = 0;
    foreach (chosen[k]) mask |= 1 << chosen[k];
    full   = (1 << env.build.memories) - 1;

    // ------------------------------------------- MCODE[0] alone, empty fuses
    march_c(program_words);
    program_words[0] = ENDING;
    env.write_reg(REG_MCODE, ENDING);
    foreach (program_words[e]) env.expect_reg(REG_MCODE + 12'(4 * e), program_words[e]);
    decode(program_words);
    empty_session(1 << m, 32'h0);
    empty_session(env.seed % 2 ? full : mask, 32'h0);

    // ------------------------------------------ faults the program never reaches
    // Main cells, an unused spare row bad on two columns and a spare column
    // that fails in one row
    repeat (2) stuck_cell(chosen[0], env.rng.next() [0]);
    stuck_cell(chosen[1], 1'b1);
    bad_spare_row(chosen[1], 0);
    srams[chosen[1]].stuck_at(AREA_SPARE_COL, fresh_row(chosen[1]), 0, 1'b1);
    repeat (2) stuck_cell(chosen[2], env.rng.next() [0]);
    list_faults(mask);
    empty_program(program_words);
    load(program_words);
    empty_session(mask, 32'h0);

    // ------------------------------ March C- repairs, the empty program keeps them
    march_c_session(mask, 32'h0);
    foreach (chosen[k])
      void'(env.sb.check(srams[chosen[k]].fails.size() > 0, $sformatf(
                         "memory %0d fails under March C-", chosen[k])));
    void'(env.sb.check(spare_fails(chosen[1]) > 0, $sformatf(
                       "memory %0d spares fail their test under March C-", chosen[1])));
    env.read_reg(REG_LATENCY, value);
    void'(env.sb.check(value > 0, $sformatf("LATENCY %0d after the March C- session", value)));
    empty_program(program_words);
    load(program_words);
    empty_session(env.seed % 2 ? full : mask, 32'h0);

    // ------------------------------------------------------ fuse programming
    // The unfused repairs of the March C- session are appended, then there is
    // nothing left to add.
    empty_session(mask, CTRL_FUSE_PROG);
    check_programming(env.unfused_total() > 0);
    empty_session(mask, CTRL_FUSE_PROG);
    check_programming(1'b0);

    // ------------------------------------------------ fused repairs, bad spare
    // The reload brings the fused repairs back as entries in use. A spare in
    // use that now fails on two lines is bad, which only a program that
    // reads it finds.
    reload("fused repairs");
    env.expect_reg(REG_MCODE, 32'h0012);
    incremental = chosen[2];
    begin
      int entry = -1;
      for (int e = 0; e < env.build.entries(incremental); e++)
        if (entry < 0 && env.enabled(incremental, e)) entry = e;
      void'(env.sb.check(entry >= 0, $sformatf("memory %0d has a fused entry", incremental)));
      if (entry >= 0 && entry < env.build.sr_m[incremental]) bad_spare_row(incremental, entry);
      else if (entry >= 0) bad_spare_col(incremental, entry - env.build.sr_m[incremental]);
    end
    list_faults(1 << incremental);
    empty_program(program_words);
    load(program_words);
    empty_session(1 << incremental, 32'h0);
    empty_session(mask, CTRL_FUSE_PROG);
    check_programming(1'b0);
    march_c_session(1 << incremental, 32'h0);
    expect_state(state[incremental], RES_UNREPAIRABLE, "bad spare in use under March C-");
    void'(env.sb.compare(reason[incremental], WHY_BAD_IN_USE, "reason under March C-"));

    // ------------------------------------------------------------- test-only
    empty_program(program_words);
    load(program_words);
    test_only_session(env.seed % 2 ? full : mask, 1'b1);
    march_c(program_words);
    load(program_words);
    test_only_session(mask, 1'b0);
    empty_program(program_words);
    load(program_words);
    empty_session(mask, 32'h0);
  endtask
endclass

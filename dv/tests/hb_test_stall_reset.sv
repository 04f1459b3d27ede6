// =============================================================================
// hb_test_stall_reset.sv : one-cycle reset while the stall holds an operation
// =============================================================================

class hb_test_stall_reset extends hb_test_periphery;
  hb_ref_pkg::hb_ref_program march;
  int                        m;
  int                        base;
  int                        mux;
  int                        width;

  // operation cycles of the array phase, counted from the START access
  longint                    recorded[$];
  longint                    gaps[$];

  localparam int ROWS = 8;

  function new(hb_env env);
    super.new(env);
    march = new();
  endfunction

  // {up(w0); up(r0)}
  task load_program();
    bit [31:0] words[16];
    foreach (words[e]) words[e] = 32'h0;
    words[0] = 32'h0012;
    words[1] = 32'h0002;
    foreach (words[e]) env.write_reg(REG_MCODE + 12'(4 * e), words[e]);
    march.decode(words);
    env.march_reads  = march.reads;
    env.march_writes = march.writes;
  endtask

  // Eight consecutive rows of one mux select, each with one word of width
  // failing bits on the same columns. Every such word needs two extraction
  // cycles, so the burst fills the skid buffer.
  function void place_burst();
    int chosen[$];
    width = env.build.sc_m[m] < 4 ? env.build.sc_m[m] : 4;
    mux   = env.rng.below(env.build.cm[m]);
    base  = env.rng.below(env.build.rows[m] - ROWS);
    while (chosen.size() < width) begin
      int b = env.rng.below(env.build.width[m]);
      if (!(b inside {chosen})) chosen.push_back(b);
    end
    for (int r = base; r < base + ROWS; r++)
      foreach (chosen[k]) srams[m].stuck_at(AREA_MAIN, r, srams[m].column_of(mux, chosen[k]), 1'b1);
    sb_note($sformatf("memory %0d rows %0d to %0d, mux %0d, bits %p", m, base, base + ROWS - 1,
                      mux, chosen));
  endfunction

  function longint array_operations();
    return longint'(march.reads + march.writes) *
        march.phase_addresses(env.ref_config(), m, PHASE_ARRAY);
  endfunction

  // Array operations at the macro port in every cycle after START until
  // stop (relative to START) or until the phase is over.
  task watch(longint stop, output longint seen[$]);
    longint counted = srams[m].array_operations;
    longint total = array_operations();
    longint quiet = 0;
    seen.delete();
    while (env.vif.cycle < start_cycle + stop && quiet < 4096 && seen.size() < total) begin
      @(posedge env.vif.clk);
      #1;
      if (srams[m].array_operations != counted) begin
        counted = srams[m].array_operations;
        seen.push_back(env.vif.cycle - start_cycle);
        quiet = 0;
      end else if (seen.size() > 0) quiet++;
    end
  endtask

  // Cycles without an operation between the first and the last one. Each
  // is a cycle in which the stall held an operation, because hb_bist
  // issues one every cycle otherwise.
  function void find_gaps(longint seen[$], output longint found[$]);
    int k = 0;
    found.delete();
    if (seen.size() == 0) return;
    for (longint c = seen[0]; c <= seen[$]; c++) begin
      if (seen[k] == c) k++;
      else found.push_back(c);
    end
  endfunction

  // Session with the burst, checked against the model, and the stall cycles
  // seen at the port against STALLS.
  task full_session(string when, output longint seen[$]);
    bit [31:0] status;
    bit [31:0] value;
    longint    found[$];
    int        state;
    start_timed(1 << m, 32'h0);
    watch(64'h7FFF_FFFF_FFFF, seen);
    wait_idle(status);
    env.check_memory(m, state, status);
    find_gaps(seen, found);
    env.read_reg(REG_STALLS, value);
    sb_note($sformatf("%s: %0d array operations from cycle %0d to %0d, gaps %p, STALLS %0d", when,
                      seen.size(), seen.size() > 0 ? seen[0] : -1, seen.size() > 0 ? seen[$] : -1,
                      found, value));
    void'(env.sb.compare(seen.size(), array_operations(), {when, ": array operations"}));
    void'(env.sb.check(found.size() > 0, {when, ": the burst stalled the operation stream"}));
    void'(env.sb.compare(value, found.size(), {when, ": STALLS against the held cycles"}));
  endtask

  // Reset returns the microcode to March C-.
  function void march_c_after_reset();
    march = new();
    env.march_reads  = march.reads;
    env.march_writes = march.writes;
  endfunction

  // Fresh reload of the empty fuse array with the program loaded again
  task clean_start(string when);
    @(posedge env.vif.clk);
    reset_now(1);
    wait_reload(when);
    load_program();
  endtask

  // Reset sampled at cycle cut after START, for exactly one cycle, with a
  // STATUS read whose setup phase is the first cycle after it.
  task reset_at(longint cut);
    longint    seen[$];
    bit [31:0] data;
    bit        error;
    longint    operations;
    string     when = $sformatf("one-cycle reset at cycle %0d", cut);
    int        earlier = 0;
    bit        same;

    clean_start({"before ", when});
    start_timed(1 << m, 32'h0);
    watch(cut - 1, seen);
    foreach (recorded[k]) if (recorded[k] < cut) earlier++;
    same = seen.size() == earlier;
    foreach (seen[k]) if (k >= recorded.size() || seen[k] != recorded[k]) same = 0;
    void'(env.sb.check(same, $sformatf("%s: the stream up to the reset repeats the first session",
                                       when)));
    void'(env.sb.check(env.vif.cycle == start_cycle + cut - 1, {when, ": reached in time"}));
    sb_note($sformatf("%s, %0d operations before it", when, seen.size()));
    reset_now(1, 1'b1, 1'b1);
    march_c_after_reset();
    operations = srams[m].reads + srams[m].writes;
    access_now(1'b0, REG_STATUS, 32'h0, data, error);
    void'(env.sb.compare(error, 0, {when, ": PSLVERR of the first read"}));
    void'(env.sb.compare(data, 32'h0, {when, ": STATUS in the first cycle after reset"}));
    wait_reload(when);
    void'(env.sb.compare(srams[m].reads + srams[m].writes, operations,
                         {when, ": no operation after the reset"}));
    env.expect_reg(REG_STATUS, STATUS_READY);
    env.expect_reg(REG_STALLS, 32'h0);
    env.expect_reg(REG_LATENCY, 32'h0);
    env.expect_reg(REG_FAILS, 32'h0);
    env.expect_reg(REG_IRQ_STATUS, IRQ_READY);
    env.expect_reg(REG_MCODE, 32'h0012);
    for (int k = 0; k < env.build.memories; k++) expect_result(k, RES_NOT_RUN, when);
  endtask

  task body();
    longint cuts[$];
    longint again[$];
    int     state;

    m = default_memory();
    @(posedge env.vif.clk);
    reset_now(8);
    wait_reload("first reload");
    load_program();
    place_burst();

    // First session: the held cycles at the port
    full_session("first session", recorded);
    find_gaps(recorded, gaps);

    // A gap at the port shows a held operation a cycle or two late, so a
    // reset falls at each gap and in the two cycles before it.
    foreach (gaps[k])
      for (int back = 2; back >= 0; back--)
        if (!((gaps[k] - back) inside {cuts})) cuts.push_back(gaps[k] - back);
    foreach (cuts[k]) reset_at(cuts[k]);

    // The same session again after the last reset
    clean_start("after the resets");
    full_session("session after the resets", again);
    void'(env.sb.compare(again.size(), recorded.size(), "operations after the resets"));
    foreach (again[k])
      if (k < recorded.size() && again[k] != recorded[k]) begin
        void'(env.sb.check(0, $sformatf("operation %0d at cycle %0d, first session %0d", k,
                                        again[k], recorded[k])));
        break;
      end

    // March C- after a reset
    @(posedge env.vif.clk);
    reset_now(1);
    march_c_after_reset();
    wait_reload("March C-");
    normal_session(m, "March C- after the resets", state);
  endtask
endclass

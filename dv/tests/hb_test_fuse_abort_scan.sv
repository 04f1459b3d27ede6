// =============================================================================
// hb_test_fuse_abort_scan.sv : ABORT during the directory and data scan
// =============================================================================

class hb_test_fuse_abort_scan extends hb_test_group_base;
  // FUSE_STATUS.PROG codes of the register description
  localparam int PROG_COMMITTED = 1;
  localparam int PROG_ABORTED = 5;

  int     m;
  int     mask;
  int     read_cycles;

  // port activity seen by the monitor, one entry per clock edge
  bit     watching;
  longint first_read;
  longint abort_edge;
  longint shift_edges[$];
  longint read_edges[$];

  function new(hb_env env);
    super.new(env);
  endfunction

  // A shift moves every segment by one bit, so it changes any segment that
  // holds both values. The sampled segments then show each edge with
  // m_chain_shift high.
  function bit shift_visible();
    for (int k = 0; k < env.build.memories; k++)
      foreach (srams[k].shift_reg[b])
        if (srams[k].shift_reg[b] != srams[k].shift_reg[0]) return 1;
    return 0;
  endfunction

  // Samples between edges, so the models have settled. The ABORT takes
  // effect at the edge that ends the setup phase of its CTRL write.
  task monitor();
    bit previous[16][];
    int reads = 0;
    for (int k = 0; k < env.build.memories; k++) previous[k] = srams[k].shift_reg;
    first_read = -1;
    abort_edge = -1;
    shift_edges.delete();
    read_edges.delete();
    while (watching) begin
      @(negedge env.vif.clk);
      for (int k = 0; k < env.build.memories; k++)
        if (!env.same_bits(previous[k], srams[k].shift_reg)) begin
          shift_edges.push_back(env.vif.cycle);
          break;
        end
      for (int k = 0; k < env.build.memories; k++) previous[k] = srams[k].shift_reg;
      while (reads < fuse.reads) begin
        read_edges.push_back(env.vif.cycle);
        reads++;
      end
      if (first_read < 0 && fuse.reads > 0) first_read = env.vif.cycle;
      if (abort_edge < 0 && env.vif.psel && !env.vif.penable && env.vif.pwrite &&
          env.vif.paddr == REG_CTRL && env.vif.pwdata[1])
        abort_edge = env.vif.cycle + 1;
    end
  endtask

  task wait_reads(int count, string what);
    int waited = 0;
    while (fuse.reads < count && waited < env.wait_limit) begin
      @(negedge env.vif.clk);
      waited++;
    end
    env.stop_on_hang(fuse.reads >= count, what);
  endtask

  task start_watched(bit fuse_prog);
    start(mask, fuse_prog);
    watching = 1;
    fork
      monitor();
    join_none
  endtask

  task stop_watching();
    watching = 0;
    @(negedge env.vif.clk);
  endtask

  // One session with programming, aborted delay cycles after the start of
  // read number word + 1 of the scan.
  task abort_scan(int word, int delay, bit committed[16][]);
    bit [31:0] status;
    bit        saved_fuses[];
    int        late_shifts = 0;
    int        late_reads = 0;
    int        seen_by;
    string     what = $sformatf("ABORT in scan read %0d", word);

    saved_fuses = fuse.fuse;
    start_watched(1'b1);

    // Programming reads the fuses only in the scan until the read rotation.
    if (word > 0) begin
      wait_reads(word, {what, ": earlier scan reads"});
      env.read_reg(REG_STATUS, status);
      void'(env.sb.compare(status[6:4], 3'd7, {what, ": STATUS.PHASE"}));
    end
    wait_reads(word + 1, what);
    env.stop_on_hang(shift_visible(), {what, ": chain contents show each shift"});
    repeat (delay) @(negedge env.vif.clk);
    env.write_reg(REG_CTRL, CTRL_FUSE_PROG | CTRL_ABORT);
    env.wait_done(status);
    stop_watching();

    // hb_fuse sees the ABORT within four cycles, and m_chain_shift is a
    // registered output, so a rotation started at that point shifts the
    // macros one edge later. Until then the scan read in progress must not
    // have completed, and no rotation may have run since the first read.
    seen_by = int'(abort_edge) + 4 + 1;
    env.sb.note($sformatf("%s: first read at edge %0d, ABORT at %0d, %0d reads in all", what,
                          first_read, abort_edge, fuse.reads));
    void'(env.sb.check(abort_edge > first_read && first_read >= 0, {what, ": ABORT edge seen"}));
    foreach (read_edges[k])
      if (read_edges[k] <= abort_edge &&
          (k + 1 == read_edges.size() || read_edges[k+1] > abort_edge))
        void'(env.sb.check(seen_by < read_edges[k] + read_cycles, $sformatf(
                           "%s: read from edge %0d still in progress at edge %0d", what,
                           read_edges[k], seen_by)));
    foreach (shift_edges[k]) begin
      if (shift_edges[k] > first_read && shift_edges[k] <= seen_by)
        void'(env.sb.check(0, $sformatf("%s: shift at edge %0d, before the ABORT was seen", what,
                                        shift_edges[k])));
      if (shift_edges[k] > seen_by) late_shifts++;
    end
    foreach (read_edges[k]) if (read_edges[k] > seen_by) late_reads++;
    if (late_shifts > 0)
      env.sb.note($sformatf("%s: first late shift at edge %0d, %0d cycles after the ABORT", what,
                            shift_edges[shift_edges.size()-late_shifts],
                            shift_edges[shift_edges.size()-late_shifts] - abort_edge));
    env.sb.note($sformatf("%s: %0d reads started after edge %0d", what, late_reads, seen_by));
    void'(env.sb.compare(late_shifts, 0, $sformatf(
                         "%s: chain shifts after the ABORT was seen (edge %0d) until DONE", what,
                         seen_by)));

    // The scan is step 1 of programming, so the status is ABORTED, and
    // nothing is programmed.
    check_group(mask, status, 1'b1);
    expect_states(mask, RES_REPAIRED, what);
    void'(env.sb.check(status[1] && status[2], {what, ": STATUS DONE and ERROR"}));
    env.expect_reg(REG_FUSE_STATUS, 32'(PROG_ABORTED), 32'h7);
    void'(env.sb.compare(fuse.pulses, 0, {what, ": program pulses"}));
    void'(env.sb.check(env.same_bits(fuse.fuse, saved_fuses), {what, ": fuse array unchanged"}));

    // Only the committed block comes back.
    reload_expect(committed, {what, ", reload"});
  endtask

  task body();
    bit        committed[16][];
    bit [31:0] status;
    int        words;
    int        random_word;
    int        rotation_shifts = 0;

    m           = default_memory();
    mask        = 1 << m;
    words       = env.build.fuse_bits / 32;
    read_cycles = env.fuse_timing[4:0] == 0 || env.fuse_timing[4:0] > 16 ? 16 :
        int'(env.fuse_timing[4:0]);
    bring_up();

    // committed block 0, so the scan finds a used header and data
    stuck_cell(m, env.rng.next() [0]);
    session(mask, 1'b1);
    expect_states(mask, RES_REPAIRED, "first block");
    check_programming(1'b1);
    reload("block 0");
    for (int k = 0; k < env.build.memories; k++) committed[k] = srams[k].shift_reg;

    // New faults to program, then an ABORT in the first header read, the
    // last header read, the middle and the last word of the array, and a
    // word and cycle drawn from the seed. Each ABORT leaves enough of its
    // read for hb_fuse to see it before the read completes.
    repeat (2) stuck_cell(m, env.rng.next() [0]);
    list_faults(mask);
    random_word = env.rng.range(1, words - 2);
    abort_scan(0, 0, committed);
    abort_scan(env.build.fuse_blocks - 1, 0, committed);
    abort_scan(words / 2, 0, committed);
    abort_scan(words - 1, 0, committed);
    abort_scan(random_word, env.rng.below(read_cycles - 8), committed);

    // Programming without ABORT commits header 1 after the scan. Its
    // rotations show that the monitor sees the shifts.
    start_watched(1'b1);
    env.wait_done(status);
    stop_watching();
    check_group(mask, status);
    foreach (shift_edges[k]) if (shift_edges[k] > first_read) rotation_shifts++;
    env.sb.note($sformatf("programming without ABORT: %0d chain shifts after the first read",
                          rotation_shifts));
    void'(env.sb.check(first_read >= 0 && rotation_shifts > 0, $sformatf(
                       "%0d chain shifts seen in programming without ABORT", rotation_shifts)));
    expect_states(mask, RES_REPAIRED, "programming after the aborted scans");
    check_programming(1'b1);
    env.expect_reg(REG_FUSE_STATUS, 32'(PROG_COMMITTED), 32'h7);
    void'(env.sb.compare(env.free_header, 1, "header of the new block"));
    reload("blocks 0 and 1");

    session(mask, 1'b0);
    expect_states(mask, RES_PASS, "rerun after the reload");
  endtask
endclass

// =============================================================================
// hb_test_group_base.sv : group session checks, fault patterns, fuse helpers
// =============================================================================

virtual class hb_test_group_base extends hb_test_base;
  int state [16];
  int reason[16];
  int taken_rows[16][$];
  int taken_cols[16][$];

  // directory before the last programming session
  int expect_start;
  int expect_headers;
  bit fused_before[16][];

  // With one_cycle set the resets of reset_group last exactly one cycle and
  // a STATUS read follows in the first cycle after each.
  bit one_cycle;

  function new(hb_env env);
    super.new(env);
  endfunction

  function int by_build(int large_choice, int small_choice);
    return env.build.is_large ? large_choice : small_choice;
  endfunction

  function int columns(int m);
    return env.build.width[m] * env.build.cm[m];
  endfunction

  // --------------------------------------------------------------- line choice
  function int fresh_row(int m);
    int r;
    do r = env.rng.below(env.build.rows[m]);
    while (r inside {taken_rows[m]} || srams[m].row_entry[r] >= 0);
    taken_rows[m].push_back(r);
    return r;
  endfunction

  function int fresh_col(int m);
    int c;
    do c = env.rng.below(columns(m));
    while (c inside {taken_cols[m]} || srams[m].col_entry[c] >= 0);
    taken_cols[m].push_back(c);
    return c;
  endfunction

  // -------------------------------------------------------------- fault patterns
  // Stuck-at, transition or coupling on a main cell of a fresh row and column.
  function void random_cell(int m);
    int row = fresh_row(m);
    int col = fresh_col(m);
    case (env.rng.below(3))
      0: srams[m].stuck_at(AREA_MAIN, row, col, env.rng.next() [0]);
      1: srams[m].transition_at(AREA_MAIN, row, col, env.rng.next() [0]);
      default:
      srams[m].coupling(AREA_MAIN, row, col, AREA_MAIN, fresh_row(m), fresh_col(m),
                        env.rng.range(TRIGGER_ANY, TRIGGER_FALL), env.rng.next() [0],
                        env.rng.next() [0]);
    endcase
  endfunction

  function void stuck_cell(int m, bit value);
    srams[m].stuck_at(AREA_MAIN, fresh_row(m), fresh_col(m), value);
  endfunction

  // One word of row r with Sc+1 failing bits, which forces a row repair.
  function void must_repair_row(int m, int r);
    int mux = env.rng.below(env.build.cm[m]);
    for (int b = 0; b <= env.build.spare_cols; b++) begin
      int c = srams[m].column_of(mux, b);
      taken_cols[m].push_back(c);
      srams[m].stuck_at(AREA_MAIN, r, c, b[0]);
    end
  endfunction

  // Three failing cells in column c: a pivot, its spill, then an early
  // column allocation.
  function void column_cluster(int m, int c);
    for (int k = 0; k < 3; k++) srams[m].stuck_at(AREA_MAIN, fresh_row(m), c, k[0]);
  endfunction

  // A spare that fails on two lines is bad.
  function void bad_spare_row(int m, int i);
    srams[m].stuck_at(AREA_SPARE_ROW, i, fresh_col(m), 1'b1);
    srams[m].stuck_at(AREA_SPARE_ROW, i, fresh_col(m), 1'b0);
  endfunction

  function void bad_spare_col(int m, int j);
    srams[m].stuck_at(AREA_SPARE_COL, fresh_row(m), j, 1'b0);
    srams[m].transition_at(AREA_SPARE_COL, fresh_row(m), j, 1'b1);
  endfunction

  function void list_faults(int mask);
    for (int m = 0; m < env.build.memories; m++)
      if (mask[m]) foreach (srams[m].faults[f])
        env.sb.note($sformatf("memory %0d fault %s", m, srams[m].fault_text(srams[m].faults[f])));
  endfunction

  // ----------------------------------------------------------------- segments
  function bit entry_enabled(bit segment[], int m, int entry);
    return segment[env.entry_enable_offset(m, entry)];
  endfunction

  function int count_enabled(bit segment[], int m, bit rows);
    int count = 0;
    int first = rows ? 0 : env.build.sr_m[m];
    int last = rows ? env.build.sr_m[m] : env.build.entries(m);
    for (int e = first; e < last; e++) count += entry_enabled(segment, m, e);
    return count;
  endfunction

  // ------------------------------------------------------------ session checks
  task start(int mask, bit fuse_prog);
    note_directory();
    for (int m = 0; m < env.build.memories; m++) fused_before[m] = env.fused[m];
    env.start_session(mask, fuse_prog);
  endtask

  task session(int mask, bit fuse_prog, bit fuse_error = 0);
    bit [31:0] status;
    start(mask, fuse_prog);
    env.wait_done(status);
    check_group(mask, status, fuse_error);
  endtask

  // Every enabled memory against its own model, every chain segment bit for
  // bit, and the session-wide registers.
  task check_group(int mask, bit [31:0] status, bit extra_error = 0);
    bit        after[16][];
    bit        any_unrepairable = 0;
    bit        analyzed = 0;
    int        widest = 0;
    bit [31:0] value;
    int        bound = env.choose(env.build.spare_rows + env.build.spare_cols,
                                  env.build.spare_rows) + 32;

    for (int m = 0; m < env.build.memories; m++) begin
      state[m]  = RES_NOT_RUN;
      reason[m] = WHY_NONE;
      after[m]  = env.chain_before[m];
      if (!mask[m]) begin
        void'(env.sb.compare(srams[m].reads + srams[m].writes, 0,
                             $sformatf("operations on disabled memory %0d", m)));
        // START returns every result to NOT_RUN, so a disabled memory shows
        // no result from an earlier session.
        env.read_reg(REG_RESULT + 12'(4 * m), value);
        void'(env.sb.compare(value[2:0], RES_NOT_RUN, $sformatf("RESULT[%0d].STATE, disabled", m)));
        continue;
      end
      env.predict(m, state[m], reason[m], after[m]);
      check_result(m, after[m]);
      if (state[m] == RES_UNREPAIRABLE) any_unrepairable = 1;
      if (state[m] != RES_UNREPAIRABLE || reason[m] == WHY_NO_SOLUTION) analyzed = 1;
      foreach (srams[m].fails[k])
        if (srams[m].fails[k].kind == READ_ARRAY && $countones(srams[m].fails[k].failing) > widest)
          widest = $countones(srams[m].fails[k].failing);
    end

    for (int k = 0; k < env.build.memories; k++) begin
      void'(env.sb.check(env.same_bits(srams[k].shift_reg, after[k]),
                         $sformatf("memory %0d chain %s, expected %s", k,
                                   srams[k].chain_text(srams[k].shift_reg),
                                   srams[k].chain_text(after[k]))));
      void'(env.sb.check(env.same_bits(srams[k].active_reg, srams[k].shift_reg),
                         $sformatf("memory %0d active repair equals the chain", k)));
      env.check_distinct(k);
    end

    if (env.march_reads + env.march_writes == 0) env.check_latency_kept();
    else if (analyzed) begin
      env.read_reg(REG_LATENCY, value);
      void'(env.sb.check(value > 0 && value <= bound, $sformatf(
                         "LATENCY %0d within %0d cycles", value, bound)));
    end
    env.read_reg(REG_STALLS, value);
    if (widest <= 2) void'(env.sb.compare(value, 0, "STALLS with at most two failing bits a word"));
    else env.sb.note($sformatf("%0d stall cycles, widest failing word %0d bits", value, widest));
    void'(env.sb.compare(status[2], any_unrepairable || extra_error, "STATUS.ERROR"));
  endtask

  task check_result(int m, bit after[]);
    bit [31:0] result;
    int        unfused = 0;
    env.read_reg(REG_RESULT + 12'(4 * m), result);
    env.sb.note($sformatf("memory %0d: %0d failing reads, RESULT 0x%05h, model %s/%s", m,
                          srams[m].fails.size(), result, hb_ref_pkg::state_name(state[m]),
                          hb_ref_pkg::reason_name(reason[m])));
    void'(env.sb.compare(result[2:0], state[m], $sformatf("RESULT[%0d].STATE", m)));
    void'(env.sb.compare(result[6:4], reason[m], $sformatf("RESULT[%0d].REASON", m)));
    void'(env.sb.compare(result[11:8], count_enabled(after, m, 1'b1),
                         $sformatf("RESULT[%0d].ROWS", m)));
    void'(env.sb.compare(result[15:12], count_enabled(after, m, 1'b0),
                         $sformatf("RESULT[%0d].COLS", m)));
    for (int e = 0; e < env.build.entries(m); e++)
      if (entry_enabled(after, m, e) && !fused_before[m][e]) unfused++;
    void'(env.sb.compare(result[19:16], unfused, $sformatf("RESULT[%0d].UNFUSED", m)));

    // The program (March C- unless loaded) runs over every address of each
    // phase.
    if (state[m] == RES_PASS || state[m] == RES_REPAIRED) begin
      int addresses = env.build.rows[m] * env.build.cm[m];
      if (env.build.sr_m[m] > 0) addresses += env.build.sr_m[m] * env.build.cm[m];
      if (env.build.sc_m[m] > 0) addresses += env.build.rows[m] + env.build.sr_m[m];
      void'(env.sb.compare(srams[m].reads, env.march_reads * addresses,
                           $sformatf("reads of memory %0d", m)));
      void'(env.sb.compare(srams[m].writes, env.march_writes * addresses,
                           $sformatf("writes of memory %0d", m)));
    end
  endtask

  function void expect_states(int mask, int want, string what);
    for (int m = 0; m < env.build.memories; m++)
      if (mask[m])
        void'(env.sb.compare(state[m], want, $sformatf("model state of memory %0d, %s", m, what)));
  endfunction

  // -------------------------------------------------------------------- fuses
  function int headers_in_use();
    int count = 0;
    for (int k = 0; k < env.build.fuse_blocks; k++) if (fuse.word(k) != 0) count++;
    return count;
  endfunction

  // Largest of the directory end, the end of every valid header and one past
  // the highest programmed data bit.
  function int data_start();
    int start = 32 * env.build.fuse_blocks;
    for (int k = 0; k < env.build.fuse_blocks; k++) begin
      bit [31:0] header = fuse.word(k);
      if (header != 0 && env.header_valid(header) && header[11:0] + header[23:12] > start)
        start = header[11:0] + header[23:12];
    end
    for (int a = 32 * env.build.fuse_blocks; a < env.build.fuse_bits; a++)
      if (fuse.fuse[a] && a + 1 > start) start = a + 1;
    return start;
  endfunction

  function void note_directory();
    expect_start   = data_start();
    expect_headers = headers_in_use();
  endfunction

  // Decodes header k alone.
  function void decode_one(int k, output bit image[16][]);
    bit [31:0] saved[16];
    int        headers;
    int        blocks;
    for (int h = 0; h < env.build.fuse_blocks; h++) begin
      saved[h] = fuse.word(h);
      if (h != k) fuse.preload_word(h, 32'h0);
    end
    env.decode_fuses(image, headers, blocks);
    for (int h = 0; h < env.build.fuse_blocks; h++) fuse.preload_word(h, saved[h]);
  endfunction

  // After a session with programming: the status, the window and the whole
  // image (env.check_fuse), then the directory scan fields, the block
  // placement and the exact entries of the new block.
  task check_programming(bit expect_commit);
    bit [31:0] status;
    env.read_reg(REG_FUSE_STATUS, status);
    void'(env.sb.compare(status[7:4], expect_headers, "FUSE_STATUS.HEADERS"));
    void'(env.sb.compare(status[20:8], expect_start, "FUSE_STATUS.BITS_USED"));
    env.check_fuse(expect_commit);
    if (expect_commit) begin
      bit [31:0] header = fuse.word(env.free_header);
      bit        block[16][];
      void'(env.sb.compare(header[11:0], expect_start, $sformatf(
                           "offset of block %0d, the data start", env.free_header)));
      decode_one(env.free_header, block);
      for (int m = 0; m < env.build.memories; m++) begin
        bit want[] = new[env.build.segment_bits(m)];
        for (int e = 0; e < env.build.entries(m); e++) begin
          int offset = env.entry_enable_offset(m, e);
          int bits = e < env.build.sr_m[m] ? env.build.row_bits : env.build.col_bits;
          if (srams[m].shift_reg[offset] && !fused_before[m][e])
            for (int b = 0; b <= bits; b++) want[offset+b] = srams[m].shift_reg[offset+b];
        end
        void'(env.sb.check(env.same_bits(block[m], want), $sformatf(
                           "memory %0d in block %0d %s, unfused entries %s", m, env.free_header,
                           srams[m].chain_text(block[m]), srams[m].chain_text(want))));
      end
    end
  endtask

  // ------------------------------------------------------------------ reload
  task reset_group(string what);
    env.reset(one_cycle ? 1 : 8, 1'b1);
    if (one_cycle) read_first_cycle(what);
  endtask

  task reload_expect(bit want[16][], string what);
    bit image[16][];
    int headers;
    int blocks;
    reset_group(what);
    env.wait_ready();
    env.decode_fuses(image, headers, blocks);
    for (int k = 0; k < env.build.memories; k++) begin
      void'(env.sb.check(env.same_bits(srams[k].shift_reg, want[k]), $sformatf(
                         "%s: memory %0d chain after reload %s, expected %s", what, k,
                         srams[k].chain_text(srams[k].shift_reg), srams[k].chain_text(want[k]))));
      void'(env.sb.check(env.same_bits(srams[k].shift_reg, image[k]), $sformatf(
                         "%s: memory %0d chain equals the committed blocks", what, k)));
    end
    for (int m = 0; m < env.build.memories; m++)
      env.expect_reg(REG_RESULT + 12'(4 * m), 32'h0);
    env.expect_reg(REG_STATUS, STATUS_READY);
  endtask

  // The chain after the reload equals the chain before the reset.
  task reload(string what);
    bit saved[16][];
    for (int k = 0; k < env.build.memories; k++) saved[k] = srams[k].shift_reg;
    reload_expect(saved, what);
  endtask
endclass

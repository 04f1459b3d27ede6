// =============================================================================
// hb_test_march_program.sv : loaded march programs in test-only and repair
// =============================================================================

class hb_test_march_program extends hb_test_periphery;
  bit [31:0] program_words[16];
  int        reads;
  int        writes;
  bit        read_invert[$];
  int        hand[16];

  function new(hb_env env);
    super.new(env);
  endfunction

  // Background bit of main cell (row, column) for a background code
  function bit background(int code, int row, int column);
    case (code)
      1:       return row[0] ^ column[0];
      2:       return row[0];
      3:       return column[0];
      default: return 1'b0;
    endcase
  endfunction

  // A program whose every read expects the polarity of the last write, so a
  // fault-free memory passes. Every operation count from 1 to 6 is used, and
  // 7 stands for 6. The words after the ending element hold noise that must
  // be ignored.
  function void make_program();
    int  counts[$] = '{2, 3, 4, 5, 6, 7};
    bit  polarity = 1'b0;
    int  elements;
    counts.shuffle();
    foreach (program_words[e]) program_words[e] = 32'h0;
    read_invert.delete();
    reads  = 0;
    writes = 1;

    // up(w0) first, so that every cell holds the background
    program_words[0]      = env.rng.next() & 32'h0000_FFC0;
    program_words[0][3:1] = 3'd1;
    program_words[0][5:4] = 2'b01;
    elements = 1;
    foreach (counts[k]) begin
      bit [31:0] word = env.rng.next() & 32'h0000_FFFF;
      int        operations = counts[k] == 7 ? 6 : counts[k];
      word[3:1] = 3'(counts[k]);
      for (int op = 0; op < operations; op++) begin
        bit write = env.rng.chance(40);
        bit invert = write ? env.rng.chance(50) : polarity;
        word[4+2*op] = write;
        word[5+2*op] = invert;
        if (write) begin
          polarity = invert;
          writes++;
        end else begin
          read_invert.push_back(invert);
          reads++;
        end
      end
      program_words[elements++] = word;
    end

    // ending element, then noise
    program_words[elements] = env.rng.next() & 32'h0000_FFF1;
    for (int e = elements + 1; e < 16; e++) program_words[e] = env.rng.next() & 32'h0000_FFFF;
  endfunction

  task load_program();
    foreach (program_words[e]) env.write_reg(REG_MCODE + 12'(4 * e), program_words[e]);
    foreach (program_words[e]) env.expect_reg(REG_MCODE + 12'(4 * e), program_words[e]);
    env.march_reads  = reads;
    env.march_writes = writes;
    sb_note($sformatf("program %p: %0d reads and %0d writes per address", program_words, reads,
                      writes));
  endtask

  // Stuck cells on distinct free rows of memory m. A stuck cell fails each
  // read that expects the other value.
  function void place_faults(int m, int count);
    int row[];
    int col[];
    pick_free_cells(m, count, row, col);
    foreach (row[k]) begin
      bit value = env.rng.chance(50);
      bit expected_background = background(env.options[2:1], row[k], col[k]);
      srams[m].stuck_at(AREA_MAIN, row[k], col[k], value);
      foreach (read_invert[r]) if ((expected_background ^ read_invert[r]) != value) hand[m]++;
    end
  endfunction

  task body();
    int        m = default_memory();
    int        second = env.build.is_large ? 5 : 2;
    int        mask = (1 << m) | (1 << second);
    int        state;
    longint    total = 0;
    bit [31:0] status;
    bit [31:0] fails;

    bring_up();
    env.options = 3'(env.rng.below(8));
    make_program();
    load_program();

    // ------------------------------------------------------- test-only
    place_faults(m, 3);
    place_faults(second, 2);
    start_timed(mask, CTRL_TEST_ONLY);
    wait_idle(status);
    void'(env.sb.check(!status[2], "no ERROR in test-only mode"));
    for (int k = 0; k < env.build.memories; k++) begin
      int addresses = env.build.rows[k] * env.build.cm[k];
      if (!mask[k]) continue;
      void'(env.sb.compare(srams[k].reads, reads * addresses,
                           $sformatf("array reads of memory %0d", k)));
      void'(env.sb.compare(srams[k].writes, writes * addresses,
                           $sformatf("array writes of memory %0d", k)));
      void'(env.sb.compare(srams[k].fails.size(), hand[k],
                           $sformatf("failing reads of memory %0d against the hand count", k)));
      expect_result(k, RES_FAILED, "test-only with the loaded program");
      total += hand[k];
    end
    env.read_reg(REG_FAILS, fails);
    void'(env.sb.compare(fails, total, "FAILS with the loaded program"));

    // ----------------------------------------------------------- repair
    // The model replays the failing reads of every phase, spares included.
    normal_session(m, "repair with the loaded program", state);
    expect_state(state, RES_REPAIRED, "repair with the loaded program");
    env.options = 3'(env.rng.below(8));
    normal_session(second, "second memory, other options", state);
    expect_state(state, RES_REPAIRED, "second memory with the loaded program");
  endtask
endclass

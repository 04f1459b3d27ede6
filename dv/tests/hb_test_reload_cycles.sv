// =============================================================================
// hb_test_reload_cycles.sv : reload time and content for varied fuse contents
// =============================================================================

class hb_test_reload_cycles extends hb_test_group_base;
  bit     blocks[4][16][];
  longint measured[$];
  string  names[$];

  function new(hb_env env);
    super.new(env);
  endfunction

  // Full segments of the chosen memories, entries dealt over four blocks.
  function void make_blocks(int chosen[$]);
    for (int b = 0; b < 4; b++) empty_image(blocks[b]);
    foreach (chosen[i]) begin
      int m = chosen[i];
      int turn = env.rng.below(4);
      bit full[] = new[env.build.segment_bits(m)];
      random_segment(m, 0, env.build.sr_m[m], 0, env.build.sc_m[m], full);
      for (int e = 0; e < env.build.entries(m); e++) begin
        int b = (e + turn) % 4;
        int first = env.entry_enable_offset(m, e);
        int last = e + 1 < env.build.entries(m) ? env.entry_enable_offset(m, e + 1) :
            env.build.segment_bits(m);
        for (int k = first; k < last; k++) blocks[b][m][k] = full[k];
      end
    end
  endfunction

  // Headers 0 to count-1 take blocks 0 to count-1 back to back.
  function void preload(int count, int uncommitted = -1);
    int next = 32 * env.build.fuse_blocks;
    fuse.erase();
    for (int k = 0; k < count; k++) next = env.preload_block(k, next, blocks[k], k != uncommitted);
    void'(env.sb.check(next <= env.build.fuse_bits,
                       $sformatf("preloaded blocks end at %0d", next)));
  endfunction

  function void expect_blocks(bit loaded[4], output bit want[16][]);
    empty_image(want);
    for (int b = 0; b < 4; b++)
      if (loaded[b])
        for (int m = 0; m < env.build.memories; m++)
          foreach (want[m][k]) want[m][k] |= blocks[b][m][k];
  endfunction

  task measure(string name, bit loaded[4]);
    bit     want[16][];
    longint start;
    expect_blocks(loaded, want);
    env.reset(8, 1'b1);
    start = env.vif.cycle;
    void'(env.sb.check(env.vif.ready === 1'b0, {name, ": ready low after reset"}));
    env.wait_ready();
    measured.push_back(env.vif.cycle - start);
    names.push_back(name);
    env.sb.note($sformatf("reload with %s: %0d cycles", name, env.vif.cycle - start));
    for (int k = 0; k < env.build.memories; k++)
      void'(env.sb.check(env.same_bits(srams[k].shift_reg, want[k]), $sformatf(
                         "%s: memory %0d chain after reload %s, expected %s", name, k,
                         srams[k].chain_text(srams[k].shift_reg), srams[k].chain_text(want[k]))));
  endtask

  task body();
    int        chosen[$];
    int        spare_memory = by_build(13, 2);
    bit [31:0] header;
    bit [31:0] status;

    if (env.build.is_large) chosen = '{0, 3, 7, 12, 15};
    else chosen = '{0, 1, 3};
    bring_up();
    make_blocks(chosen);

    fuse.erase();
    measure("empty fuse array", '{0, 0, 0, 0});

    preload(1);
    measure("one block", '{1, 0, 0, 0});

    preload(4);
    measure("every header used", '{1, 1, 1, 1});

    // Nothing is left to program, and a new repair finds the directory full.
    session(1 << spare_memory, 1'b1);
    expect_states(1 << spare_memory, RES_PASS, "fault-free memory");
    check_programming(1'b0);
    stuck_cell(spare_memory, 1'b1);
    session(1 << spare_memory, 1'b1, 1'b1);
    expect_states(1 << spare_memory, RES_REPAIRED, "repair with every header used");
    env.read_reg(REG_FUSE_STATUS, status);
    void'(env.sb.compare(status[2:0], FST_FULL, "FUSE_STATUS.PROG with every header used"));
    void'(env.sb.compare(status[7:4], 4, "FUSE_STATUS.HEADERS with every header used"));
    void'(env.sb.compare(fuse.pulses, 0, "pulses with the directory full"));

    // A Berger code that no longer matches
    preload(4);
    header = fuse.word(1);
    header[0] = !header[0];
    fuse.preload_word(1, header);
    measure("damaged header 1", '{1, 0, 1, 1});

    // Header 0 with a reserved bit set, so rotation 0 loads zeros.
    preload(4);
    header = fuse.word(0);
    header[29] = 1'b1;
    fuse.preload_word(0, header);
    measure("damaged header 0", '{0, 1, 1, 1});

    preload(4, 2);
    measure("uncommitted block 2", '{1, 1, 0, 1});

    // A header whose offset points into the directory
    preload(4);
    header = fuse.word(2);
    fuse.preload_word(2, env.make_header(4, header[23:12], 1'b1));
    measure("header 2 inside the directory", '{1, 1, 0, 1});

    // A block running past the end of the array
    preload(4);
    fuse.preload_word(3, env.make_header(env.build.fuse_bits - 8, 64, 1'b1));
    measure("header 3 past the array", '{1, 1, 1, 0});

    // One block with every entry of every memory, the longest there is
    fuse.erase();
    for (int b = 0; b < 4; b++) empty_image(blocks[b]);
    for (int m = 0; m < env.build.memories; m++)
      random_segment(m, 0, env.build.sr_m[m], 0, env.build.sc_m[m], blocks[0][m]);
    preload(1);
    measure("every entry in one block", '{1, 0, 0, 0});

    // A stray programmed bit near the end leaves no room for a new block.
    fuse.erase();
    fuse.preload_bit(env.build.fuse_bits - 2, 1'b1);
    measure("stray data bit", '{0, 0, 0, 0});
    session(1 << spare_memory, 1'b1, 1'b1);
    expect_states(1 << spare_memory, RES_REPAIRED, "repair with the data area used up");
    env.read_reg(REG_FUSE_STATUS, status);
    void'(env.sb.compare(status[2:0], FST_FULL, "FUSE_STATUS.PROG with the data area used up"));
    void'(env.sb.compare(status[20:8], env.build.fuse_bits - 1, "FUSE_STATUS.BITS_USED"));
    void'(env.sb.compare(fuse.pulses, 0, "pulses with the data area used up"));

    foreach (measured[k])
      void'(env.sb.compare(measured[k], measured[0], $sformatf(
                           "reload cycles with %s against %s", names[k], names[0])));
  endtask
endclass

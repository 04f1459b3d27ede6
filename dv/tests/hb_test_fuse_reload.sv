// =============================================================================
// hb_test_fuse_reload.sv : reload of preloaded blocks, then incremental repair
// =============================================================================

class hb_test_fuse_reload extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    bit        first [16][];
    bit        second[16][];
    bit        lost  [16][];
    int        m = default_memory();
    int        other = env.build.is_large ? 5 : 2;
    int        start = 32 * env.build.fuse_blocks;
    int        next;
    int        state;
    int        row[];
    int        col[];
    bit [31:0] header;

    bring_up();
    empty_image(first);
    empty_image(second);
    empty_image(lost);

    // Two committed blocks add to memory m, the first also to the other
    // memory. A third block has no commit bit and must not load.
    random_segment(m, 0, 2, 0, 1, first[m]);

    // row entry 1 moves to the second block
    for (int b = env.entry_enable_offset(m, 1); b < env.entry_enable_offset(m, 2); b++) begin
      second[m][b] = first[m][b];
      first[m][b]  = 1'b0;
    end
    random_segment(other, 0, 1, 0, 1, first[other]);
    random_segment(other, 1, 1, 1, 1, lost[other]);

    next = preload_first(start, first, second, lost);
    reload_and_compare(first, second);

    // A new fault is repaired into the free entries and appended under
    // header 3.
    pick_free_cells(m, 2, row, col);
    srams[m].stuck_at(AREA_MAIN, row[0], col[0], 1'b1);
    srams[m].transition_at(AREA_MAIN, row[1], col[1], 1'b0);
    env.repair_flow(m, state);
    expect_state(state, RES_REPAIRED, "incremental repair");
    header = fuse.word(3);
    void'(env.sb.check(header[31], "block of the incremental repair under header 3"));
    void'(env.sb.check(header[11:0] >= next, $sformatf(
                       "new block at %0d after the programmed bits ending at %0d",
                       header[11:0], next)));
  endtask

  function int preload_first(int start, bit first[16][], bit second[16][], bit lost[16][]);
    int next = env.preload_block(0, start, first, 1'b1);
    next = env.preload_block(1, next, second, 1'b1);
    return env.preload_block(2, next + 5, lost, 1'b0);
  endfunction

  task reload_and_compare(bit first[16][], bit second[16][]);
    env.reset(8, 1'b1);
    env.wait_ready();
    for (int k = 0; k < env.build.memories; k++) begin
      bit want[] = new[first[k].size()];
      foreach (want[b]) want[b] = first[k][b] | second[k][b];
      void'(env.sb.check(env.same_bits(srams[k].shift_reg, want),
                         $sformatf("memory %0d chain after reload %s, fuses %s", k,
                                   srams[k].chain_text(srams[k].shift_reg),
                                   srams[k].chain_text(want))));
    end
  endtask
endclass

// =============================================================================
// hb_test_wait_latency.sv : reload result against the read latency
// =============================================================================

class hb_test_wait_latency extends hb_test_reload_cycles;
  function new(hb_env env);
    super.new(env);
  endfunction

  // The same fuse contents reloaded under every latency profile give one
  // chain, equal to the blocks expected from the contents.
  task compare_profiles(string name, bit loaded[4]);
    int profiles[$] = '{LATENCY_WITHIN, LATENCY_FIXED, LATENCY_FIXED, LATENCY_FIXED,
                        LATENCY_FIXED, LATENCY_MIXED, LATENCY_MIXED, LATENCY_LATE};
    int fixed   [$] = '{1, 16, 17, 33, 200, 1, 1, 1};
    bit want[16][];
    bit first[16][];
    expect_blocks(loaded, want);
    foreach (profiles[p]) begin
      string what = $sformatf("%s, profile %0d fixed %0d", name, profiles[p], fixed[p]);
      fuse.latency.profile = profiles[p];
      fuse.latency.fixed   = fixed[p];
      fuse.latency.reseed(64'(env.seed) * 131 + 64'(p));
      env.reset(8, 1'b1);
      env.wait_ready();
      env.sb.note($sformatf("%s: reload of %0d cycles, %0d late answers", what, env.last_reload,
                            fuse.latency.late_since_reset));
      if (p == 0) for (int k = 0; k < env.build.memories; k++) first[k] = srams[k].shift_reg;
      for (int k = 0; k < env.build.memories; k++) begin
        void'(env.sb.check(env.same_bits(srams[k].shift_reg, want[k]), $sformatf(
                           "%s: memory %0d chain %s, expected %s", what, k,
                           srams[k].chain_text(srams[k].shift_reg), srams[k].chain_text(want[k]))));
        void'(env.sb.check(env.same_bits(srams[k].shift_reg, first[k]), $sformatf(
                           "%s: memory %0d chain equals the first reload", what, k)));
      end
    end
  endtask

  task body();
    int        chosen[$] = '{0, 1, 3};
    bit [31:0] header;

    env.stop_on_hang(fuse.latency != null, "fuse leaf model with a wait in this build");
    bring_up();
    make_blocks(chosen);

    preload(4);
    compare_profiles("every header used", '{1, 1, 1, 1});

    preload(4, 2);
    compare_profiles("uncommitted block 2", '{1, 1, 0, 1});

    preload(4);
    header = fuse.word(1);
    header[0] = !header[0];
    fuse.preload_word(1, header);
    compare_profiles("damaged header 1", '{1, 0, 1, 1});

    fuse.erase();
    for (int b = 0; b < 4; b++) empty_image(blocks[b]);
    for (int m = 0; m < env.build.memories; m++)
      random_segment(m, 0, env.build.sr_m[m], 0, env.build.sc_m[m], blocks[0][m]);
    preload(1);
    compare_profiles("every entry in one block", '{1, 0, 0, 0});
  endtask
endclass

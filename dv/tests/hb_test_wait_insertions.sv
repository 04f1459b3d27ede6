// =============================================================================
// hb_test_wait_insertions.sv : two insertions with reloads under waits
// =============================================================================

class hb_test_wait_insertions extends hb_test_wait_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int mask = 4'b0111;

    require_leaf();
    choose_timing();
    env.options = 3'(env.rng.below(8));
    bring_up();
    fuse.latency.clear_counts();

    for (int insertion = 1; insertion <= 2; insertion++) begin
      env.sb.note($sformatf("insertion %0d", insertion));
      insert_faults(mask);
      session(mask, 1'b1);
      expect_states(mask, RES_REPAIRED, $sformatf("insertion %0d", insertion));
      check_programming(1'b1);
      void'(env.sb.check(fuse.word(insertion - 1) [31], $sformatf(
                         "insertion %0d committed under header %0d", insertion, insertion - 1)));

      session(mask, 1'b1);
      expect_states(mask, RES_PASS, $sformatf("rerun of insertion %0d", insertion));
      check_programming(1'b0);

      reload($sformatf("after insertion %0d", insertion));
    end
    check_draws("two insertions");

    session(mask, 1'b0);
    expect_states(mask, RES_PASS, "after the last reload");
    void'(env.sb.compare(headers_in_use(), 2, "headers in use"));
  endtask
endclass

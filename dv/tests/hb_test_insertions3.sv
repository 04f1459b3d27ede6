// =============================================================================
// hb_test_insertions3.sv : three insertions with new faults and reloads
// =============================================================================

class hb_test_insertions3 extends hb_test_group_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int memories[3];
    int mask = 0;
    int blocks = 0;

    // one memory without row spares in the large build
    memories = env.build.is_large ? '{12, 5, 3} : '{0, 1, 2};
    foreach (memories[k]) mask |= 1 << memories[k];
    env.options = 3'(env.rng.below(8));
    bring_up();

    for (int insertion = 1; insertion <= 3; insertion++) begin
      env.sb.note($sformatf("insertion %0d", insertion));

      // new faults on lines not repaired yet, a third of the spares each time
      foreach (memories[k]) begin
        int m = memories[k];
        int count = env.build.entries(m) / 3;
        if (count < 1) count = 1;
        repeat (count) begin
          if (env.rng.next() [0]) stuck_cell(m, env.rng.next() [0]);
          else begin
            int row = fresh_row(m);
            int col = fresh_col(m);
            srams[m].transition_at(AREA_MAIN, row, col, env.rng.next() [0]);
          end
        end
      end
      list_faults(mask);

      session(mask, 1'b1);
      expect_states(mask, RES_REPAIRED, $sformatf("insertion %0d", insertion));
      check_programming(1'b1);
      blocks++;
      void'(env.sb.check(fuse.word(insertion - 1) [31], $sformatf(
                         "insertion %0d committed under header %0d", insertion, insertion - 1)));

      // The rerun programs nothing, because the commit set the fused bits.
      session(mask, 1'b1);
      expect_states(mask, RES_PASS, $sformatf("rerun of insertion %0d", insertion));
      check_programming(1'b0);

      reload($sformatf("after insertion %0d", insertion));
    end

    session(mask, 1'b0);
    expect_states(mask, RES_PASS, "after the last reload");
    void'(env.sb.compare(headers_in_use(), blocks, "headers in use"));
  endtask
endclass

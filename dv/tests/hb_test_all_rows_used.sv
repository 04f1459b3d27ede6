// =============================================================================
// hb_test_all_rows_used.sv : new row faults with every row entry in use
// =============================================================================

class hb_test_all_rows_used extends hb_test_collector_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  // Seed 1 and 3 use the rows through failing rows and keep the chain, seed 2
  // and 4 load them from a fuse block. Seed 3 adds Sc(m)+1 faults, which the
  // columns cannot take.
  task body();
    int m = env.build.is_large ? 12 : 0;
    int rows = env.build.sr_m[m];
    int cols = env.build.sc_m[m];
    int count = env.seed % 4 == 3 ? cols + 1 : 3;
    bit one_word = env.seed % 4 inside {1, 0};
    int state;
    int reason;
    int row;
    int used[$];

    bring_up();
    if (env.seed % 2 == 0) begin
      bit image[16][];
      empty_image(image);
      random_segment(m, 0, rows, 0, 0, image[m]);
      void'(env.preload_block(0, 32 * env.build.fuse_blocks, image, 1'b1));
      env.reset(8, 1'b1);
      env.wait_ready();
      for (int r = 0; r < srams[m].rows; r++) if (srams[m].row_entry[r] >= 0) used.push_back(r);
      void'(env.sb.compare(used.size(), rows, "row entries loaded from the fuses"));
    end else begin
      // Sc+1 failing bits force each row.
      while (used.size() < rows) begin
        int r = env.rng.below(srams[m].rows);
        int mux = env.rng.below(srams[m].cm);
        int first = env.rng.below(srams[m].width - env.build.spare_cols);
        if (r inside {used}) continue;
        used.push_back(r);
        for (int b = first; b <= first + env.build.spare_cols; b++) begin
          stuck(m, r, column(m, mux, b), 1);
        end
        env.sb.note($sformatf("failing row %0d", r));
      end
      session(m, state, reason);
      expect_state(state, RES_REPAIRED, "failing rows");
      expect_lines(rows, 0, "failing rows");
      rerun(m, state);
    end

    // new faults in a row of their own
    do row = env.rng.below(srams[m].rows); while (row inside {used});
    if (one_word) begin
      int mux = env.rng.below(srams[m].cm);
      int first = env.rng.below(srams[m].width - count + 1);
      for (int k = 0; k < count; k++) stuck(m, row, column(m, mux, first + k), 1);
    end else begin
      for (int k = 0; k < count; k++) begin
        stuck(m, row, column(m, k % srams[m].cm, 2 * (k / srams[m].cm) + env.rng.below(2)), 1);
      end
    end
    env.sb.note($sformatf("%0d faults in row %0d, %s", count, row,
                          one_word ? "one word" : "spread over words"));
    session(m, state, reason);
    if (count <= cols) begin
      expect_state(state, RES_REPAIRED, "faults in a new row");
      expect_lines(rows, count, "faults in a new row");
      rerun(m, state);
    end else expect_state(state, RES_UNREPAIRABLE, "more faults in a new row than columns");
  endtask
endclass

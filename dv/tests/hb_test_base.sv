// =============================================================================
// hb_test_base.sv : common test steps and fault placement
// =============================================================================

virtual class hb_test_base;
  hb_env env;

  function new(hb_env env);
    this.env = env;
  endfunction

  pure virtual task body();

  // small memory of the default group with spares of both kinds
  function int default_memory();
    return env.build.is_large ? 12 : 1;
  endfunction

  task bring_up();
    env.reset();
    env.wait_ready();
  endtask

  // main cells on distinct rows and columns
  function void pick_cells(int m, int count, output int row[], output int col[]);
    hb_sram_model model = srams[m];
    row = new[count];
    col = new[count];
    for (int k = 0; k < count; k++) begin
      forever begin
        bit clash = 0;
        row[k] = env.rng.below(model.rows);
        col[k] = env.rng.below(model.cols);
        for (int j = 0; j < k; j++) if (row[j] == row[k] || col[j] == col[k]) clash = 1;
        if (!clash) break;
      end
    end
  endfunction

  // main cells whose row and column are not repaired
  function void pick_free_cells(int m, int count, output int row[], output int col[]);
    forever begin
      bit free = 1;
      pick_cells(m, count, row, col);
      for (int k = 0; k < count; k++)
        if (srams[m].row_entry[row[k]] >= 0 || srams[m].col_entry[col[k]] >= 0) free = 0;
      if (free) return;
    end
  endfunction

  // Segment of memory m with the given entries enabled on distinct lines.
  function void random_segment(int m, int first_row, int row_count, int first_col, int col_count,
                               ref bit segment[]);
    int lines[$];
    for (int i = first_row; i < first_row + row_count; i++) begin
      int offset = env.entry_enable_offset(m, i);
      int line;
      do line = env.rng.below(env.build.rows[m]); while (line inside {lines});
      lines.push_back(line);
      segment[offset] = 1'b1;
      for (int b = 0; b < env.build.row_bits; b++)
        segment[offset+1+b] = line[env.build.row_bits-1-b];
    end
    lines.delete();
    for (int j = first_col; j < first_col + col_count; j++) begin
      int offset = env.entry_enable_offset(m, env.build.sr_m[m] + j);
      int line;
      do line = env.rng.below(env.build.width[m] * env.build.cm[m]); while (line inside {lines});
      lines.push_back(line);
      segment[offset] = 1'b1;
      for (int b = 0; b < env.build.col_bits; b++)
        segment[offset+1+b] = line[env.build.col_bits-1-b];
    end
  endfunction

  function void empty_image(output bit image[16][]);
    for (int m = 0; m < env.build.memories; m++) image[m] = new[env.build.segment_bits(m)];
  endfunction

  task expect_state(int got, int want, string what);
    void'(env.sb.compare(got, want, what));
  endtask
endclass

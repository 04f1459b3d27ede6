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

  // rst_n has been low since time zero. Releasing it after the first clock
  // edge gives a power-up reset of exactly one cycle from the random initial
  // state.
  task release_power_up();
    void'(env.sb.check(env.vif.cycle == 0, $sformatf(
                       "power-up reset before the first clock edge, cycle %0d", env.vif.cycle)));
    @(posedge env.vif.clk);
    #1 env.vif.rst_n = 1'b1;
  endtask

  // STATUS read with its setup phase in the current cycle, the first one
  // after a reset
  task read_first_cycle(string when);
    bit [31:0] data;
    bit        error;
    bit        completed;
    env.apb.setup(1'b0, REG_STATUS, 32'h0, 4'h0);
    env.apb.finish(data, error, completed);
    void'(env.sb.check(completed, {when, ": read in the first cycle after reset completed"}));
    void'(env.sb.compare(error, 0, {when, ": PSLVERR of the first read"}));
    void'(env.sb.compare(data, 32'h0, {when, ": STATUS in the first cycle after reset"}));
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

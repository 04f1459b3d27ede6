// =============================================================================
// hb_test_test_only.sv : test-only session counts failing words
// =============================================================================

class hb_test_test_only extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int        m = default_memory();
    int        clean = env.build.is_large ? 9 : 2;
    int        row[];
    int        col[];
    bit [31:0] status;
    bit [31:0] result;
    bit [31:0] fails;
    int        total = 0;

    bring_up();
    pick_cells(m, 3, row, col);
    srams[m].stuck_at(AREA_MAIN, row[0], col[0], 1'b1);
    srams[m].transition_at(AREA_MAIN, row[1], col[1], 1'b1);
    srams[m].stuck_at(AREA_MAIN, row[2], col[2], 1'b0);
    srams[m].stuck_at(AREA_SPARE_ROW, 0, col[0], 1'b1);

    env.start_session((1 << m) | (1 << clean), 1'b0, 1'b1);
    env.wait_done(status);
    void'(env.sb.check(!status[2], "no ERROR in test-only mode"));

    for (int k = 0; k < 2; k++) begin
      int memory = k == 0 ? m : clean;
      int words = 0;
      foreach (srams[memory].fails[f]) if (srams[memory].fails[f].kind == READ_ARRAY) words++;
      void'(env.sb.compare(srams[memory].fails.size(), words,
                           $sformatf("memory %0d spares untouched in test-only mode", memory)));
      void'(env.sb.compare(srams[memory].reads, 5 * env.build.rows[memory] * env.build.cm[memory],
                           $sformatf("memory %0d array reads", memory)));
      env.read_reg(REG_RESULT + 12'(4 * memory), result);
      void'(env.sb.compare(result[2:0], words > 0 ? RES_FAILED : RES_PASS,
                           $sformatf("RESULT[%0d].STATE", memory)));
      total += words;
      void'(env.sb.check(env.same_bits(srams[memory].shift_reg, env.chain_before[memory]),
                         $sformatf("memory %0d chain unchanged", memory)));
    end
    // FAILS counts the failing array words of both enabled memories.
    env.read_reg(REG_FAILS, fails);
    void'(env.sb.compare(fails, total, "FAILS"));
    void'(env.sb.check(srams[m].fails.size() > 0, "faulty memory failed"));
    void'(env.sb.compare(fuse.pulses, 0, "no fuse pulse in test-only mode"));
  endtask
endclass

// =============================================================================
// hb_test_wait_base.sv : fuse leaf latency control and waited accesses
// =============================================================================

virtual class hb_test_wait_base extends hb_test_group_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  // The wait tests need the leaf model of the net build.
  task require_leaf();
    env.stop_on_hang(fuse.latency != null, "fuse leaf model with a wait in this build");
  endtask

  function void set_profile(int profile, int fixed = 1);
    fuse.latency.profile = profile;
    fuse.latency.fixed   = fixed;
    env.sb.note($sformatf("latency profile %0d, fixed %0d", profile, fixed));
  endfunction

  function int read_count();
    int cycles = int'(env.fuse_timing[4:0]);
    return (cycles == 0 || cycles > 16) ? 16 : cycles;
  endfunction

  function int pulse_count();
    return env.fuse_timing[31:16] == 0 ? 1 : int'(env.fuse_timing[31:16]);
  endfunction

  // Seed 1 keeps the reset timing, seed 2 the array's shortest read and
  // pulse, and seed 3 the shortest counts with the leaf timing the array.
  function void choose_timing();
    case ((env.seed - 1) % 3)
      1: env.fuse_timing = 32'h0008_0005;
      2: begin
        env.fuse_timing      = 32'h0001_0001;
        fuse.latency.floor = fuse.pulse_cycles;
      end
      default: env.fuse_timing = 32'h0040_0010;
    endcase
    env.sb.note($sformatf("FUSE_TIMING 0x%08h, answer floor %0d", env.fuse_timing,
                          fuse.latency.floor));
  endfunction

  // The draws since the last clear held answers after the own count and,
  // unless a floor lifts them all, answers within it.
  function void check_draws(string what);
    env.sb.note($sformatf("%s: %0d answers, %0d early, %0d at the count, %0d late, %0d long, longest %0d",
                          what, fuse.latency.draws, fuse.latency.early, fuse.latency.equal,
                          fuse.latency.late, fuse.latency.long_draws, fuse.latency.longest));
    void'(env.sb.check(fuse.latency.late > 0, {what, ": answers after the own count"}));
    if (fuse.latency.floor == 0)
      void'(env.sb.check(fuse.latency.early + fuse.latency.equal > 0,
                         {what, ": answers within the own count"}));
  endfunction

  // Polls until the controller holds a read (or a pulse) past its own count.
  task wait_overdue(bit pulse, string what);
    int waited = 0;
    while (!(pulse ? fuse.overdue_pulse : fuse.overdue_read) && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
    end
    env.stop_on_hang(pulse ? fuse.overdue_pulse : fuse.overdue_read, what);
  endtask

  // Polls until a pulse on a data bit (or on a header bit) has ended.
  task wait_pulse_done(bit data, string what);
    int waited = 0;
    bit seen = 0;
    int data_base = 32 * env.build.fuse_blocks;
    while (!seen && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
      foreach (fuse.pulse_address[k]) if ((fuse.pulse_address[k] >= data_base) == data) seen = 1;
    end
    env.stop_on_hang(seen, what);
  endtask

  // Programming reads the array for the directory scan and the read-back
  // only, so the first read after a data pulse belongs to the read-back.
  task wait_read_back(string what);
    int reads;
    int waited = 0;
    wait_pulse_done(1'b1, what);
    reads = fuse.reads;
    while (fuse.reads == reads && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
    end
    env.stop_on_hang(fuse.reads > reads, what);
  endtask

  // Stuck-at or transition faults on fresh lines of each memory of the
  // mask, a third of its spares.
  function void insert_faults(int mask);
    for (int m = 0; m < env.build.memories; m++)
      if (mask[m]) begin
        int count = env.build.entries(m) / 3;
        if (count < 1) count = 1;
        repeat (count) begin
          if (env.rng.next() [0]) stuck_cell(m, env.rng.next() [0]);
          else srams[m].transition_at(AREA_MAIN, fresh_row(m), fresh_col(m), env.rng.next() [0]);
        end
      end
    list_faults(mask);
  endfunction

  function void chains(output bit image[16][]);
    for (int k = 0; k < env.build.memories; k++) image[k] = srams[k].shift_reg;
  endfunction

  // Reset, reload under the given profile and compare with the image.
  task reload_with(int profile, int fixed, bit want[16][], string what);
    set_profile(profile, fixed);
    fuse.latency.clear_counts();
    reload_expect(want, what);
    env.sb.note($sformatf("%s: reload of %0d cycles, %0d answers, %0d late, longest %0d", what,
                          env.last_reload, fuse.latency.draws, fuse.latency.late,
                          fuse.latency.longest));
  endtask
endclass

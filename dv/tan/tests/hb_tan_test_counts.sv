// =============================================================================
// hb_tan_test_counts.sv : requester counts shorter and longer than the answer
// =============================================================================

class hb_tan_test_counts extends hb_tan_test_base;
  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  task one(int leaf, bit pulse, int address, int count);
    int    box_address = pulse ? env.model.box_bit(leaf, address) : env.model.box_word(leaf, address);
    int    earlier = pulse ? fuse_box.pulses_on(box_address) : fuse_box.reads_of(box_address);
    bit    in_window = pulse ? env.model.program_inside(leaf, address) :
                               env.model.read_inside(leaf, address);
    int    after;
    string what = $sformatf("leaf %0d %s %0d with count %0d", leaf, pulse ? "program" : "read",
                            address, count);

    env.requesters[leaf].access(pulse, address, count);
    env.wait_quiet(what, 40);
    after = pulse ? fuse_box.pulses_on(box_address) : fuse_box.reads_of(box_address);
    void'(env.sb.check(env.requesters[leaf].answered, $sformatf("%s answered", what)));
    if (in_window)
      void'(env.sb.compare(after - earlier, 1, $sformatf("%s: box accesses", what)));
    // A count longer than the answer ends exactly when the count expires.
    if (count > env.requesters[leaf].wait_cycles && env.requesters[leaf].wait_cycles > 0)
      void'(env.sb.compare(env.requesters[leaf].held, count, $sformatf("%s: cycles held", what)));
    env.check_root(what);
  endtask

  task body();
    int counts[] = '{1, 2, 16, 31, 64, 150};
    env.preload_box(40);
    for (int leaf = 0; leaf < 4; leaf++)
      foreach (counts[k]) begin
        one(leaf, 1'b0, rng().below(env.win_size[leaf] / 32), counts[k]);
        one(leaf, 1'b1, fresh_bit(leaf), counts[k]);
        if (leaf < 3) one(leaf, 1'b1, rng().range(env.win_size[leaf], 4095), counts[k]);
      end

    // pulse width shorter than the requester's count, all leaves together
    env.set_timing(6, 12);
    repeat (4) begin
      fork
        env.requesters[0].access(1'b1, fresh_bit(0), 64);
        env.requesters[1].access(1'b1, 1100, 64);
        env.requesters[2].access(1'b1, fresh_bit(2), 64);
        env.requesters[3].access(1'b0, rng().below(128), 64);
      join
    end
    env.wait_quiet("four at once", 60);
    env.check_root("four at once");
    env.check_box_image("counts");
  endtask
endclass

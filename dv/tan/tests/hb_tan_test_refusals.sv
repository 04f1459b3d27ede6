// =============================================================================
// hb_tan_test_refusals.sv : fuse requests outside their windows
// =============================================================================

class hb_tan_test_refusals extends hb_tan_test_base;
  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  task outside(int leaf, bit pulse, int address, int count);
    int reads  = fuse_box.reads;
    int pulses = fuse_box.pulses;
    int cut    = fuse_box.cut_accesses;
    env.requesters[leaf].access(pulse, address, count);
    void'(env.sb.check(env.requesters[leaf].answered && env.requesters[leaf].data == 0,
                       $sformatf("leaf %0d refused %s %0d answered with zero", leaf,
                                 pulse ? "program" : "read", address)));
    env.wait_quiet($sformatf("leaf %0d refusal", leaf), 60);
    void'(env.sb.check(fuse_box.reads == reads && fuse_box.pulses == pulses &&
                       fuse_box.cut_accesses == cut && fuse_box.active == null,
                       $sformatf("no box access for the refusal of leaf %0d", leaf)));
    env.check_root($sformatf("after the refusal of leaf %0d", leaf));
  endtask

  task body();
    int fuse_bits = 1 << env.fuse_addr_bits;

    env.preload_box(50);
    env.root_write(TAN_REG_IRQ_ENABLE, 32'h1);

    // Leaf 3's window covers its whole address range, so it has no outside.
    for (int leaf = 0; leaf < 3; leaf++) begin
      int size = env.win_size[leaf];
      outside(leaf, 1'b0, size / 32, rng().range(1, 80));
      outside(leaf, 1'b0, rng().range(size / 32, fuse_bits / 32 - 1), rng().range(1, 80));
      outside(leaf, 1'b1, size, rng().range(1, 80));
      outside(leaf, 1'b1, rng().range(size, fuse_bits - 1), rng().range(1, 80));
      env.root_write(TAN_REG_IRQ_STATUS, 32'h1);
      env.check_root($sformatf("leaf %0d refusal cleared", leaf));
    end

    // window edges from inside
    for (int leaf = 0; leaf < 4; leaf++) begin
      int size = env.win_size[leaf];
      env.requesters[leaf].access(1'b0, size / 32 - 1, 1);
      env.requesters[leaf].access(1'b1, size - 1, 1);
      env.requesters[leaf].access(1'b0, 0, 1);
      env.requesters[leaf].access(1'b1, 0, 1);
    end
    env.wait_quiet("window edges", 60);
    env.check_root("window edges");

    // interrupt disabled, then refusals of three leaves at once
    env.root_write(TAN_REG_IRQ_ENABLE, 32'h0);
    fork
      env.requesters[0].access(1'b1, 600, 5);
      env.requesters[1].access(1'b0, 40, 90);
      env.requesters[2].access(1'b1, 3000, 1);
    join
    env.wait_quiet("three refusals", 60);
    env.check_root("three refusals");
    env.check_box_image("refusals");
  endtask
endclass

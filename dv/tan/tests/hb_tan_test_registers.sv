// =============================================================================
// hb_tan_test_registers.sv : leaf and root registers, refusals, round trip
// =============================================================================

class hb_tan_test_registers extends hb_tan_test_base;
  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] data;
    bit        error;
    longint    trip[4];
    longint    root_trip;
    int        ids[] = '{4, 5, 100, 253};
    bit [3:0]  strobes[] = '{4'h0, 4'h1, 4'h7, 4'hE};
    bit [11:0] read_only[] = '{TAN_REG_LEAVES, TAN_REG_FUSE_BITS, TAN_REG_FUSE_READS,
                               TAN_REG_FUSE_PULSES, TAN_REG_REFUSED, TAN_REG_REFUSED_ID,
                               TAN_REG_READY};
    bit [11:0] unlisted[] = '{12'h028, 12'h02C, 12'h100, 12'hFFC, 12'h002, 12'h009};

    // every leaf, accepted and refused offsets
    for (int leaf = 0; leaf < 4; leaf++) begin
      repeat (6) begin
        bit [11:0] offset = plain_offset();
        bit [ 3:0] strobe = rng().chance(50) ? 4'hF : 4'(rng().range(1, 15));
        env.write(tan_address(leaf, offset), rng().next(), strobe);
        env.read(tan_address(leaf, offset), data);
        void'(env.sb.compare(data, slaves[leaf].words[offset[11:2]],
                       $sformatf("leaf %0d register 0x%03h after write", leaf, offset)));
      end
      env.host_access(1'b0, tan_address(leaf, 12'h800 | plain_offset()), 0, 0, data, error);
      void'(env.sb.check(error, $sformatf("leaf %0d refused read", leaf)));
      env.host_access(1'b1, tan_address(leaf, 12'hFFC), rng().next(), 4'hF, data, error);
      void'(env.sb.check(error, $sformatf("leaf %0d refused write", leaf)));
    end

    // root registers from reset
    env.check_root("reset values");
    env.set_timing(9, 33);
    env.root_write(TAN_REG_IRQ_ENABLE, 32'h3);
    env.root_write(TAN_REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.check_root("after writes");

    // refused by the root
    env.host_access(1'b0, tan_address(TAN_ID_BROADCAST, 12'h000), 0, 0, data, error);
    void'(env.sb.check(error && data == 0, "broadcast read refused"));
    foreach (ids[k]) begin
      int id = ids[k];
      env.host_access(1'b0, tan_address(id, plain_offset()), 0, 0, data, error);
      void'(env.sb.check(error && data == 0, $sformatf("read of identifier %0d refused", id)));
      env.host_access(1'b1, tan_address(id, plain_offset()), rng().next(), 4'hF, data, error);
      void'(env.sb.check(error, $sformatf("write to identifier %0d refused", id)));
    end
    foreach (strobes[k]) begin
      bit [3:0] strobe = strobes[k];
      env.host_access(1'b1, tan_address(TAN_ID_ROOT, TAN_REG_FUSE_TIMING), 32'h0020_0010, strobe,
                      data, error);
      void'(env.sb.check(error, $sformatf("FUSE_TIMING write with strobes %h refused", strobe)));
      env.host_access(1'b1, tan_address(TAN_ID_ROOT, TAN_REG_IRQ_ENABLE), 32'h0, strobe, data,
                      error);
    end
    foreach (read_only[k]) begin
      bit [11:0] offset = read_only[k];
      env.host_access(1'b1, tan_address(TAN_ID_ROOT, offset), 32'hFFFF_FFFF, 4'hF, data, error);
      void'(env.sb.check(error, $sformatf("write to read-only root 0x%03h refused", offset)));
    end
    foreach (unlisted[k]) begin
      bit [11:0] offset = unlisted[k];
      env.host_access(1'b0, tan_address(TAN_ID_ROOT, offset), 0, 0, data, error);
      void'(env.sb.check(error && data == 0, $sformatf("read of root 0x%03h refused", offset)));
      env.host_access(1'b1, tan_address(TAN_ID_ROOT, offset), 32'h3, 4'hF, data, error);
      void'(env.sb.check(error, $sformatf("write to root 0x%03h refused", offset)));
    end
    env.check_root("after refused writes");

    // FUSE_TIMING fields outside their range
    env.set_timing(0, 0);
    env.check_root("FUSE_TIMING zero");
    env.set_timing(31, 65535);
    env.check_root("FUSE_TIMING above range");
    env.set_timing(6, 12);

    // sidebands
    repeat (6) begin
      for (int leaf = 0; leaf < 4; leaf++) env.set_levels(leaf, rng().chance(30), rng().chance(80));
      env.cycles(20);
      env.check_root("sidebands");
    end
    for (int leaf = 0; leaf < 4; leaf++) env.set_levels(leaf, 1'b0, 1'b1);
    env.root_write(TAN_REG_IRQ_ENABLE, 32'h0);

    // round trip on the idle network
    for (int leaf = 0; leaf < 4; leaf++) begin
      env.cycles(30);
      env.read(tan_address(leaf, plain_offset()), data);
      trip[leaf] = env.host.round_trip();
      env.sb.measure($sformatf("round_trip_cycles_leaf%0d", leaf), trip[leaf]);
    end
    env.cycles(30);
    env.read(tan_address(TAN_ID_ROOT, TAN_REG_LEAVES), data);
    root_trip = env.host.round_trip();
    env.sb.measure("round_trip_cycles_root", root_trip);
    env.sb.measure("round_trip_cycles", trip[0] > trip[1] ? trip[0] : trip[1]);
    void'(env.sb.check(trip[0] <= 64 && trip[1] <= 64, $sformatf(
        "round trip of leaves 0 and 1 (%0d, %0d cycles) within 64", trip[0], trip[1])));
  endtask
endclass

// =============================================================================
// hb_tan_test_irq_level.sv : irq pin held steady under host traffic
// =============================================================================

class hb_tan_test_irq_level extends hb_tan_test_base;
  bit [11:0] root_offsets[] = '{TAN_REG_LEAVES, TAN_REG_FUSE_BITS, TAN_REG_FUSE_TIMING,
                                TAN_REG_FUSE_READS, TAN_REG_FUSE_PULSES, TAN_REG_REFUSED,
                                TAN_REG_REFUSED_ID, TAN_REG_IRQ_STATUS, TAN_REG_IRQ_ENABLE,
                                TAN_REG_READY};
  bit        expected;
  bit        watching;
  int        samples;

  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  // The pin is compared in every cycle of a phase, so a change that lasts a
  // single cycle is seen.
  task watch();
    forever begin
      @(negedge env.vhost.clk);
      if (watching) begin
        samples++;
        if (env.vhost.irq !== expected)
          void'(env.sb.check(0, $sformatf("irq %b at cycle %0d, expected %b", env.vhost.irq,
                                          env.now(), expected)));
      end
    end
  endtask

  function bit [11:0] any_offset();
    return rng().chance(60) ? root_offsets[rng().below(root_offsets.size())] : plain_offset();
  endfunction

  // Host accesses that leave IRQ_STATUS and IRQ_ENABLE as they are
  task quiet_access();
    bit [31:0] data;
    bit        error;
    bit [31:0] value = rng().next();
    int        choice = rng().below(100);
    if (choice < 30)
      env.host_access(rng().chance(50), tan_address(rng().below(4), any_offset()), value,
                      4'(rng().range(1, 15)), data, error);
    else if (choice < 40)
      env.host_access(1'b1, tan_address(TAN_ID_BROADCAST, any_offset()), value, 4'hF, data, error);
    else if (choice < 50)
      env.host_access(rng().chance(50), tan_address(rng().range(4, 254), any_offset()), value,
                      4'hF, data, error);
    else if (choice < 70)
      env.host_access(1'b0, tan_address(TAN_ID_ROOT, any_offset()), value, 4'h0, data, error, 0,
                      1'b0);
    else if (choice < 80)
      // refused for its strobes, so without effect
      env.host_access(1'b1, tan_address(TAN_ID_ROOT, rng().chance(50) ? TAN_REG_IRQ_ENABLE :
                                                     TAN_REG_IRQ_STATUS), value | 32'h3,
                      4'(rng().range(0, 14)), data, error);
    else if (choice < 90)
      // a W1C write with the REFUSED bit clear changes nothing
      env.host_access(1'b1, tan_address(TAN_ID_ROOT, TAN_REG_IRQ_STATUS),
                      value & ~(32'h1 << TAN_IRQ_REFUSED), 4'hF, data, error);
    else
      env.host_access(1'b1, tan_address(TAN_ID_ROOT, rng().chance(50) ? TAN_REG_LEAVES :
                                                     TAN_REG_READY), value, 4'hF, data, error);
  endtask

  // REFUSED status from one fuse read outside leaf 0's window
  task set_refused(bit refused);
    bit [31:0] status;
    if (refused) begin
      env.requesters[0].access(1'b0, env.win_size[0] / 32 + rng().below(8), 1);
      env.wait_quiet("refusal", 60);
    end else begin
      env.root_write(TAN_REG_IRQ_STATUS, 32'h1 << TAN_IRQ_REFUSED);
    end
  endtask

  task body();
    int watched = 0;
    bit seen[2];
    fork
      watch();
    join_none

    // every mix of leaf irq, REFUSED status and enables
    for (int phase = 0; phase < 16; phase++) begin
      bit leaf_irq = phase[0];
      bit refused  = phase[1];
      for (int leaf = 0; leaf < 4; leaf++)
        env.set_levels(leaf, leaf_irq && leaf == rng().below(4), rng().chance(80));
      if (leaf_irq && !env.model.any_leaf_irq()) env.set_levels(rng().below(4), 1'b1, 1'b1);
      set_refused(refused);
      env.root_write(TAN_REG_IRQ_ENABLE, 32'(phase[3:2]));
      env.cycles(40);
      if (!env.model.irq_known()) continue;

      expected = env.model.expected_irq();
      seen[expected] = 1'b1;
      watched++;
      #1 watching = 1'b1;
      repeat (30) quiet_access();
      env.cycles(4);
      watching = 1'b0;
      env.check_root($sformatf("phase %0d", phase));
    end

    void'(env.sb.check(watched >= 12, $sformatf("%0d of 16 phases watched", watched)));
    void'(env.sb.check(seen[0] && seen[1], "irq watched both low and high"));
    env.sb.note($sformatf("%0d phases, %0d cycles of the irq pin compared", watched, samples));
  endtask
endclass

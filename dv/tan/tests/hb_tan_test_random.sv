// =============================================================================
// hb_tan_test_random.sv : random fuse and register traffic with resets
// =============================================================================

class hb_tan_test_random extends hb_tan_test_base;
  int  phases        = 4;
  int  accesses      = 100;  // per leaf and phase
  int  reset_percent = 6;
  bit  done[4];

  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  function int random_count();
    return rng().chance(50) ? rng().range(1, 4) : rng().range(5, 150);
  endfunction

  task leaf_traffic(int leaf);
    for (int k = 0; k < accesses; k++) begin
      bit pulse;
      int address;
      repeat (rng().chance(60) ? 0 : rng().range(1, 6)) env.next_cycle();
      env.random_request(leaf, 85, pulse, address);
      env.requesters[leaf].access(pulse, address, random_count());
    end
    done[leaf] = 1'b1;
  endtask

  function bit traffic_done();
    foreach (done[leaf]) if (!done[leaf]) return 0;
    return 1;
  endfunction

  // a request in the first cycle after a reset from every idle requester
  task first_requests();
    for (int leaf = 0; leaf < 4; leaf++) begin
      automatic int index = leaf;
      if (!done[index] && env.requesters[index].claim()) begin
        bit pulse;
        int address;
        env.random_request(index, 85, pulse, address);
        fork
          env.requesters[index].run(pulse, address, random_count());
        join_none
      end
    end
  endtask

  task random_host(bit now = 0);
    bit [31:0] data;
    bit        error;
    int        choice = rng().below(100);
    if (choice < 35)
      env.host_access(rng().chance(50), tan_address(rng().below(4), plain_offset()), rng().next(),
                      rng().chance(80) ? 4'hF : 4'(rng().below(16)), data, error, now);
    else if (choice < 45)
      env.host_access(1'b1, tan_address(TAN_ID_BROADCAST, plain_offset()), rng().next(), 4'hF,
                      data, error, now);
    else if (choice < 55)
      env.host_access(rng().chance(50), tan_address(rng().range(4, 254), plain_offset()),
                      rng().next(), 4'hF, data, error, now);
    else if (choice < 65)
      env.host_access(1'b1, tan_address(TAN_ID_ROOT, TAN_REG_FUSE_TIMING),
                      {16'(rng().range(12, 40)), 11'd0, 5'(rng().range(6, 16))}, 4'hF, data,
                      error, now);
    else if (choice < 72)
      env.host_access(1'b1, tan_address(TAN_ID_ROOT, TAN_REG_IRQ_ENABLE), 32'(rng().below(4)),
                      4'hF, data, error, now);
    else if (choice < 80)
      env.host_access(1'b1, tan_address(TAN_ID_ROOT, TAN_REG_IRQ_STATUS), 32'h1, 4'hF, data,
                      error, now);
    else begin
      bit [11:0] offset = 12'(rng().below(11) * 4);
      bit        stable = offset inside {TAN_REG_LEAVES, TAN_REG_FUSE_BITS, TAN_REG_FUSE_TIMING,
                                         TAN_REG_IRQ_ENABLE} ||
                          (offset == TAN_REG_READY && env.sidebands_settled(env.now()) && !now);
      env.host_access(1'b0, tan_address(TAN_ID_ROOT, offset), 0, 0, data, error, now, stable);
    end
  endtask

  task control();
    bit [31:0] data;
    bit        error;
    while (!traffic_done()) begin
      int choice = rng().below(100);
      if (choice < reset_percent) begin
        // network reset at a random point of a host access
        int delay = rng().range(0, 40);
        fork
          random_host();
          begin
            env.next_cycle();
            repeat (delay) env.next_cycle();
            env.network_reset(rng().range(1, 6));
            first_requests();
          end
        join
        env.cycles(rng().range(0, 2));
        #1;
      end else if (choice < reset_percent + 3) begin
        // network reset on an idle host port, host access in the first cycle after
        env.next_cycle();
        env.network_reset(rng().range(1, 6));
        first_requests();
        random_host(1);
      end else if (choice < reset_percent + 12) begin
        int leaf = rng().below(4);
        env.next_cycle();
        env.ctrl_reset(leaf, rng().range(1, 40));
        if (!done[leaf] && env.requesters[leaf].claim()) begin
          bit pulse;
          int address;
          env.random_request(leaf, 85, pulse, address);
          fork
            env.requesters[leaf].run(pulse, address, random_count());
          join_none
        end
        env.host_access(1'b0, tan_address(leaf, plain_offset()), 0, 0, data, error, 1);
      end else if (choice < 70) begin
        random_host();
      end else begin
        env.cycles(rng().range(1, 30));
      end
    end
  endtask

  task body();
    env.preload_box(30);
    for (int phase = 0; phase < phases; phase++) begin
      foreach (done[leaf]) done[leaf] = 1'b0;
      fork
        leaf_traffic(0);
        leaf_traffic(1);
        leaf_traffic(2);
        leaf_traffic(3);
        control();
      join
      env.wait_quiet($sformatf("phase %0d", phase));
      env.check_root($sformatf("phase %0d", phase));
      env.check_box_image($sformatf("phase %0d", phase));
      env.sb.note($sformatf("phase %0d: %0d box reads, %0d pulses, %0d cut, %0d resets", phase,
                            fuse_box.reads, fuse_box.pulses, fuse_box.cut_accesses,
                            env.reset_first.size()));
    end
  endtask
endclass

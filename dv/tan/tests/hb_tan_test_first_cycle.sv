// =============================================================================
// hb_tan_test_first_cycle.sv : accesses in the first cycle after each reset
// =============================================================================

class hb_tan_test_first_cycle extends hb_tan_test_base;
  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  // later: cycles the request may wait for the requester to become free
  task request_now(int leaf, bit must, int later = 0);
    bit pulse;
    int address;
    bit claimed = env.requesters[leaf].claim();
    while (!claimed && later-- > 0) begin
      env.next_cycle();
      claimed = env.requesters[leaf].claim();
    end
    if (must) void'(env.sb.check(claimed, $sformatf("leaf %0d requests at once", leaf)));
    if (!claimed) return;
    env.random_request(leaf, 80, pulse, address);
    fork
      env.requesters[leaf].run(pulse, address, rng().range(1, 20));
    join_none
  endtask

  task body();
    bit [31:0] data;
    bit        error;

    env.preload_box(30);
    repeat (10) begin
      // network reset on an idle network
      env.next_cycle();
      env.network_reset(rng().range(1, 5));
      for (int leaf = 0; leaf < 4; leaf++) request_now(leaf, 1);
      env.host_access(rng().chance(50), tan_address(rng().below(4), plain_offset()), rng().next(),
                      4'hF, data, error, 1);
      void'(env.sb.compare(error, 0, "host access in the first cycle after a network reset"));
      env.wait_quiet("network reset", 60);

      // network reset with every leaf holding a request
      for (int leaf = 0; leaf < 4; leaf++) request_now(leaf, 1);
      env.cycles(rng().range(1, 60));
      #1 env.network_reset(rng().range(1, 5));
      env.host_access(1'b0, tan_address(TAN_ID_ROOT, TAN_REG_FUSE_READS), 0, 0, data, error, 1,
                      1'b0);
      void'(env.sb.compare(error, 0, "root read in the first cycle after a network reset"));
      env.wait_quiet("reset with requests held", 60);

      // controller reset with a request in flight, new request at once
      for (int leaf = 0; leaf < 4; leaf++) begin
        request_now(leaf, 1);
        env.cycles(rng().range(1, 30));
        #1 env.ctrl_reset(leaf, rng().range(2, 6));
        if (env.one_cycle_resets) begin
          // A request dropped in a one-cycle reset is low in the first cycle
          // after it, so the next one rises a cycle later.
          automatic int index = leaf;
          fork
            request_now(index, 1, 1);
          join_none
        end else begin
          request_now(leaf, 1);
        end
        env.host_access(1'b0, tan_address(leaf, plain_offset()), 0, 0, data, error, 1);
        void'(env.sb.compare(error, 0, "host access in the first cycle after a controller reset"));
        env.wait_quiet($sformatf("controller %0d reset", leaf), 60);
      end
      env.check_root("first cycle");
    end
    env.check_box_image("first cycle");
  endtask
endclass

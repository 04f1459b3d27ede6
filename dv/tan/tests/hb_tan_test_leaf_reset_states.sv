// =============================================================================
// hb_tan_test_leaf_reset_states.sv : both resets in every leaf state
// =============================================================================

class hb_tan_test_leaf_reset_states extends hb_tan_test_base;
  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  // The one-cycle runs also raise a request from every idle leaf in the
  // first cycle after the reset.
  task apply_reset(int leaf, bit network);
    if (network) env.network_reset(rng().range(1, 3));
    else env.ctrl_reset(leaf, rng().range(1, 3));
    if (env.one_cycle_resets) request_all();
  endtask

  // Reset edges start at delay cycles after the setup edge of a unicast
  // access, so the sweep meets the leaf's transfer.
  task register_reset(int leaf, bit network, int delay);
    bit [31:0] data;
    bit        error;
    string     what = $sformatf("%s reset %0d cycles into an access of leaf %0d",
                                network ? "network" : "controller", delay, leaf);
    env.next_cycle();
    fork
      env.host_access(rng().chance(50), tan_address(leaf, plain_offset()), rng().next(), 4'hF,
                      data, error);
      begin
        repeat (delay + 1) env.next_cycle();
        apply_reset(leaf, network);
      end
    join
    env.cycles(20);

    // first cycle after the reset
    #1 env.host_access(1'b0, tan_address(leaf, plain_offset()), 0, 0, data, error, 1);
    void'(env.sb.compare(error, 0, $sformatf("%s: next read", what)));
  endtask

  // A fuse access of the leaf, reset while it waits for its response or
  // while the response is presented.
  task fuse_reset(int leaf, bit network, bit presented);
    bit pulse;
    int address;
    env.random_request(leaf, 100, pulse, address);
    env.requesters[leaf].claim_wait();
    fork
      env.requesters[leaf].run(pulse, address, presented ? 80 : rng().range(1, 4));
      begin
        int limit = 2000;
        if (presented)
          while (env.vleaf[leaf].fuse_wait !== 1'b0 && limit-- > 0) env.next_cycle();
        repeat (rng().range(1, presented ? 6 : 10)) env.next_cycle();
        void'(env.sb.check(!presented || env.vleaf[leaf].fuse_wait === 1'b0,
                           $sformatf("leaf %0d presents its response", leaf)));
        apply_reset(leaf, network);
      end
    join
    env.wait_quiet($sformatf("%s reset of leaf %0d %s", network ? "network" : "controller", leaf,
                             presented ? "presenting" : "in flight"), 100);
  endtask

  task body();
    bit [31:0] data;
    bit        error;
    int        span[4];

    env.preload_box(30);
    for (int leaf = 0; leaf < 4; leaf++) begin
      env.host_access(1'b0, tan_address(leaf, plain_offset()), 0, 0, data, error);
      span[leaf] = int'(env.host.round_trip());
    end

    for (int network = 0; network < 2; network++)
      for (int leaf = 0; leaf < 4; leaf++) begin
        for (int delay = 0; delay <= span[leaf] + 2; delay++)
          register_reset(leaf, network, delay);
        repeat (4) fuse_reset(leaf, network, 1'b0);
        repeat (4) fuse_reset(leaf, network, 1'b1);
      end
    env.check_root("after the resets");
    env.check_box_image("after the resets");
  endtask
endclass

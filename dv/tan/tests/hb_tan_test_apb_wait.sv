// =============================================================================
// hb_tan_test_apb_wait.sv : controller wait states, with resets among them
// =============================================================================

class hb_tan_test_apb_wait extends hb_tan_test_leaf_reset_states;
  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] data;
    bit        error;
    int        span[4];

    for (int leaf = 0; leaf < 4; leaf++) slaves[leaf].wait_percent = 60;

    // unicast and broadcast accesses
    repeat (80) begin
      if (rng().chance(75))
        env.host_access(rng().chance(50), tan_address(rng().below(4), plain_offset()),
                        rng().next(), 4'hF, data, error);
      else
        env.host_access(1'b1, tan_address(TAN_ID_BROADCAST, plain_offset()), rng().next(), 4'hF,
                        data, error);
      void'(env.sb.compare(error, 0, "access with wait states: PSLVERR"));
    end

    // Both resets swept over an access. The wait states stretch the access
    // phase, so the sweep runs a few cycles past the idle span.
    for (int leaf = 0; leaf < 4; leaf++) begin
      env.host_access(1'b0, tan_address(leaf, plain_offset()), 0, 0, data, error);
      span[leaf] = int'(env.host.round_trip());
    end
    for (int network = 0; network < 2; network++)
      for (int leaf = 0; leaf < 4; leaf++)
        for (int delay = 0; delay <= span[leaf] + 6; delay++) register_reset(leaf, network, delay);

    for (int leaf = 0; leaf < 4; leaf++) slaves[leaf].wait_percent = 0;
    env.check_root("after the wait states");
  endtask
endclass

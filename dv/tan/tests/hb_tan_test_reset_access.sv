// =============================================================================
// hb_tan_test_reset_access.sv : network reset at every cycle of an access
// =============================================================================

class hb_tan_test_reset_access extends hb_tan_test_base;
  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  // Reset edges start at delay cycles after the setup edge.
  task reset_during(bit write, bit [19:0] address, int delay, int length);
    bit [31:0] data;
    bit        error;
    int        marks[4];
    bit        held;
    string     what = $sformatf("%s 0x%05h, reset %0d cycles after setup", write ? "write" : "read",
                                address, delay);

    env.next_cycle();
    fork
      env.host_access(write, address, rng().next(), 4'hF, data, error);
      begin
        repeat (delay + 1) env.next_cycle();
        env.network_reset(length);
        if (env.one_cycle_resets) request_all();
      end
    join
    held = env.net_reset_between(env.host.setup_cycle, env.host.ready_cycle - 1);
    if (held) begin
      longint last = env.reset_last[env.reset_last.size()-1];
      void'(env.sb.check(error, $sformatf("%s: PSLVERR", what)));
      void'(env.sb.compare(env.host.ready_cycle, last + 2, $sformatf(
          "%s: PREADY edge, reset ended at %0d", what, last)));
    end

    // nothing is resent
    for (int leaf = 0; leaf < 4; leaf++) marks[leaf] = slaves[leaf].log.size();
    env.cycles(80);
    for (int leaf = 0; leaf < 4; leaf++)
      void'(env.sb.compare(slaves[leaf].transfers_since(marks[leaf]), 0,
                           $sformatf("%s: transfers at leaf %0d after the reset", what, leaf)));

    // the network works again
    #1 env.host_access(1'b0, tan_address(rng().below(4), plain_offset()), 0, 0, data, error, 1);
    void'(env.sb.compare(error, 0, $sformatf("%s: next read", what)));
    if (env.one_cycle_resets) env.wait_quiet(what, 60);
  endtask

  task body();
    bit [31:0] data;
    bit        error;
    int        span[3];
    bit [19:0] address[3];
    bit        write[3] = '{1'b1, 1'b0, 1'b1};

    address[0] = tan_address(0, 12'h040);
    address[1] = tan_address(1, 12'h044);
    address[2] = tan_address(TAN_ID_BROADCAST, 12'h048);

    // length of each access on the idle network
    for (int kind = 0; kind < 3; kind++) begin
      env.host_access(write[kind], address[kind], rng().next(), 4'hF, data, error);
      span[kind] = int'(env.host.round_trip());
      env.sb.note($sformatf("access %0d takes %0d cycles", kind, span[kind]));
    end

    for (int kind = 0; kind < 3; kind++)
      for (int delay = 0; delay <= span[kind] + 2; delay++)
        reset_during(write[kind], address[kind], delay, 1 + rng().below(3));

    // host access in the first cycle after a reset on an idle port
    repeat (8) begin
      env.next_cycle();
      env.network_reset(rng().range(1, 4));
      if (env.one_cycle_resets) request_all();
      env.host_access(rng().chance(50), tan_address(rng().below(4), plain_offset()), rng().next(),
                      4'hF, data, error, 1);
      void'(env.sb.compare(error, 0, "access in the first cycle after reset"));
    end
    if (env.one_cycle_resets) env.wait_quiet("idle port resets", 60);
    env.check_root("after the resets");
  endtask
endclass

// =============================================================================
// hb_tan_test_ctrl_reset_held.sv : register accesses to controllers in reset
// =============================================================================

class hb_tan_test_ctrl_reset_held extends hb_tan_test_base;
  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  // unicast to a leaf whose controller is held in reset
  task refused_while_held(int leaf);
    bit [31:0] data;
    bit        error;
    bit        write = rng().chance(50);
    int        mark = slaves[leaf].log.size();
    string     what = $sformatf("%s of leaf %0d in controller reset", write ? "write" : "read",
                                leaf);
    env.host_access(write, tan_address(leaf, plain_offset()), rng().next(), 4'hF, data, error);
    void'(env.sb.compare(error, 1, $sformatf("%s: PSLVERR", what)));
    if (!write) void'(env.sb.compare(data, 0, $sformatf("%s: PRDATA", what)));
    void'(env.sb.compare(slaves[leaf].transfers_since(mark), 0,
                         $sformatf("%s: transfers", what)));
  endtask

  task served(int leaf, string what);
    bit [31:0] data;
    bit        error;
    env.host_access(rng().chance(50), tan_address(leaf, plain_offset()), rng().next(), 4'hF, data,
                    error);
    void'(env.sb.compare(error, 0, $sformatf("%s: leaf %0d PSLVERR", what, leaf)));
  endtask

  // The controller reset is released delay cycles after the setup edge of
  // an access. Whether the leaf performed it or refused it, host_access
  // checks the answer against the slave's log.
  task release_during(int leaf, bit broadcast, int delay);
    bit [31:0] data;
    bit        error;
    bit        write = broadcast || rng().chance(50);
    env.next_cycle();
    env.ctrl_reset_begin(leaf);
    env.next_cycle();
    fork
      env.host_access(write, tan_address(broadcast ? TAN_ID_BROADCAST : leaf, plain_offset()),
                      rng().next(), 4'hF, data, error);
      begin
        repeat (delay + 1) env.next_cycle();
        env.ctrl_reset_end(leaf);
      end
    join
    env.cycles(2);
    #1 served(leaf, $sformatf("after a reset released %0d cycles into the access", delay));
  endtask

  task body();
    bit [31:0] data;
    bit        error;
    int        span;

    // each controller held in reset while the others are served
    for (int leaf = 0; leaf < 4; leaf++) begin
      env.next_cycle();
      env.ctrl_reset_begin(leaf);
      env.cycles(rng().range(1, 8));
      repeat (4) begin
        refused_while_held(leaf);
        served((leaf + rng().range(1, 3)) % 4, $sformatf("leaf %0d in reset", leaf));
      end
      env.host_access(1'b1, tan_address(TAN_ID_BROADCAST, plain_offset()), rng().next(), 4'hF,
                      data, error);
      void'(env.sb.compare(error, 1, $sformatf("broadcast with leaf %0d in reset", leaf)));
      env.next_cycle();
      env.ctrl_reset_end(leaf);
      env.host_access(1'b0, tan_address(leaf, plain_offset()), 0, 0, data, error, 1);
      void'(env.sb.compare(error, 0, $sformatf("read of leaf %0d after its reset", leaf)));
    end

    // reset released at every cycle of a unicast and of a broadcast
    env.host_access(1'b1, tan_address(TAN_ID_BROADCAST, plain_offset()), rng().next(), 4'hF, data,
                    error);
    span = int'(env.host.round_trip());
    for (int leaf = 0; leaf < 4; leaf++)
      for (int delay = 0; delay <= span + 2; delay++) begin
        release_during(leaf, 1'b0, delay);
        release_during(leaf, 1'b1, delay);
      end

    env.check_root("after the controller resets");
  endtask
endclass

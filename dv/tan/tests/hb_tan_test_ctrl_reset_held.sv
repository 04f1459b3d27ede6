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

  // A controller reset of exactly one cycle, sampled delay edges after the
  // setup edge of a read, a write or a broadcast write (kind 0 to 2), and a
  // fuse request from every idle leaf in the first cycle after it.
  // setup_offset is the edge of the leaf's setup phase S after the host's on
  // the idle network, and the REG_REQ's last flit is captured at S - 2. A
  // reset sampled at S - 2 or earlier leaves the REG_REQ arriving after it,
  // so it is performed, possibly later. At S - 1 and S it arrives in the
  // reset and is refused without a transfer, at S + 1 it cuts the transfer,
  // and from S + 2 on it comes after the transfer.
  task pulse_during(int leaf, int kind, int delay, longint setup_offset);
    bit [31:0] data;
    bit        error;
    int        mark = slaves[leaf].log.size();
    int        seen;
    bit        completed;
    longint    reset_edge;
    longint    leaf_setup;
    string     what = $sformatf("%s, leaf %0d reset for one cycle %0d cycles after setup",
                                kind == 0 ? "read" : kind == 1 ? "write" : "broadcast", leaf,
                                delay);

    env.next_cycle();
    fork
      env.host_access(kind != 0, tan_address(kind == 2 ? TAN_ID_BROADCAST : leaf, plain_offset()),
                      rng().next(), 4'hF, data, error);
      begin
        repeat (delay + 1) env.next_cycle();
        env.ctrl_reset(leaf, 1);
        reset_edge = env.now();
        request_all();
      end
    join

    leaf_setup = env.host.setup_cycle + setup_offset;
    seen       = slaves[leaf].transfers_since(mark);
    completed  = seen > 0 && slaves[leaf].log[mark].completed;
    what       = $sformatf("%s (reset at S%0d)", what, reset_edge - leaf_setup);
    if (reset_edge <= leaf_setup - 2 || reset_edge >= leaf_setup + 2) begin
      void'(env.sb.compare(seen, 1, $sformatf("%s: transfers at the leaf", what)));
      void'(env.sb.check(completed, $sformatf("%s: transfer completed", what)));
      void'(env.sb.compare(error, 0, $sformatf("%s: PSLVERR", what)));
    end else if (reset_edge <= leaf_setup) begin
      void'(env.sb.compare(seen, 0, $sformatf("%s: transfers at the leaf", what)));
      void'(env.sb.compare(error, 1, $sformatf("%s: PSLVERR", what)));
    end else begin
      void'(env.sb.compare(seen, 1, $sformatf("%s: transfers at the leaf", what)));
      void'(env.sb.check(!completed, $sformatf("%s: transfer cut", what)));
      void'(env.sb.compare(error, 1, $sformatf("%s: PSLVERR", what)));
    end
    if ($test$plusargs("TAN_PULSE_TRACE"))
      env.sb.note($sformatf("%s: %0d transfers%s, PSLVERR %0d", what, seen, seen == 0 ? "" :
                            $sformatf(" from S%0d", slaves[leaf].log[mark].setup_cycle -
                                      leaf_setup), error));
    env.wait_quiet(what, 40);
    served(leaf, $sformatf("after a one-cycle reset %0d cycles into the access", delay));
  endtask

  // setup edge of the leaf's transfer after the host's, on the idle network
  task measure_offset(int leaf, int kind, output longint offset);
    bit [31:0] data;
    bit        error;
    int        mark = slaves[leaf].log.size();
    env.host_access(kind != 0, tan_address(kind == 2 ? TAN_ID_BROADCAST : leaf, plain_offset()),
                    rng().next(), 4'hF, data, error);
    offset = slaves[leaf].log[mark].setup_cycle - env.host.setup_cycle;
  endtask

  task one_cycle_body();
    longint    offset[3];
    longint    span;
    bit [31:0] data;
    bit        error;

    env.host_access(1'b1, tan_address(TAN_ID_BROADCAST, plain_offset()), rng().next(), 4'hF, data,
                    error);
    span = env.host.round_trip();
    for (int leaf = 0; leaf < 4; leaf++) begin
      for (int kind = 0; kind < 3; kind++) measure_offset(leaf, kind, offset[kind]);
      env.sb.note($sformatf("leaf %0d setup %0d, %0d and %0d edges after the host's", leaf,
                            offset[0], offset[1], offset[2]));
      for (int delay = 0; delay <= span + 2; delay++)
        for (int kind = 0; kind < 3; kind++) pulse_during(leaf, kind, delay, offset[kind]);
    end
    env.check_root("after the one-cycle controller resets");
  endtask

  task body();
    bit [31:0] data;
    bit        error;
    int        span;

    if (env.one_cycle_resets) begin
      one_cycle_body();
      return;
    end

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

// =============================================================================
// hb_tan_test_base.sv : common steps of the stress tests
// =============================================================================

virtual class hb_tan_test_base;
  hb_tan_stress_env env;

  function new(hb_tan_stress_env env);
    this.env = env;
  endfunction

  pure virtual task body();

  function hb_tan_rng rng();
    return env.rng;
  endfunction

  // a word offset the stand-in register file accepts
  function bit [11:0] plain_offset();
    return 12'(env.rng.below(512) * 4);
  endfunction

  // a bit of a leaf's window that the box has not programmed yet
  function int fresh_bit(int leaf);
    for (int tries = 0; tries < 1000; tries++) begin
      int address = env.rng.below(env.win_size[leaf]);
      if (!env.model.fuse[env.model.box_bit(leaf, address)]) return address;
    end
    return env.rng.below(env.win_size[leaf]);
  endfunction

  // A random request from every idle requester, raised now, which after a
  // reset is its first cycle.
  task request_all(int inside_percent = 85);
    for (int leaf = 0; leaf < 4; leaf++) begin
      automatic int index = leaf;
      bit           pulse;
      int           address;
      int           count;
      if (!env.requesters[index].claim()) continue;
      env.random_request(index, inside_percent, pulse, address);
      count = rng().chance(50) ? rng().range(1, 4) : rng().range(5, 40);
      fork
        env.requesters[index].run(pulse, address, count);
      join_none
    end
  endtask

  // idle single read of a leaf. Returns the cycles from the request to the
  // box access start and to the sample.
  task idle_read(int leaf, int word, int count, output longint to_start, output int held);
    hb_tan_ref_request request;
    env.requesters[leaf].access(1'b0, word, count);
    held     = env.requesters[leaf].held;
    request  = env.model.answered[env.model.answered.size()-1];
    to_start = request.start_cycle - request.request_cycle;
    void'(env.sb.check(env.requesters[leaf].answered && request.leaf == leaf,
                       $sformatf("idle read of leaf %0d answered", leaf)));
  endtask
endclass

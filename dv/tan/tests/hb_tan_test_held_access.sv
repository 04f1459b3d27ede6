// =============================================================================
// hb_tan_test_held_access.sv : root and refused accesses held across reset
// =============================================================================

class hb_tan_test_held_access extends hb_tan_test_reset_access;
  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  // The root access is a read, because a root write met by the reset would
  // leave the register on either side of it.
  task body();
    bit [31:0] data;
    bit        error;
    bit [19:0] address[4];
    bit        write[4] = '{1'b0, 1'b0, 1'b1, 1'b0};

    address[0] = tan_address(TAN_ID_ROOT, TAN_REG_LEAVES);
    address[1] = tan_address(7, 12'h010);
    address[2] = tan_address(100, 12'h020);
    address[3] = tan_address(TAN_ID_BROADCAST, 12'h030);

    for (int kind = 0; kind < 4; kind++) begin
      int span;
      env.host_access(write[kind], address[kind], rng().next(), 4'hF, data, error);
      span = int'(env.host.round_trip());
      for (int delay = 0; delay <= span + 2; delay++)
        reset_during(write[kind], address[kind], delay, 1 + rng().below(3));
    end
    env.check_root("after the resets");
  endtask
endclass

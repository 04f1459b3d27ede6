// =============================================================================
// hb_tan_test_reset_program.sv : network reset during programming
// =============================================================================

class hb_tan_test_reset_program extends hb_tan_test_base;
  bit running[4];

  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  task programmer(int leaf, int count);
    repeat (count) env.requesters[leaf].access(1'b1, fresh_bit(leaf), rng().chance(50) ? 1 : 60);
    running[leaf] = 1'b0;
  endtask

  function bit any_running();
    foreach (running[leaf]) if (running[leaf]) return 1;
    return 0;
  endfunction

  task body();
    bit [31:0] data;
    bit        error;
    int        cuts = 0;

    for (int round = 0; round < 8; round++) begin
      int after = rng().range(1, 35);
      env.set_timing(6, 40);
      foreach (running[leaf]) running[leaf] = 1'b1;
      fork
        programmer(0, 5);
        programmer(1, 5);
        programmer(2, 5);
        programmer(3, 5);
        begin
          // reset a running pulse after some of its cycles
          while (any_running() && !(fuse_box.active != null && fuse_box.active.pulse &&
                                    env.now() - fuse_box.active.start_cycle >= after))
            env.next_cycle();
          if (any_running()) begin
            cuts++;
            env.network_reset(rng().range(1, 4));
            env.host_access(1'b0, tan_address(TAN_ID_ROOT, TAN_REG_FUSE_TIMING), 0, 0, data,
                            error, 1);
            void'(env.sb.compare(data, {16'(env.pulse_cycles_reset), 11'd0,
                                        5'(env.read_cycles_reset)},
                                 "FUSE_TIMING after the network reset"));
          end
        end
      join
      env.wait_quiet($sformatf("round %0d", round), 60);
      env.check_root($sformatf("round %0d", round));
      env.check_box_image($sformatf("round %0d", round));
    end
    void'(env.sb.check(cuts >= 6, $sformatf("%0d of 8 rounds reset a pulse", cuts)));
    env.sb.note($sformatf("%0d pulses cut by a reset", fuse_box.cut_accesses));
  endtask
endclass

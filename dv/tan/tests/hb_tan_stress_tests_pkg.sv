// =============================================================================
// hb_tan_stress_tests_pkg.sv : stress tests and the test selector
// =============================================================================

/* verilator lint_off VARHIDDEN */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package hb_tan_stress_tests_pkg;
  import hb_tan_ref_pkg::*;
  import hb_tan_tb_pkg::*;
  import hb_tan_stress_pkg::*;

  `include "hb_tan_test_base.sv"
  `include "hb_tan_test_registers.sv"
  `include "hb_tan_test_broadcast.sv"
  `include "hb_tan_test_refusals.sv"
  `include "hb_tan_test_random.sv"
  `include "hb_tan_test_counts.sv"
  `include "hb_tan_test_reset_access.sv"
  `include "hb_tan_test_reset_program.sv"
  `include "hb_tan_test_fuse_wait.sv"
  `include "hb_tan_test_fuse_latency.sv"
  `include "hb_tan_test_first_cycle.sv"
  `include "hb_tan_test_model_base.sv"
  `include "hb_tan_test_model_raise_during_discard.sv"
  `include "hb_tan_test_model_stale_response.sv"
  `include "hb_tan_test_model_long_count.sv"
  `include "hb_tan_test_model_held_across_reset.sv"
  `include "hb_tan_test_model_worst_wait.sv"
  `include "hb_tan_test_irq_level.sv"
  `include "hb_tan_test_ctrl_reset_held.sv"

  // A run named test_one_cycle is the test with every reset one cycle long.
  localparam string ONE_CYCLE = "_one_cycle";
  localparam int    ONE_CYCLE_LENGTH = 10;

  function automatic bit one_cycle_name(string name);
    int length = name.len();
    if (length <= ONE_CYCLE_LENGTH) return 0;
    return name.substr(length - ONE_CYCLE_LENGTH, length - 1) == ONE_CYCLE;
  endfunction

  function automatic string base_name(string name);
    if (!one_cycle_name(name)) return name;
    return name.substr(0, name.len() - ONE_CYCLE_LENGTH - 1);
  endfunction

  // The one-cycle runs must have made such resets, and every run reports
  // how many reset cycles the port watcher checked.
  function automatic void reset_summary(hb_tan_stress_env env);
    if (env.one_cycle_resets)
      void'(env.sb.check(env.one_cycle_count > 0, $sformatf("%0d resets of one cycle",
                                                            env.one_cycle_count)));
    env.sb.note($sformatf("%0d network resets, %0d resets of one cycle, %0d cycles checked %s",
                          env.reset_first.size(), env.one_cycle_count, env.reset_cycles_checked,
                          "at the ports in and after reset"));
  endfunction

  function automatic hb_tan_test_base create(string name, hb_tan_stress_env env);
    case (name)
      "registers": begin
        hb_tan_test_registers test = new(env);
        return test;
      end
      "broadcast": begin
        hb_tan_test_broadcast test = new(env);
        return test;
      end
      "refusals": begin
        hb_tan_test_refusals test = new(env);
        return test;
      end
      "random": begin
        hb_tan_test_random test = new(env);
        return test;
      end
      "counts": begin
        hb_tan_test_counts test = new(env);
        return test;
      end
      "reset_access": begin
        hb_tan_test_reset_access test = new(env);
        return test;
      end
      "reset_program": begin
        hb_tan_test_reset_program test = new(env);
        return test;
      end
      "fuse_wait": begin
        hb_tan_test_fuse_wait test = new(env);
        return test;
      end
      "fuse_latency": begin
        hb_tan_test_fuse_latency test = new(env);
        return test;
      end
      "first_cycle": begin
        hb_tan_test_first_cycle test = new(env);
        return test;
      end
      "model_raise_during_discard": begin
        hb_tan_test_model_raise_during_discard test = new(env);
        return test;
      end
      "model_stale_response": begin
        hb_tan_test_model_stale_response test = new(env);
        return test;
      end
      "model_long_count": begin
        hb_tan_test_model_long_count test = new(env);
        return test;
      end
      "model_held_across_reset": begin
        hb_tan_test_model_held_across_reset test = new(env);
        return test;
      end
      "model_worst_wait": begin
        hb_tan_test_model_worst_wait test = new(env);
        return test;
      end
      "irq_level": begin
        hb_tan_test_irq_level test = new(env);
        return test;
      end
      "ctrl_reset_held": begin
        hb_tan_test_ctrl_reset_held test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

  task automatic run(virtual hb_tan_host_if vhost, virtual hb_tan_leaf_if vleaf[4],
                     output bit passed);
    string            name = "registers";
    int               seed = 1;
    hb_tan_stress_env env;
    hb_tan_test_base  test;

    void'($value$plusargs("TEST=%s", name));
    void'($value$plusargs("SEED=%d", seed));
    env  = new(vhost, vleaf, name, seed);
    test = create(base_name(name), env);
    if (test == null) begin
      $display("FAIL stress/%s seed=%0d: no such test", name, seed);
      passed = 1'b0;
      return;
    end
    env.start();
    env.one_cycle_resets = one_cycle_name(name);
    test.body();
    env.wait_quiet("end", 100);
    env.check_models("end");
    reset_summary(env);
    env.sb.note($sformatf("%0d box reads, %0d pulses, %0d cut, %0d requester answers", fuse_box.reads,
                          fuse_box.pulses, fuse_box.cut_accesses, env.requesters[0].answers +
                          env.requesters[1].answers + env.requesters[2].answers +
                          env.requesters[3].answers));
    env.sb.report();
    passed = env.sb.passed();
  endtask
endpackage
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */

// =============================================================================
// hb_tan_cover_tests_pkg.sv : directed stress tests for the cover points
// =============================================================================

/* verilator lint_off VARHIDDEN */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package hb_tan_cover_tests_pkg;
  import hb_tan_ref_pkg::*;
  import hb_tan_tb_pkg::*;
  import hb_tan_stress_pkg::*;
  import hb_tan_stress_tests_pkg::hb_tan_test_base;
  import hb_tan_stress_tests_pkg::hb_tan_test_reset_access;
  import hb_tan_stress_tests_pkg::one_cycle_name;
  import hb_tan_stress_tests_pkg::base_name;
  import hb_tan_stress_tests_pkg::reset_summary;

  `include "hb_tan_test_leaf_reset_states.sv"
  `include "hb_tan_test_held_access.sv"
  `include "hb_tan_test_apb_wait.sv"

  function automatic hb_tan_test_base create(string name, hb_tan_stress_env env);
    case (name)
      "leaf_reset_states": begin
        hb_tan_test_leaf_reset_states test = new(env);
        return test;
      end
      "held_access": begin
        hb_tan_test_held_access test = new(env);
        return test;
      end
      "apb_wait": begin
        hb_tan_test_apb_wait test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

  function automatic bit owns(string name);
    return create(base_name(name), null) != null;
  endfunction

  // The same steps as the stress test selector
  task automatic run(virtual hb_tan_host_if vhost, virtual hb_tan_leaf_if vleaf[4],
                     output bit passed);
    string            name = "leaf_reset_states";
    int               seed = 1;
    hb_tan_stress_env env;
    hb_tan_test_base  test;

    void'($value$plusargs("TEST=%s", name));
    void'($value$plusargs("SEED=%d", seed));
    env  = new(vhost, vleaf, name, seed);
    test = create(base_name(name), env);
    env.start();
    env.one_cycle_resets = one_cycle_name(name);
    test.body();
    env.wait_quiet("end", 100);
    env.check_models("end");
    reset_summary(env);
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

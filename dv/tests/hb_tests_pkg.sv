// =============================================================================
// hb_tests_pkg.sv : top-level tests and the test selector
// =============================================================================

// Constructor arguments take the names of the members they set, as usual in
// class code, so hidden names are expected here.
/* verilator lint_off VARHIDDEN */
// Class members are reached through handles and virtual interfaces, which
// the usage check does not follow, and the shared codes are included whole.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
// Checking code compares register fields with int model values, and the
// zero extension that brings them to one width is the intent.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package hb_tests_pkg;
  import hb_tb_pkg::*;

  `include "hb_test_base.sv"
  `include "hb_test_registers.sv"
  `include "hb_test_fault_free.sv"
  `include "hb_test_stuck_at.sv"
  `include "hb_test_transition.sv"
  `include "hb_test_coupling.sv"
  `include "hb_test_row_fail.sv"
  `include "hb_test_col_fail.sv"
  `include "hb_test_spare_faults.sv"
  `include "hb_test_random.sv"
  `include "hb_test_largest.sv"
  `include "hb_test_fuse_reload.sv"
  `include "hb_test_spares_used.sv"
  `include "hb_test_abort.sv"
  `include "hb_test_test_only.sv"
  `include "hb_test_fuse_abort.sv"
  `include "hb_tests_review.svh"
  `include "hb_tests_collector.svh"
  `include "hb_tests_group.svh"
  `include "hb_tests_periphery.svh"
  `include "hb_test_reset_busy.sv"
  `include "hb_tests_analyzer.svh"
  `include "hb_tests_wait.svh"
  `include "hb_test_cov_fuse_verify.sv"
  `include "hb_test_cov_fuse_abort.sv"
  `include "hb_test_cov_seed_overflow.sv"
  `include "hb_test_cov_scan_abort.sv"

  function automatic hb_test_base create(string name, hb_env env);
    case (name)
      "registers": begin
        hb_test_registers test = new(env);
        return test;
      end
      "fault_free": begin
        hb_test_fault_free test = new(env);
        return test;
      end
      "stuck_at": begin
        hb_test_stuck_at test = new(env);
        return test;
      end
      "transition": begin
        hb_test_transition test = new(env);
        return test;
      end
      "coupling": begin
        hb_test_coupling test = new(env);
        return test;
      end
      "row_fail": begin
        hb_test_row_fail test = new(env);
        return test;
      end
      "col_fail": begin
        hb_test_col_fail test = new(env);
        return test;
      end
      "spare_faults": begin
        hb_test_spare_faults test = new(env);
        return test;
      end
      "random": begin
        hb_test_random test = new(env);
        return test;
      end
      "fuse_reload": begin
        hb_test_fuse_reload test = new(env);
        return test;
      end
      "spares_used": begin
        hb_test_spares_used test = new(env);
        return test;
      end
      "abort": begin
        hb_test_abort test = new(env);
        return test;
      end
      "reset_busy": begin
        hb_test_reset_busy test = new(env);
        return test;
      end
      "reset_busy_one_cycle": begin
        hb_test_reset_busy test = new(env, 1'b1);
        return test;
      end
      "test_only": begin
        hb_test_test_only test = new(env);
        return test;
      end
      "fuse_abort": begin
        hb_test_fuse_abort test = new(env);
        return test;
      end
      "largest": begin
        hb_test_largest test = new(env);
        return test;
      end
      "cov_fuse_verify": begin
        hb_test_cov_fuse_verify test = new(env);
        return test;
      end
      "cov_fuse_abort": begin
        hb_test_cov_fuse_abort test = new(env);
        return test;
      end
      "cov_seed_overflow": begin
        hb_test_cov_seed_overflow test = new(env);
        return test;
      end
      "cov_scan_abort": begin
        hb_test_cov_scan_abort test = new(env);
        return test;
      end
      default: begin
        hb_test_base test = create_review(name, env);
        if (test == null) test = create_collector(name, env);
        if (test == null) test = create_group(name, env);
        if (test == null) test = create_periphery(name, env);
        if (test == null) test = create_analyzer(name, env);
        if (test == null) test = create_wait(name, env);
        return test;
      end
    endcase
  endfunction

  task automatic run(virtual hb_tb_if vif, hb_build_cfg build, output bit passed);
    string  name = "fault_free";
    int     seed = 1;
    hb_env  env;
    hb_test_base test;
    void'($value$plusargs("TEST=%s", name));
    void'($value$plusargs("SEED=%d", seed));
    passed = 1'b0;
    env  = new(vif, build, name, seed);
    test = create(name, env);
    env.apb.idle();
    if (test == null) begin
      $display("FAIL %s/%s seed=%0d: no such test", build.name, name, seed);
      return;
    end
    test.body();
    env.check_models("end of test");
    env.sb.report();
    passed = env.sb.passed();
  endtask
endpackage
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on VARHIDDEN */

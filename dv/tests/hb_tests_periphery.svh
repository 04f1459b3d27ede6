// =============================================================================
// hb_tests_periphery.svh : selector for registers, abort and reset
// =============================================================================

`include "hb_test_periphery.sv"
`include "hb_test_reg_access.sv"
`include "hb_test_meetings.sv"
`include "hb_test_irq.sv"
`include "hb_test_abort_phases.sv"
`include "hb_test_reset_phases.sv"
`include "hb_test_test_only_counts.sv"
`include "hb_test_march_program.sv"
`include "hb_test_fuse_verify.sv"
`include "hb_test_fused_lines.sv"
`include "hb_test_stall_reset.sv"

function automatic hb_test_base create_periphery(string name, hb_env env);
  case (name)
    "reg_access": begin
      hb_test_reg_access test = new(env);
      return test;
    end
    "meetings": begin
      hb_test_meetings test = new(env);
      return test;
    end
    "irq": begin
      hb_test_irq test = new(env);
      return test;
    end
    "abort_phases": begin
      hb_test_abort_phases test = new(env);
      return test;
    end
    "reset_phases": begin
      hb_test_reset_phases test = new(env);
      return test;
    end
    "reset_phases_one_cycle": begin
      hb_test_reset_phases test = new(env, 1'b1);
      return test;
    end
    "test_only_counts": begin
      hb_test_test_only_counts test = new(env);
      return test;
    end
    "march_program": begin
      hb_test_march_program test = new(env);
      return test;
    end
    "fuse_verify": begin
      hb_test_fuse_verify test = new(env);
      return test;
    end
    "stall_reset": begin
      hb_test_stall_reset test = new(env);
      return test;
    end
    "fused_lines": begin
      hb_test_fused_lines test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

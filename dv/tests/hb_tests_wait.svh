// =============================================================================
// hb_tests_wait.svh : selector for the fuse wait tests of the net build
// =============================================================================

`include "hb_test_wait_base.sv"
`include "hb_test_wait_program.sv"
`include "hb_test_wait_abort.sv"
`include "hb_test_wait_reset.sv"
`include "hb_test_wait_reload.sv"
`include "hb_test_wait_latency.sv"
`include "hb_test_wait_insertions.sv"
`include "hb_test_wait_program_latency.sv"

function automatic hb_test_base create_wait(string name, hb_env env);
  case (name)
    "wait_program": begin
      hb_test_wait_program test = new(env);
      return test;
    end
    "wait_abort": begin
      hb_test_wait_abort test = new(env);
      return test;
    end
    "wait_reset": begin
      hb_test_wait_reset test = new(env);
      return test;
    end
    "wait_reset_one_cycle": begin
      hb_test_wait_reset test = new(env, 1'b1);
      return test;
    end
    "wait_reload": begin
      hb_test_wait_reload test = new(env);
      return test;
    end
    "wait_latency": begin
      hb_test_wait_latency test = new(env);
      return test;
    end
    "wait_insertions": begin
      hb_test_wait_insertions test = new(env);
      return test;
    end
    "wait_program_latency": begin
      hb_test_wait_program_latency test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

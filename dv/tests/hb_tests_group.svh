// =============================================================================
// hb_tests_group.svh : selector for group sessions and incremental repair
// =============================================================================

`include "hb_test_group_base.sv"
`include "hb_test_group_all.sv"
`include "hb_test_group_mixed.sv"
`include "hb_test_group_random.sv"
`include "hb_test_group_abort.sv"
`include "hb_test_insertions3.sv"
`include "hb_test_all_consumed.sv"
`include "hb_test_spare_rows_cols.sv"
`include "hb_test_program_later.sv"
`include "hb_test_fuse_abort_reset.sv"
`include "hb_test_fuse_abort_verify.sv"
`include "hb_test_fuse_abort_scan.sv"
`include "hb_test_reload_cycles.sv"
`include "hb_test_fault_models.sv"
`include "hb_test_empty_program.sv"

function automatic hb_test_base create_group(string name, hb_env env);
  case (name)
    "empty_program": begin
      hb_test_empty_program test = new(env);
      return test;
    end
    "group_all": begin
      hb_test_group_all test = new(env);
      return test;
    end
    "group_mixed": begin
      hb_test_group_mixed test = new(env);
      return test;
    end
    "group_random": begin
      hb_test_group_random test = new(env);
      return test;
    end
    "group_abort": begin
      hb_test_group_abort test = new(env);
      return test;
    end
    "insertions3": begin
      hb_test_insertions3 test = new(env);
      return test;
    end
    "all_consumed": begin
      hb_test_all_consumed test = new(env);
      return test;
    end
    "spare_rows_cols": begin
      hb_test_spare_rows_cols test = new(env);
      return test;
    end
    "program_later": begin
      hb_test_program_later test = new(env);
      return test;
    end
    "fuse_abort_reset": begin
      hb_test_fuse_abort_reset test = new(env);
      return test;
    end
    "fuse_abort_verify": begin
      hb_test_fuse_abort_verify test = new(env);
      return test;
    end
    "fuse_abort_scan": begin
      hb_test_fuse_abort_scan test = new(env);
      return test;
    end
    "reload_cycles": begin
      hb_test_reload_cycles test = new(env);
      return test;
    end
    "fault_models": begin
      hb_test_fault_models test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

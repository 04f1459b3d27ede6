// =============================================================================
// hb_tests_review.svh : selector for review cases
// =============================================================================

`include "hb_test_review_base.sv"
`include "hb_test_crossing_spare.sv"
`include "hb_test_crossing_cell.sv"
`include "hb_test_crossing_lines.sv"
`include "hb_test_weak_spare.sv"
`include "hb_test_fuse_append.sv"
`include "hb_test_abort_write.sv"
`include "hb_test_abort_write_start.sv"
`include "hb_test_spill_count.sv"

function automatic hb_test_base create_review(string name, hb_env env);
  case (name)
    "crossing_spare": begin
      hb_test_crossing_spare test = new(env);
      return test;
    end
    "crossing_cell": begin
      hb_test_crossing_cell test = new(env);
      return test;
    end
    "crossing_lines": begin
      hb_test_crossing_lines test = new(env);
      return test;
    end
    "weak_spare": begin
      hb_test_weak_spare test = new(env);
      return test;
    end
    "fuse_append": begin
      hb_test_fuse_append test = new(env);
      return test;
    end
    "abort_write": begin
      hb_test_abort_write test = new(env);
      return test;
    end
    "abort_write_start": begin
      hb_test_abort_write_start test = new(env);
      return test;
    end
    "spill_count": begin
      hb_test_spill_count test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

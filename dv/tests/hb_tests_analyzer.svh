// =============================================================================
// hb_tests_analyzer.svh : selector for shared-line and repair-rate tests
// =============================================================================

`include "hb_test_shared_base.sv"
`include "hb_test_shared_column.sv"
`include "hb_test_shared_row.sv"
`include "hb_test_shared_cross.sv"
`include "hb_test_shared_exhausted.sv"
`include "hb_test_rate_sample.sv"

function automatic hb_test_base create_analyzer(string name, hb_env env);
  case (name)
    "shared_column": begin
      hb_test_shared_column test = new(env);
      return test;
    end
    "shared_row": begin
      hb_test_shared_row test = new(env);
      return test;
    end
    "shared_cross": begin
      hb_test_shared_cross test = new(env);
      return test;
    end
    "shared_exhausted": begin
      hb_test_shared_exhausted test = new(env);
      return test;
    end
    "rate_sample": begin
      hb_test_rate_sample test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

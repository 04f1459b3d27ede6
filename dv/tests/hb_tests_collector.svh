// =============================================================================
// hb_tests_collector.svh : selector for collector and analyzer corner cases
// =============================================================================

`include "hb_test_collector_base.sv"
`include "hb_test_same_cell_every_element.sv"
`include "hb_test_two_column_short.sv"
`include "hb_test_no_row_spares.sv"
`include "hb_test_all_rows_used.sv"
`include "hb_test_overflow_final.sv"
`include "hb_test_latency_worst.sv"
`include "hb_test_stall_count.sv"
`include "hb_test_spare_single_fail.sv"
`include "hb_test_abort_analysis.sv"
`include "hb_test_walk_loss.sv"

function automatic hb_test_base create_collector(string name, hb_env env);
  case (name)
    "same_cell_every_element": begin
      hb_test_same_cell_every_element test = new(env);
      return test;
    end
    "two_column_short": begin
      hb_test_two_column_short test = new(env);
      return test;
    end
    "no_row_spares": begin
      hb_test_no_row_spares test = new(env);
      return test;
    end
    "all_rows_used": begin
      hb_test_all_rows_used test = new(env);
      return test;
    end
    "overflow_final": begin
      hb_test_overflow_final test = new(env);
      return test;
    end
    "latency_worst": begin
      hb_test_latency_worst test = new(env);
      return test;
    end
    "stall_count": begin
      hb_test_stall_count test = new(env);
      return test;
    end
    "spare_single_fail": begin
      hb_test_spare_single_fail test = new(env);
      return test;
    end
    "abort_analysis": begin
      hb_test_abort_analysis test = new(env);
      return test;
    end
    "walk_loss": begin
      hb_test_walk_loss test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

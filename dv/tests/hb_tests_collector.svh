// =============================================================================
// hb_tests_collector.svh : selector for collector and analyzer corner cases
// =============================================================================

function automatic hb_test_base create_collector(string name, hb_env env);
  case (name)
    default: return null;
  endcase
endfunction

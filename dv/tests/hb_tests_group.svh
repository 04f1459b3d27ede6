// =============================================================================
// hb_tests_group.svh : selector for group sessions and incremental repair
// =============================================================================

function automatic hb_test_base create_group(string name, hb_env env);
  case (name)
    default: return null;
  endcase
endfunction

// =============================================================================
// hb_tests_review.svh : selector for review cases
// =============================================================================

function automatic hb_test_base create_review(string name, hb_env env);
  case (name)
    default: return null;
  endcase
endfunction

// =============================================================================
// hb_tests_periphery.svh : selector for registers, abort and reset
// =============================================================================

function automatic hb_test_base create_periphery(string name, hb_env env);
  case (name)
    default: return null;
  endcase
endfunction

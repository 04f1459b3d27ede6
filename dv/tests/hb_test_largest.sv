// =============================================================================
// hb_test_largest.sv : random faults in memory 0, the largest macro
// =============================================================================

class hb_test_largest extends hb_test_random;
  function new(hb_env env);
    super.new(env);
  endfunction

  virtual function int pick_memory();
    return 0;
  endfunction
endclass

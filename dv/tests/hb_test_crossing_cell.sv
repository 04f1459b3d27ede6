// =============================================================================
// hb_test_crossing_cell.sv : crossing spare case with a stuck crossing cell
// =============================================================================

class hb_test_crossing_cell extends hb_test_crossing_spare;
  function new(hb_env env);
    super.new(env);
    crossing_fault = 1'b1;
  endfunction
endclass

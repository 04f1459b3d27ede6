// =============================================================================
// hb_test_shared_cross.sv : a row spill and a column spill on one line
// =============================================================================

class hb_test_shared_cross extends hb_test_shared_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  // same column, then same row, each from reset
  task body();
    run_pattern(hb_ref_pkg::HB_REF_SHARE_CROSS_COLUMN);
    run_pattern(hb_ref_pkg::HB_REF_SHARE_CROSS_ROW);
  endtask
endclass

// =============================================================================
// hb_test_shared_row.sv : two column spills on one row
// =============================================================================

class hb_test_shared_row extends hb_test_shared_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    run_pattern(hb_ref_pkg::HB_REF_SHARE_ROW);
  endtask
endclass

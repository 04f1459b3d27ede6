// =============================================================================
// hb_test_shared_column.sv : two row spills on one column
// =============================================================================

class hb_test_shared_column extends hb_test_shared_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    run_pattern(hb_ref_pkg::HB_REF_SHARE_COLUMN);
  endtask
endclass

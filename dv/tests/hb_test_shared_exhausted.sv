// =============================================================================
// hb_test_shared_exhausted.sv : a shared row with no free row left
// =============================================================================

class hb_test_shared_exhausted extends hb_test_shared_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    run_pattern(hb_ref_pkg::HB_REF_SHARE_EXHAUSTED);
  endtask
endclass

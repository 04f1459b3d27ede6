// =============================================================================
// hb_test_abort_write_start.sv : ABORT as soon as the write step shows
// =============================================================================

class hb_test_abort_write_start extends hb_test_abort_write;
  function new(hb_env env);
    super.new(env);
    wait_for_ring = 1'b0;
  endfunction
endclass

// =============================================================================
// hb_test_fault_free.sv : fault-free memory passes and stays unrepaired
// =============================================================================

class hb_test_fault_free extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int state;
    int m = default_memory();
    bring_up();
    env.repair_flow(m, state);
    expect_state(state, RES_PASS, "fault-free memory");
  endtask
endclass

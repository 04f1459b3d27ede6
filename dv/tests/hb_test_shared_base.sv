// =============================================================================
// hb_test_shared_base.sv : shared-line patterns through the BIST
// =============================================================================

virtual class hb_test_shared_base extends hb_test_review_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  // Both memories have every spare, and their columns keep the pattern's
  // read order (hb_ref_shared_case::column).
  function int shared_memory();
    return env.build.is_large ? 12 : 0;
  endfunction

  // One pattern from reset: stuck-at-one cells, column-fast order, solid
  // background. The RTL must match the model bit for bit (check_memory),
  // the model must repair through a shared line of the pattern's kind, the
  // optimal solver must agree that a repair exists, and the rerun with the
  // repair applied must pass.
  task expect_rtl_state(int m, int want, string what);
    bit [31:0] result;
    env.read_reg(REG_RESULT + 12'(4 * m), result);
    expect_state(int'(result[2:0]), want, what);
  endtask

  task run_pattern(int kind);
    int                            m = shared_memory();
    int                            state;
    hb_ref_pkg::hb_ref_cfg         cfg = env.ref_config();
    hb_ref_pkg::hb_ref_shared_case pattern;
    hb_ref_pkg::hb_ref_memory      expected;
    hb_ref_pkg::hb_ref_check       check;
    hb_ref_pkg::hb_ref_bnb         solver;
    string                         name = hb_ref_pkg::share_name(kind);

    pattern     = hb_ref_pkg::hb_ref_shared_case::make(kind, env.build.spare_rows);
    env.options = 3'b001;
    srams[m].clear_faults();
    bring_up();
    foreach (pattern.cell_row[k])
      srams[m].stuck_at(AREA_MAIN, pattern.cell_row[k],
                        hb_ref_pkg::hb_ref_shared_case::column(cfg, m, pattern.cell_col[k]), 1'b1);

    session(m, 1'b0, state);
    expected = replay(m);
    check    = new();
    solver   = check.solver_for(expected);
    void'(solver.find_repair());
    env.sb.note($sformatf("shared %s: collector %s, model %s, solver %0d lines", name,
                          expected.fc.to_string(), expected.result_text(), solver.best_count));
    void'(env.sb.check(solver.complete && solver.repairable, $sformatf(
                       "shared %s: optimal solver repairs the pattern", name)));
    void'(env.sb.check(expected.ra.found && expected.ra.shared[kind] > 0, $sformatf(
                       "shared %s: the model's walk meets a shared %s line", name, name)));
    expect_state(expected.state, RES_REPAIRED, {"model state, shared ", name});
    expect_rtl_state(m, RES_REPAIRED, {"RESULT state, shared ", name});
    expect_rerun_pass(m, {"with the repair applied, shared ", name});
  endtask
endclass

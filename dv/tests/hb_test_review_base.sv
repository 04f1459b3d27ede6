// =============================================================================
// hb_test_review_base.sv : shared steps of the review case tests
// =============================================================================

virtual class hb_test_review_base extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  // Address order and background vary with the seed, seed 1 being the reset
  // value.
  function void options_from_seed();
    env.options = 3'((env.seed - 1) % 8);
    env.sb.note($sformatf("OPTIONS %0d", env.options));
  endfunction

  // ----------------------------------------------------------- fault shapes
  function void stuck_row(int m, int row, bit value, bit with_spare_cols);
    hb_sram_model model = srams[m];
    for (int c = 0; c < model.cols; c++) model.stuck_at(AREA_MAIN, row, c, value);
    if (with_spare_cols)
      for (int j = 0; j < model.spare_cols; j++) model.stuck_at(AREA_SPARE_COL, row, j, value);
  endfunction

  function void stuck_col(int m, int col, bit value, bit with_spare_rows);
    hb_sram_model model = srams[m];
    for (int r = 0; r < model.rows; r++) model.stuck_at(AREA_MAIN, r, col, value);
    if (with_spare_rows)
      for (int i = 0; i < model.spare_rows; i++) model.stuck_at(AREA_SPARE_ROW, i, col, value);
  endfunction

  // A spare column failing in two main rows is bad (multi flag).
  function void bad_spare_col(int m, int j);
    srams[m].stuck_at(AREA_SPARE_COL, 3 + j, j, 1'b1);
    srams[m].stuck_at(AREA_SPARE_COL, 11 + 2 * j, j, 1'b0);
  endfunction

  // --------------------------------------------------------- repair lookup
  // Cell that an array access of main cell (row, col) reaches through the
  // active repair.
  function int served_cell(int m, int row, int col);
    hb_sram_model model = srams[m];
    int physical_row = model.row_entry[row] >= 0 ? model.rows + model.row_entry[row] : row;
    int physical_col = model.col_entry[col] >= 0 ? model.cols + model.col_entry[col] : col;
    return physical_row * model.pitch + physical_col;
  endfunction

  function bit cell_is_faulty(int m, int index);
    foreach (srams[m].faults[f]) if (srams[m].faults[f].victim == index) return 1'b1;
    return 1'b0;
  endfunction

  task expect_entries(int m, int rows_used, int cols_used);
    bit [31:0] result;
    env.read_reg(REG_RESULT + 12'(4 * m), result);
    void'(env.sb.compare(result[11:8], rows_used, $sformatf("RESULT[%0d].ROWS", m)));
    void'(env.sb.compare(result[15:12], cols_used, $sformatf("RESULT[%0d].COLS", m)));
  endtask

  // ------------------------------------------------------------- sessions
  // One session on memory m, checked against the model.
  task session(int m, bit fuse_prog, output int state);
    bit [31:0] status;
    env.run_session(1 << m, fuse_prog, status);
    env.check_memory(m, state, status, fuse_prog);
  endtask

  task expect_rerun_pass(int m, string when);
    int state;
    session(m, 1'b0, state);
    expect_state(state, RES_PASS, {"rerun ", when});
  endtask

  // Programs the fuses, reloads from a random chain and checks that the
  // chain comes back unchanged.
  task program_and_reload(int m, output int state);
    bit saved[16][];
    session(m, 1'b1, state);
    env.check_fuse(env.unfused_total() > 0);
    for (int k = 0; k < env.build.memories; k++) saved[k] = srams[k].shift_reg;
    env.reset(8, 1'b1);
    env.wait_ready();
    for (int k = 0; k < env.build.memories; k++)
      void'(env.sb.check(env.same_bits(srams[k].shift_reg, saved[k]),
                         $sformatf("memory %0d chain after reload %s, before %s", k,
                                   srams[k].chain_text(srams[k].shift_reg),
                                   srams[k].chain_text(saved[k]))));
  endtask

  // ------------------------------------------------------------ model replay
  // Replays the failing reads of the last session into a fresh model, as the
  // predictor does, for checks that need the model's own state.
  function hb_ref_pkg::hb_ref_memory replay(int m);
    hb_ref_pkg::hb_ref_memory model = new(env.ref_config(), m);
    bit           row_en[];
    int           row_addr[];
    bit           col_en[];
    int           col_addr[];
    srams[m].decode_segment(env.chain_before[m], row_en, row_addr, col_en, col_addr);
    model.begin_memory(row_en, row_addr, col_en, col_addr);
    foreach (srams[m].fails[k]) begin
      hb_fail_t fail = srams[m].fails[k];
      case (fail.kind)
        READ_SPARE_ROW: model.spare_row_read(fail.row, fail.mux, fail.failing);
        READ_SPARE_COL: model.spare_col_read(fail.row, 1'b0, fail.failing);
        READ_CROSS:     model.spare_col_read(fail.row, 1'b1, fail.failing);
        default:        model.array_read(fail.row, fail.mux, fail.failing);
      endcase
    end
    model.finish();
    return model;
  endfunction
endclass

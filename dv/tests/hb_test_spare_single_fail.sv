// =============================================================================
// hb_test_spare_single_fail.sv : spare cells that fail in one read only
// =============================================================================

class hb_test_spare_single_fail extends hb_test_collector_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int m = default_memory();

    env.options = 3'((env.seed - 1) % 8);
    env.sb.note($sformatf("OPTIONS %0d", env.options));
    bring_up();
    spare_row_part(m);
    fresh_start(m);
    spare_col_part(m);
    fresh_start(m);
    spare_row_line_part(m);
  endtask

  // ----------------------------------------------------------- background
  function bit background(int row, int col);
    case (env.options[2:1])
      BG_CHECKER: return row[0] ^ col[0];
      BG_ROW:     return row[0];
      BG_COLUMN:  return col[0];
      default:    return 1'b0;
    endcase
  endfunction

  // The aggressor's write of the background comes after the victim's in
  // down(r1,w0) and forces the victim to the inverse, so only the closing
  // up(r0) sees it. The aggressor must come first in ascending order.
  function void single_read_fault(int m, hb_area_e area, int victim_line, int victim_position,
                                  int victim_row, int victim_col, int aggressor_line,
                                  int aggressor_position, int aggressor_row, int aggressor_col);
    bit aggressor_bg = background(aggressor_row, aggressor_col);
    srams[m].coupling(area, victim_line, victim_position, area, aggressor_line, aggressor_position,
                      aggressor_bg ? TRIGGER_RISE : TRIGGER_FALL, 1'b1,
                      !background(victim_row, victim_col));
  endfunction

  // ------------------------------------------------------------ spare rows
  // Spare row 0 fails once at the last mux select, and a main row with
  // more than Sc failing bits a word needs a spare row.
  task spare_row_part(int m);
    int cm = srams[m].cm;
    int victim_bit = (env.seed + 1) % srams[m].width;
    int victim_col = column(m, cm - 1, victim_bit);
    int aggressor_col = column(m, 0, (victim_bit + 3) % srams[m].width);
    int bad_row = srams[m].rows / 2 + env.seed;
    int state;
    int reason;

    single_read_fault(m, AREA_SPARE_ROW, 0, victim_col, 0, victim_col, 0, aggressor_col, 0,
                      aggressor_col);
    for (int c = 0; c < srams[m].cols; c++) stuck(m, bad_row, c, !background(bad_row, c));

    session(m, state, reason);
    expect_single_read(m, READ_SPARE_ROW, 0, cm - 1, victim_bit, "spare row");
    expect_weak(m, KIND_WEAK_R, 0, victim_col, "spare row");
    expect_discriminating(m, "spare row");
    expect_state(state, RES_REPAIRED, "spare row failing once and a bad main row");
    rerun(m, state);
    expect_single_read(m, READ_SPARE_ROW, 0, cm - 1, victim_bit, "spare row rerun");
  endtask

  // --------------------------------------------------------- spare columns
  // Spare column 0 fails once in a main row well past the bad column's
  // early allocation, and a main column needs a spare column.
  task spare_col_part(int m);
    int victim_row = srams[m].rows / 2 + 3 * env.seed;
    int aggressor_row = 1;
    int bad_col = column(m, srams[m].cm / 2, 2);
    int state;
    int reason;

    single_read_fault(m, AREA_SPARE_COL, victim_row, 0, victim_row, 0, aggressor_row, 0,
                      aggressor_row, 0);
    for (int r = 0; r < srams[m].rows; r++) stuck(m, r, bad_col, !background(r, bad_col));

    session(m, state, reason);
    expect_single_read(m, READ_SPARE_COL, victim_row, 0, 0, "spare column");
    expect_weak(m, KIND_WEAK_C, victim_row, 0, "spare column");
    expect_discriminating(m, "spare column");
    expect_state(state, RES_REPAIRED, "spare column failing once and a bad main column");
    rerun(m, state);
    expect_single_read(m, READ_SPARE_COL, victim_row, 0, 0, "spare column rerun");
  endtask

  // ------------------------------------------------------- repaired line
  // Spare row 0 fails once in a column that is bad in the array as well. The
  // column is repaired, so the spare row stays usable and takes the bad main
  // row. A spare row counted as bad would leave that row to entry 1.
  task spare_row_line_part(int m);
    int cm = srams[m].cm;
    int victim_bit = (env.seed + 1) % srams[m].width;
    int victim_col = column(m, cm - 1, victim_bit);
    int aggressor_col = column(m, 0, (victim_bit + 3) % srams[m].width);
    int bad_row = srams[m].rows / 2 + env.seed;
    int state;
    int reason;

    single_read_fault(m, AREA_SPARE_ROW, 0, victim_col, 0, victim_col, 0, aggressor_col, 0,
                      aggressor_col);
    for (int c = 0; c < srams[m].cols; c++) stuck(m, bad_row, c, !background(bad_row, c));
    for (int r = 0; r < srams[m].rows; r++)
      if (r != bad_row) stuck(m, r, victim_col, !background(r, victim_col));

    session(m, state, reason);
    expect_single_read(m, READ_SPARE_ROW, 0, cm - 1, victim_bit, "spare row on a bad column");
    expect_state(state, RES_REPAIRED, "spare row failing once in a bad column");
    void'(env.sb.check(model.row_en[0] && model.row_addr[0] == bad_row, $sformatf(
                       "spare row on a bad column: row entry 0 takes row %0d", bad_row)));
    rerun(m, state);
  endtask

  // ---------------------------------------------------------------- checks
  function void expect_single_read(int m, hb_read_kind_e kind, int row, int mux, int bit_index,
                                   string what);
    hb_fail_t spare[$];
    foreach (srams[m].fails[k]) if (srams[m].fails[k].kind != READ_ARRAY) spare.push_back(
        srams[m].fails[k]);
    if (!env.sb.compare(spare.size(), 1, {what, ": failing spare reads"})) return;
    void'(env.sb.check(spare[0].kind == kind && spare[0].row == row && spare[0].mux == mux &&
                       spare[0].failing == 128'(1) << bit_index, $sformatf(
                       "%s: failing read %s row %0d mux %0d bits %h", what, spare[0].kind.name(),
                       spare[0].row, spare[0].mux, spare[0].failing)));
  endfunction

  // The model seeds a WEAK slot from the one logged line.
  function void expect_weak(int m, int kind, int row, int col, string what);
    bit found = 0;
    for (int k = 0; k < model.fc.slots; k++)
      if (model.fc.slot_kind[k] == kind && model.fc.slot_row[k] == row &&
          model.fc.slot_col[k] == col) found = 1;
    void'(env.sb.check(found, $sformatf("%s: model holds a %s slot at %0d/%0d, %s", what,
                                        hb_ref_pkg::kind_name(kind), row, col,
                                        model.fc.to_string())));
  endfunction

  // Without the logged line the model writes another chain, so a design
  // that misses the line cannot match this session.
  function void expect_discriminating(int m, string what);
    hb_ref_pkg::hb_ref_memory blind = new(env.ref_config(), m);
    bit                       row_en[];
    int                       row_addr[];
    bit                       col_en[];
    int                       col_addr[];
    bit                       with_line[];
    bit                       without_line[];
    srams[m].decode_segment(env.chain_before[m], row_en, row_addr, col_en, col_addr);
    blind.begin_memory(row_en, row_addr, col_en, col_addr);
    foreach (srams[m].fails[k]) begin
      hb_fail_t fail = srams[m].fails[k];
      if (fail.kind == READ_ARRAY) blind.array_read(fail.row, fail.mux, fail.failing);
    end
    blind.finish();
    srams[m].encode(model.row_en, model.row_addr, model.col_en, model.col_addr, with_line);
    srams[m].encode(blind.row_en, blind.row_addr, blind.col_en, blind.col_addr, without_line);
    void'(env.sb.check(!env.same_bits(with_line, without_line), $sformatf(
                       "%s: model chain %s differs from %s without the spare line", what,
                       srams[m].chain_text(with_line), srams[m].chain_text(without_line))));
  endfunction
endclass

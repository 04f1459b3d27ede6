// =============================================================================
// hb_scr_tests_repair.svh : allocation, spare test and software repair tests
// =============================================================================

// Common steps of a hard-cell repair: the cell is found, the model decides,
// traffic runs on the line, and the outcome is compared.
virtual class hb_scr_repair_test extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  // traffic on a few rows around the cell, which the copy mirrors
  function void line_traffic(int m, int row, int busy);
    env.agents[m].row_low  = row > 1 ? row - 1 : 0;
    env.agents[m].row_high = row + 1 < env.group.rows[m] ? row + 1 : row;
    env.agents[m].busy     = busy;
  endfunction

  task repair_cell(int m, int row, int mux, int bit_index, int busy = 30, int count = 1);
    env.hard_cell(m, row, mux, bit_index);
    protect(m, row, mux);
    line_traffic(m, row, busy);
    find_hard(m, row, mux, bit_index);
    void'(env.alloc.hard_cell(m, row, mux, bit_index));
    take_model_logs();
    protect(m, row, mux, 0);
    wait_outcome(count, 400000);
  endtask

  // Every bit is compared, the unlisted ones read zero. The check read of
  // these tests is clean.
  task check_result();
    bit [31:0] expected = 0;
    expected[3:0]   = env.alloc.last.result;
    expected[7:4]   = env.alloc.last.memory;
    expected[8]     = env.alloc.last.kind == KIND_COLUMN;
    expected[11:9]  = env.alloc.last.entry;
    expected[25:16] = env.alloc.last.line;
    void'(env.sb.check(env.alloc.last.kind >= 0, "model gives no kind for REPAIR_RESULT"));
    env.expect_reg(SCR_REG_REPAIR_RESULT, expected, 32'hFFFF_FFFF, "REPAIR_RESULT");
  endtask

  // every word of the repaired row read back after the repair
  task read_row(int m, int row);
    env.agents[m].busy = 0;
    env.cycles(4);
    for (int mux = 0; mux < env.group.cm[m]; mux++) env.agents[m].push_read(row, mux);
    env.cycles(env.group.cm[m] + 8);
  endtask
endclass

// --------------------------------------------------------------- hard_row
class hb_scr_hard_row extends hb_scr_repair_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int m = 0;
    int row = env.group.rows[m] / 3;
    repair_cell(m, row, 2, 11);
    check_result();
    void'(env.sb.check(env.alloc.last.kind == KIND_ROW, "model did not choose a row"));
    env.check_counters(0, -1, 0, 1, -1);
    env.expect_reg(SCR_REG_IRQ_STATUS, 32'h06, 32'h06, "IRQ_STATUS HARD and REPAIRED");
    read_row(m, row);
    env.check_bad_spares();
  endtask
endclass

// ------------------------------------------------------------ hard_column
class hb_scr_hard_column extends hb_scr_repair_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int m = env.group.memories > 4 ? 3 : 1;
    int row = env.group.rows[m] / 2 + 1;
    repair_cell(m, row, 1, 5);
    check_result();
    void'(env.sb.check(env.alloc.last.kind == KIND_COLUMN, "model did not choose a column"));
    env.check_counters(0, -1, 0, 1, -1);
    read_row(m, row);
  endtask
endclass

// ---------------------------------------------------------- column_second
// A second hard cell in the column of an earlier one takes a spare column.
class hb_scr_column_second extends hb_scr_repair_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task body();
    int m = 0;
    int first = 40;
    int second = 200;
    bit seen;
    env.hard_cell(m, first, 3, 17);
    env.hard_cell(m, second, 3, 17);
    protect(m, first, 3);
    protect(m, second, 3);
    env.agents[m].busy = 20;
    env.configure(1'b1, 1'b1, 0, 64, only(m));
    wait_log(LOG_REPAIR, 2, 400000, seen);
    env.set_ctrl(1'b0, 1'b1);
    void'(env.alloc.hard_cell(m, first, 3, 17));
    void'(env.alloc.hard_cell(m, second, 3, 17));
    void'(env.sb.check(env.alloc.last.kind == KIND_COLUMN, "model did not choose a column"));
    take_model_logs();
    env.sb.expect_log(hard_entry(m, first, 3, 17));
    env.sb.expect_log(hard_entry(m, second, 3, 17));
    env.sb.allow_log(hard_entry(m, first, 3, 17));
    env.sb.allow_log(hard_entry(m, second, 3, 17));
    // The walk may read the second cell again while its column is repaired.
    // An update between that fix's write-back and its reread makes it SOFT.
    env.sb.allow_log(soft_entry(m, second, 3, 17));
    wait_outcome(2, 400000);
    check_result();
  endtask
endclass

// ------------------------------------------------------------ kind_forced
// A hard cell in a repaired row needs a column, and one in a repaired column
// needs a row, whatever the free counts say.
class hb_scr_kind_forced extends hb_scr_repair_test;
  int m = 0;
  int row_line = 21;
  int col_line;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    col_line = column(m, 5, 30);
    env.alloc.set_entry(m, KIND_ROW, 0, 1'b1, row_line);
    env.alloc.set_entry(m, KIND_COLUMN, 0, 1'b1, col_line);
    env.alloc.set_entry(m, KIND_COLUMN, 1, 1'b0, 0);
    env.alloc.set_entry(m, KIND_COLUMN, 2, 1'b0, 0);
    env.alloc.set_entry(m, KIND_ROW, 1, 1'b0, 0);
    env.alloc.set_entry(m, KIND_ROW, 2, 1'b0, 0);
  endfunction

  task body();
    // the cell lies in spare row 0, which serves row 21
    repair_cell(m, row_line, 2, 40);
    void'(env.sb.check(env.alloc.last.kind == KIND_COLUMN, "model did not force a column"));
    check_result();
    // the cell lies in spare column 0
    repair_cell(m, 300, 5, 30, 30, 2);
    void'(env.sb.check(env.alloc.last.kind == KIND_ROW, "model did not force a row"));
    check_result();
  endtask
endclass

// ----------------------------------------------------------- crossing_cell
class hb_scr_crossing_cell extends hb_scr_repair_test;
  int m = 0;
  int row_line = 77;
  int col_line;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    col_line = column(m, 4, 12);
    for (int e = 0; e < env.group.sr[m]; e++) env.alloc.set_entry(m, KIND_ROW, e, 1'b0, 0);
    for (int e = 0; e < env.group.sc[m]; e++) env.alloc.set_entry(m, KIND_COLUMN, e, 1'b0, 0);
    env.alloc.set_entry(m, KIND_ROW, 1, 1'b1, row_line);
    env.alloc.set_entry(m, KIND_COLUMN, 2, 1'b1, col_line);
  endfunction

  task body();
    repair_cell(m, row_line, 4, 12);
    void'(env.sb.check(env.alloc.last.result == RESULT_NO_SPARE, "model repaired a crossing cell"));
    check_result();
    env.expect_reg(SCR_REG_IRQ_STATUS, 32'h08, 32'h08, "IRQ_STATUS.REPAIR_FAIL");
    env.check_counters(0, -1, 0, 0, -1);
  endtask
endclass

// ----------------------------------------------------------- fallback_kind
// Every spare column is used, the history holds a cell in the column, and a
// second cell there falls back to a spare row. Then every spare column of
// another memory fails its test and a row is taken.
class hb_scr_fallback_kind extends hb_scr_repair_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    for (int j = 0; j < env.group.sc[0]; j++)
      env.alloc.set_entry(0, KIND_COLUMN, j, 1'b1, 100 + 3 * j);
    for (int e = 0; e < env.group.sr[0]; e++) env.alloc.set_entry(0, KIND_ROW, e, 1'b0, 0);
    for (int e = 0; e < env.group.sr[1]; e++) env.alloc.set_entry(1, KIND_ROW, e, 1'b0, 0);
    for (int j = 0; j < env.group.sc[1]; j++) env.alloc.set_entry(1, KIND_COLUMN, j, 1'b0, 0);
  endfunction

  task body();
    repair_cell(0, 10, 0, 7);
    repair_cell(0, 20, 0, 7, 30, 2);
    void'(env.sb.check(env.alloc.last.kind == KIND_ROW && env.alloc.last.entry == 1,
                       "model did not fall back to row 1"));
    check_result();

    // A cell found with repair off enters the history only. A second cell in
    // its column prefers a column, every spare column fails its test, and a
    // row is taken.
    for (int j = 0; j < env.group.sc[1]; j++) env.spare_fault(1, AREA_COL_CELL, 50 + j, j);
    env.hard_cell(1, 20, 2, 3);
    env.hard_cell(1, 90, 2, 3);
    protect(1, 20, 2);
    protect(1, 90, 2);
    begin
      bit seen;
      env.configure(1'b1, 1'b0, 0, 64, only(1));
      wait_entry(hard_entry(1, 20, 2, 3), 400000, seen);
      env.set_ctrl(1'b1, 1'b1);
      wait_entry(hard_entry(1, 90, 2, 3), 400000, seen);
      env.set_ctrl(1'b0, 1'b1);
    end
    env.alloc.repair_enable = 0;
    void'(env.alloc.hard_cell(1, 20, 2, 3));
    env.alloc.repair_enable = 1;
    void'(env.alloc.hard_cell(1, 90, 2, 3));
    take_model_logs();
    env.sb.expect_log(hard_entry(1, 20, 2, 3));
    env.sb.expect_log(hard_entry(1, 90, 2, 3));
    env.sb.allow_log(hard_entry(1, 20, 2, 3));
    env.sb.allow_log(hard_entry(1, 90, 2, 3));
    protect(1, 90, 2, 0);
    wait_outcome(3, 600000);
    void'(env.sb.check(env.alloc.last.kind == KIND_ROW, "model did not fall back after tests"));
    check_result();
    env.check_bad_spares();
  endtask
endclass

// -------------------------------------------------------------- all_spares
class hb_scr_all_spares extends hb_scr_repair_test;
  int m = 2;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    for (int e = 0; e < env.group.sr[m]; e++) env.alloc.set_entry(m, KIND_ROW, e, 1'b1, 1 + e);
    for (int j = 0; j < env.group.sc[m]; j++)
      env.alloc.set_entry(m, KIND_COLUMN, j, 1'b1, env.group.columns(m) - 1 - j);
  endfunction

  task body();
    repair_cell(m, 60, 0, 9);
    void'(env.sb.check(env.alloc.last.result == RESULT_NO_SPARE, "model found a spare"));
    check_result();
    env.check_counters(0, -1, 0, 0, -1);
  endtask
endclass

// ------------------------------------------------------ spare_bad variants
class hb_scr_spare_bad_row extends hb_scr_repair_test;
  int m = 2;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    for (int e = 0; e < env.group.sr[m]; e++) env.alloc.set_entry(m, KIND_ROW, e, 1'b0, 0);
    for (int j = 0; j < env.group.sc[m]; j++) env.alloc.set_entry(m, KIND_COLUMN, j, 1'b0, 0);
  endfunction

  task body();
    env.spare_fault(m, AREA_ROW_CELL, 0, 13);
    repair_cell(m, 100, 1, 2);
    void'(env.sb.check(env.alloc.last.kind == KIND_ROW && env.alloc.last.entry == 1,
                       "model did not take spare row 1"));
    check_result();
    env.check_bad_spares();
    env.expect_reg(SCR_REG_IRQ_STATUS, 32'h80, 32'h80, "IRQ_STATUS.SPARE_BAD");
  endtask
endclass

// Memory 3 has spare columns only.
class hb_scr_spare_bad_column extends hb_scr_repair_test;
  int m = 3;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    for (int j = 0; j < env.group.sc[m]; j++) env.alloc.set_entry(m, KIND_COLUMN, j, 1'b0, 0);
  endfunction

  task body();
    env.spare_fault(m, AREA_COL_CELL, 17, 0);
    repair_cell(m, 40, 1, 6);
    void'(env.sb.check(env.alloc.last.kind == KIND_COLUMN && env.alloc.last.entry == 1,
                       "model did not take spare column 1"));
    check_result();
    env.check_bad_spares();
  endtask
endclass

// A crossing cell of a spare row in use fails the spare column test, and one
// of an unused spare row does not.
class hb_scr_spare_bad_crossing extends hb_scr_repair_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    for (int e = 0; e < env.group.sr[1]; e++) env.alloc.set_entry(1, KIND_ROW, e, 1'b1, 40 + e);
    for (int j = 0; j < env.group.sc[1]; j++) env.alloc.set_entry(1, KIND_COLUMN, j, 1'b0, 0);
    env.alloc.set_entry(1, KIND_ROW, 1, 1'b0, 0);
  endfunction

  task body();
    env.spare_fault(1, AREA_CROSS_CELL, 0, 0);
    env.spare_fault(1, AREA_CROSS_CELL, 1, 1);
    repair_cell(1, 130, 3, 0);
    void'(env.sb.check(env.alloc.last.kind == KIND_COLUMN && env.alloc.last.entry == 1,
                       "model did not take spare column 1"));
    check_result();
    env.check_bad_spares();
  endtask
endclass

// -------------------------------------------------------------- sw_repair
class hb_scr_sw_repair extends hb_scr_repair_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    for (int e = 0; e < env.group.sr[0]; e++) env.alloc.set_entry(0, KIND_ROW, e, 1'b0, 0);
    for (int j = 0; j < env.group.sc[0]; j++) env.alloc.set_entry(0, KIND_COLUMN, j, 1'b0, 0);
  endfunction

  // A request refused before the capture may have its result before the
  // read that follows the write, so GO is checked only for the others.
  task request(int m, bit column_kind, int line, int outcomes);
    bit [31:0] value;
    bit        quick;
    env.write_reg(SCR_REG_REPAIR_REQ, {1'b1, 5'h0, 10'(line), 11'h0, column_kind, 4'(m)});
    env.read_reg(SCR_REG_REPAIR_REQ, value);
    env.alloc.software_request(m, column_kind, line);
    quick = env.alloc.last.result == RESULT_REFUSED &&
        (env.alloc.logs[$].detail & 7) != WHY_ENTRY_EXISTS;
    void'(env.sb.check(value[31] || quick, $sformatf(
          "REPAIR_REQ.GO reads 0 right after the request of memory %0d line %0d", m, line)));
    take_model_logs();
    wait_outcome(outcomes, 200000);
    env.read_reg(SCR_REG_REPAIR_REQ, value);
    void'(env.sb.check(!value[31], "REPAIR_REQ.GO reads 1 after the result"));
    check_result();
  endtask

  task body();
    int m = 0;
    env.agents[m].busy = 30;
    env.configure(1'b0, 1'b1, 0, 64, only(m));
    request(m, 1'b0, 100, 1);
    read_row(m, 100);
    env.agents[m].busy = 30;
    request(m, 1'b1, 200, 2);
    request(3, 1'b1, 13, 3);
    env.check_counters(0, 0, 0, 3, -1);
  endtask
endclass

// ------------------------------------------------------------ sw_refused
// A request for a line that already has an entry of its kind is refused,
// so the line never gets two entries.
class hb_scr_sw_refused extends hb_scr_sw_repair;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    super.setup();
    env.alloc.set_entry(0, KIND_ROW, 0, 1'b1, 37);
  endfunction

  task body();
    env.configure(1'b0, 1'b1, 0, 64, only(0));
    request(0, 1'b0, 37, 1);
    void'(env.sb.check(env.alloc.last.result == RESULT_REFUSED, "model did not refuse"));
    env.set_ctrl(1'b0, 1'b0);
    request(0, 1'b0, 50, 2);
    env.set_ctrl(1'b0, 1'b1);
    // LINE is ten bits wide, so the out-of-range lines are taken from a
    // memory whose rows and columns stay below 1,024.
    begin
      int narrow = 0;
      for (int m = env.group.memories - 1; m >= 0; m--)
        if (env.group.rows[m] < 1024 && env.group.columns(m) < 1024) narrow = m;
      request(narrow, 1'b0, env.group.rows[narrow], 3);
      request(narrow, 1'b1, env.group.columns(narrow), 4);
    end
    if (env.group.memories < 16) request(env.group.memories + 1, 1'b0, 1, 5);
    env.check_counters(0, 0, 0, 0, -1);
    env.expect_reg(SCR_REG_IRQ_STATUS, 32'h08, 32'h08, "IRQ_STATUS.REPAIR_FAIL");
  endtask
endclass

// ------------------------------------------------------------ init_chain
class hb_scr_init_chain extends hb_scr_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    env.random_chain(60);
  endfunction

  task body();
    bit [31:0] value;
    bit        done = 0;
    longint    updates = env.update_cycles.size();
    env.write_reg(SCR_REG_CTRL, 32'h4);
    env.read_reg(SCR_REG_STATUS, value);
    void'(env.sb.check(value[4] && value[11:8] == PHASE_INIT,
                       $sformatf("STATUS %h while INIT_CHAIN runs", value)));
    for (int k = 0; k < 200 && !done; k++) begin
      env.read_reg(SCR_REG_IRQ_STATUS, value);
      done = value[6];
      env.cycles(20);
    end
    void'(env.sb.check(done, "IRQ_STATUS.INIT_DONE not set"));
    void'(env.sb.check(env.update_cycles.size() == updates + 1, "INIT_CHAIN did not pulse one update"));
    env.expect_reg(SCR_REG_STATUS, 0, 32'h0000_0F16, "STATUS after INIT_CHAIN");
    for (int m = 0; m < env.group.memories; m++)
      foreach (env.alloc.segment[m][k]) env.alloc.segment[m][k] = 1'b0;
    // The repaired lines lost their data, so the memories are written again.
    for (int m = 0; m < env.group.memories; m++) env.fill_memory(m);
  endtask
endclass

// ---------------------------------------------------------- repair_latency
// Idle port: the chain request of a row repair and of a column repair is
// high for exactly the cycles the latency formula gives.
class hb_scr_repair_latency extends hb_scr_repair_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task measure(int m, int row, int mux, int bit_index, int kind);
    longint held;
    int     expected;
    repair_cell(m, row, mux, bit_index, 0, env.alloc.repairs + 1);
    void'(env.sb.check(env.alloc.last.kind == kind, "model kind differs"));
    held = env.request_fall - env.request_rise;
    expected = scr_repair_latency(env.group, m, kind, 1'b0, 0, env.group.spare_rows);
    $display("repair_latency: memory %0d %s repair, request held %0d cycles, formula %0d", m,
             kind == KIND_ROW ? "row" : "column", held, expected);
    void'(env.sb.check(held == expected, $sformatf(
          "memory %0d: chain request held %0d cycles, formula gives %0d", m, held, expected)));
  endtask

  // Memory 2 has no spare column in use and the column memory has no spare
  // row in use, so X is 0 and k is SPARE_ROWS.
  task body();
    measure(2, 70, 1, 3, KIND_ROW);
    measure(env.group.memories > 4 ? 3 : 1, 90, 1, 6, KIND_COLUMN);
  endtask
endclass

// ---------------------------------------------------------- update_window
// Writes to the copied line fill the mirror queue just before the update.
// The window holds ready low up to the strobe cycle only, at most 5 cycles
// for a row copy and 8 for a column copy.
class hb_scr_update_window extends hb_scr_repair_test;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  task window(int m, int row, int mux, int bit_index, bit column_kind, int bound);
    int     length = -1;
    int     updates = env.update_cycles.size();
    longint update;
    env.hard_cell(m, row, mux, bit_index);
    protect(m, row, mux);
    find_hard(m, row, mux, bit_index);
    void'(env.alloc.hard_cell(m, row, mux, bit_index));
    take_model_logs();
    void'(env.sb.check((env.alloc.last.kind == KIND_COLUMN) == column_kind, "model kind differs"));
    protect(m, row, mux, 0);
    env.agents[m].row_low   = column_kind ? 0 : row;
    env.agents[m].row_high  = column_kind ? env.group.rows[m] - 1 : row;
    env.agents[m].fixed_mux = column_kind ? mux : -1;
    env.agents[m].writes    = 100;
    env.agents[m].busy      = 70;
    wait_outcome(env.alloc.repairs, 400000);
    env.agents[m].busy = 0;
    env.agents[m].fixed_mux = -1;
    void'(env.sb.check(env.update_cycles.size() == updates + 1, "not exactly one update strobe"));
    if (env.update_cycles.size() <= updates) return;
    update = env.update_cycles[updates];
    foreach (env.agents[m].run_start[k])
      if (env.agents[m].run_start[k] <= update &&
          update < env.agents[m].run_start[k] + env.agents[m].run_length[k]) begin
        length = env.agents[m].run_length[k];
        void'(env.sb.check(env.agents[m].run_start[k] + length - 1 == update,
                           "ready not high in the cycle after the strobe"));
      end
    $display("update_window: memory %0d %s copy, ready low for %0d cycles up to the strobe", m,
             column_kind ? "column" : "row", length);
    void'(env.sb.check(length >= 1 && length <= bound,
                       $sformatf("update window of %0d cycles, bound %0d", length, bound)));
  endtask

  task body();
    window(0, 210, 4, 12, 1'b0, 5);
    window(env.group.memories > 4 ? 3 : 1, 33, 1, 4, 1'b1, 8);
  endtask
endclass

// ----------------------------------------------------------- sw_no_spare
// Software requests that find no free usable spare of their kind, in a
// memory without spare rows and in one whose spares are all in use. Each is
// logged NO_SPARE with the software bit.
class hb_scr_sw_no_spare extends hb_scr_sw_repair;
  int full = 0;
  int outcomes;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    for (int e = 0; e < env.group.sr[full]; e++)
      env.alloc.set_entry(full, KIND_ROW, e, 1'b1, 10 + 2 * e);
    for (int j = 0; j < env.group.sc[full]; j++)
      env.alloc.set_entry(full, KIND_COLUMN, j, 1'b1, 30 + 3 * j);
  endfunction

  task body();
    int no_rows = -1;
    for (int m = env.group.memories - 1; m >= 0; m--) if (env.group.sr[m] == 0) no_rows = m;
    void'(env.sb.check(no_rows >= 0, "group has a memory without spare rows"));
    env.configure(1'b0, 1'b1, 0, 64, 0);
    if (no_rows >= 0) no_spare_request(no_rows, 1'b0, env.group.rows[no_rows] > 251 ? 251 : 1);
    no_spare_request(full, 1'b0, 200);
    no_spare_request(full, 1'b1, env.group.columns(full) - 2);
    env.expect_reg(SCR_REG_IRQ_STATUS, 32'h08, 32'h08, "IRQ_STATUS.REPAIR_FAIL");
    env.check_counters(0, 0, 0, 0, -1);
  endtask

  task no_spare_request(int m, bit column_kind, int line);
    request(m, column_kind, line, ++outcomes);
    void'(env.sb.check(env.alloc.last.result == RESULT_NO_SPARE &&
                       (env.alloc.last.kind == KIND_COLUMN) == column_kind,
                       "model did not end the request with NO_SPARE"));
  endtask
endclass

// ------------------------------------------------------- sw_no_spare_bad
// Every spare of the requested kind fails its test, one SPARE_BAD entry
// each, and the request ends NO_SPARE with the software bit.
class hb_scr_sw_no_spare_bad extends hb_scr_sw_no_spare;
  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
  endfunction

  task body();
    int m = -1;
    for (int k = env.group.memories - 1; k > 0; k--)
      if (env.group.sr[k] > 0 && env.group.sc[k] > 0) m = k;
    void'(env.sb.check(m > 0, "group has a memory with both kinds of spare"));
    if (m < 0) return;
    env.configure(1'b0, 1'b1, 0, 64, 0);
    for (int e = 0; e < env.group.sr[m]; e++)
      env.spare_fault(m, AREA_ROW_CELL, e, (5 * e + 1) % env.group.columns(m));
    for (int j = 0; j < env.group.sc[m]; j++) env.spare_fault(m, AREA_COL_CELL, 7 + 11 * j, j);
    no_spare_request(m, 1'b0, 66);
    no_spare_request(m, 1'b1, 9);
    env.expect_reg(SCR_REG_IRQ_STATUS, 32'h88, 32'h88, "IRQ_STATUS.SPARE_BAD and REPAIR_FAIL");
    env.check_counters(0, 0, 0, 0, -1);
    env.check_bad_spares();
  endtask
endclass

// ------------------------------------------------------- hard_no_spare_bad
// Every spare of the memory fails its test under a hard cell with no flags.
// The free counts switch the preferred kind after each failure, so the last
// failed spare can be of the other kind than the one REPAIR_RESULT reports.
class hb_scr_hard_no_spare_bad extends hb_scr_repair_test;
  int m = -1;

  function new(hb_scr_env env);
    super.new(env);
  endfunction

  function void setup();
    for (int k = env.group.memories - 1; k > 0; k--)
      if (env.group.sr[k] > 0 && env.group.sc[k] > 0) m = k;
    if (m < 0) return;
    for (int e = 0; e < env.group.sr[m]; e++) env.alloc.set_entry(m, KIND_ROW, e, 1'b0, 0);
    for (int j = 0; j < env.group.sc[m]; j++) env.alloc.set_entry(m, KIND_COLUMN, j, 1'b0, 0);
  endfunction

  task body();
    void'(env.sb.check(m > 0, "group has a memory with both kinds of spare"));
    if (m < 0) return;
    for (int e = 0; e < env.group.sr[m]; e++)
      env.spare_fault(m, AREA_ROW_CELL, e, (5 * e + 1) % env.group.columns(m));
    for (int j = 0; j < env.group.sc[m]; j++) env.spare_fault(m, AREA_COL_CELL, 7 + 11 * j, j);
    repair_cell(m, 30, 1, 2, 30, 1);
    void'(env.sb.check(env.alloc.last.result == RESULT_NO_SPARE, "model found a spare"));
    $display("hard_no_spare_bad: memory %0d, model reports %0s line %0d and entry %0d", m,
             env.alloc.last.kind == KIND_COLUMN ? "column" : "row", env.alloc.last.line,
             env.alloc.last.entry);
    check_result();
    env.check_bad_spares();
    env.expect_reg(SCR_REG_IRQ_STATUS, 32'h88, 32'h88, "IRQ_STATUS.SPARE_BAD and REPAIR_FAIL");
    env.check_counters(0, -1, 0, 0, -1);
  endtask
endclass

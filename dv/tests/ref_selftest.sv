// =============================================================================
// ref_selftest.sv : directed and random checks of the reference model
// =============================================================================

module ref_selftest;
  import hb_ref_pkg::*;

  // The codes are narrow vectors and the test keeps them in int.
  /* verilator lint_off WIDTHEXPAND */
  // The pattern class serves this test only.
  /* verilator lint_off DECLFILENAME */
  // Class fields are set and read through handles, which the lint pass
  // does not follow.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */

  // =========================================================================
  // Fault pattern of one memory and the tests that read it
  // =========================================================================
  class ref_pattern;
    hb_ref_cfg cfg;
    int        memory;
    int        rows;
    int        columns;
    int        sr_m;
    int        sc_m;
    bit        order;

    // Cell faults, each with the read elements (bits 4:0) in which it fails
    int        main_fail[longint];
    int        srow_fail[longint];
    int        scol_fail[longint];
    int        xcell_fail[longint];

    // Faults of spares in use that the spare phases miss, as a coupling
    // fault triggered only by array traffic would be
    int        srow_late[longint];
    int        scol_late[longint];
    int        xcell_late[longint];

    bit        row_en              [];
    int        row_addr            [];
    bit        col_en              [];
    int        col_addr            [];

    localparam int READS = 5;
    localparam longint KEY = 65536;

    function new(hb_ref_cfg group, int index);
      cfg      = group;
      memory   = index;
      rows     = cfg.rows[memory];
      columns  = cfg.columns(memory);
      sr_m     = cfg.sr_m[memory];
      sc_m     = cfg.sc_m[memory];
      row_en   = new[sr_m];
      row_addr = new[sr_m];
      col_en   = new[sc_m];
      col_addr = new[sc_m];
    endfunction

    function bit spare_faults();
      return srow_fail.size() + scol_fail.size() + xcell_fail.size() + srow_late.size() +
          scol_late.size() + xcell_late.size() > 0;
    endfunction

    function int entry_of(bit en[], int addr[], int line);
      foreach (en[i]) if (en[i] && addr[i] == line) return i;
      return -1;
    endfunction

    // word key {element, row, mux}
    function longint word_key(int element, int row, int mux);
      return (longint'(element) * KEY + longint'(row)) * 16 + longint'(mux);
    endfunction

    function void add_bit(ref bit [127:0] words[longint], input int element_mask, int row,
                          int column);
      int mux;
      int b;
      if (cfg.interleave[memory]) begin
        mux = column % cfg.cm[memory];
        b   = column / cfg.cm[memory];
      end else begin
        mux = column / cfg.width[memory];
        b   = column % cfg.width[memory];
      end
      for (int e = 0; e < READS; e++) begin
        if (element_mask[e]) begin
          longint k = word_key(e, row, mux);
          if (!words.exists(k)) words[k] = '0;
          words[k][b] = 1'b1;
        end
      end
    endfunction

    // March C- reads: up, up, down, down, up
    function bit descending(int element);
      return element == 2 || element == 3;
    endfunction

    // Spare cells seen in the array phase through the segment
    function void add_spare_cells(ref bit [127:0] words[longint], input int srow[longint],
                                  int scol[longint], int xcell[longint], bit seg_row_en[],
                                  int seg_row_addr[], bit seg_col_en[], int seg_col_addr[]);
      foreach (srow[k]) begin
        int i = int'(k / KEY);
        int c = int'(k % KEY);
        if (i < sr_m && seg_row_en[i] && entry_of(seg_col_en, seg_col_addr, c) < 0)
          add_bit(words, srow[k], seg_row_addr[i], c);
      end
      foreach (scol[k]) begin
        int r = int'(k / 16);
        int j = int'(k % 16);
        if (j < sc_m && seg_col_en[j] && entry_of(seg_row_en, seg_row_addr, r) < 0)
          add_bit(words, scol[k], r, seg_col_addr[j]);
      end
      foreach (xcell[k]) begin
        int i = int'(k / 16);
        int j = int'(k % 16);
        if (i < sr_m && j < sc_m && seg_row_en[i] && seg_col_en[j])
          add_bit(words, xcell[k], seg_row_addr[i], seg_col_addr[j]);
      end
    endfunction

    // Runs the spare phases and the array phase against the segment given
    function void run(hb_ref_memory mem, bit seg_row_en[], int seg_row_addr[], bit seg_col_en[],
                      int seg_col_addr[]);
      bit [127:0] spare_words         [longint];
      bit [127:0] col_words           [longint];
      bit [127:0] array_words         [longint];
      int         cm = cfg.cm[memory];

      mem.begin_memory(seg_row_en, seg_row_addr, seg_col_en, seg_col_addr);

      // spare rows
      foreach (srow_fail[k]) add_bit(spare_words, srow_fail[k], int'(k / KEY), int'(k % KEY));
      for (int e = 0; e < READS; e++) begin
        for (int n = 0; n < sr_m * cm; n++) begin
          int     step = descending(e) ? sr_m * cm - 1 - n : n;
          int     i = order ? step / cm : step % sr_m;
          int     s = order ? step % cm : step / sr_m;
          longint k = word_key(e, i, s);
          if (spare_words.exists(k)) mem.spare_row_read(i, s, spare_words[k]);
        end
      end

      // spare columns, main rows then crossing rows
      foreach (scol_fail[k]) begin
        for (int e = 0; e < READS; e++) begin
          if (scol_fail[k][e]) begin
            longint w = word_key(e, int'(k / 16), 0);
            if (!col_words.exists(w)) col_words[w] = '0;
            col_words[w][int'(k%16)] = 1'b1;
          end
        end
      end
      foreach (xcell_fail[k]) begin
        for (int e = 0; e < READS; e++) begin
          if (xcell_fail[k][e]) begin
            longint w = word_key(e, rows + int'(k / 16), 0);
            if (!col_words.exists(w)) col_words[w] = '0;
            col_words[w][int'(k%16)] = 1'b1;
          end
        end
      end
      if (sc_m > 0)
        for (int e = 0; e < READS; e++) begin
          for (int n = 0; n < rows + sr_m; n++) begin
            int     r = descending(e) ? rows + sr_m - 1 - n : n;
            longint w = word_key(e, r, 0);
            if (col_words.exists(w))
              mem.spare_col_read(r < rows ? r : r - rows, r >= rows, col_words[w]);
          end
        end

      // array, through the segment
      foreach (main_fail[k]) begin
        int r = int'(k / KEY);
        int c = int'(k % KEY);
        if (entry_of(seg_row_en, seg_row_addr, r) < 0 && entry_of(seg_col_en, seg_col_addr, c) < 0)
          add_bit(array_words, main_fail[k], r, c);
      end
      add_spare_cells(array_words, srow_fail, scol_fail, xcell_fail, seg_row_en, seg_row_addr,
                      seg_col_en, seg_col_addr);
      add_spare_cells(array_words, srow_late, scol_late, xcell_late, seg_row_en, seg_row_addr,
                      seg_col_en, seg_col_addr);
      for (int e = 0; e < READS; e++) begin
        for (int n = 0; n < rows * cm; n++) begin
          int     step = descending(e) ? rows * cm - 1 - n : n;
          int     r = order ? step / cm : step % rows;
          int     s = order ? step % cm : step / rows;
          longint k = word_key(e, r, s);
          if (array_words.exists(k)) mem.array_read(r, s, array_words[k]);
        end
      end
      mem.finish();
    endfunction

    function void run_captured(hb_ref_memory mem);
      run(mem, row_en, row_addr, col_en, col_addr);
    endfunction
  endclass

  int checks;
  int failures;
  int show;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 40) $display("ERROR %s", what);
    end
  endfunction

  function automatic void check_text(string got, string expected, string what);
    check(got == expected, $sformatf("%s: got '%s', expected '%s'", what, got, expected));
  endfunction

  // -------------------------------------------------------------- word helpers
  function automatic void word(hb_ref_collector fc, int row, int c0, int c1 = -1, int c2 = -1,
                               int c3 = -1);
    int cols[$];
    if (c0 >= 0) cols.push_back(c0);
    if (c1 >= 0) cols.push_back(c1);
    if (c2 >= 0) cols.push_back(c2);
    if (c3 >= 0) cols.push_back(c3);
    if (cols.size() > fc.Sc) begin
      cols.delete();
      fc.fault_word(row, fc.Sc + 1, cols);
    end else fc.fault_word(row, cols.size(), cols);
  endfunction

  function automatic void wide(hb_ref_collector fc, int row);
    int none[$];
    fc.fault_word(row, fc.Sc + 1, none);
  endfunction

  function automatic string lines_text(hb_ref_analyzer ra);
    string text = "";
    foreach (ra.line_row[n]) begin
      text = {
        text, n == 0 ? "" : " ", $sformatf("%s%0d", ra.line_row[n] ? "r" : "c", ra.line_addr[n])
      };
    end
    return text;
  endfunction

  function automatic void expect_analysis(hb_ref_collector fc, bit found, int assignment,
                                          string lines, string what);
    hb_ref_analyzer ra = new(fc.Sr, fc.Sc);
    ra.run(fc);
    check(ra.found == found, $sformatf("%s: found %0d", what, ra.found));
    if (found && ra.found) begin
      check(ra.assignment == assignment, $sformatf(
            "%s: assignment %0d, expected %0d", what, ra.assignment, assignment));
      check_text(lines_text(ra), lines, {what, " lines"});
    end
    check(ra.form_mismatches == 0, {what, ": closed form and walk differ"});
  endfunction

  // The walk of the taken assignment meets exactly these shared lines.
  function automatic void expect_shared(hb_ref_collector fc, int column, int row,
                                        int cross_column, int cross_row, int exhausted,
                                        string what);
    hb_ref_analyzer ra = new(fc.Sr, fc.Sc);
    int             want[HB_REF_SHARES] = '{column, row, cross_column, cross_row, exhausted};
    ra.run(fc);
    for (int n = 0; n < HB_REF_SHARES; n++)
      check(ra.shared[n] == want[n], $sformatf(
            "%s: %0d spills met a shared %s line, expected %0d", what, ra.shared[n],
            share_name(n), want[n]));
  endfunction

  // Feasible by counting every uncovered spill as a line of its own
  function automatic bit count_rule_at(hb_ref_collector fc, int a);
    hb_ref_analyzer ra = new(fc.Sr, fc.Sc);
    int             uncovered = 0;
    int             free_lines = 0;
    if (ra.rejected(fc, a)) return 1'b0;
    for (int k = 0; k < fc.slots; k++) begin
      if (fc.slot_kind[k] == KIND_EMPTY) free_lines++;
      if (fc.rspill_valid[k] && !ra.rspill_covered(fc, a, k)) uncovered++;
      if (fc.cspill_valid[k] && !ra.cspill_covered(fc, a, k)) uncovered++;
    end
    return uncovered <= free_lines;
  endfunction

  function automatic bit count_rule_finds(hb_ref_collector fc);
    for (int a = 0; a < (1 << fc.slots); a++) if (count_rule_at(fc, a)) return 1'b1;
    return 1'b0;
  endfunction

  // Faults in order, as (row, column) pairs
  function automatic void faults(hb_ref_collector fc, int cells[$]);
    for (int k = 0; k + 1 < cells.size(); k += 2) word(fc, cells[k], cells[k+1]);
  endfunction

  // Three faults down one column: pivot, column spill, early column
  function automatic void early_column(hb_ref_collector fc, int row, int column);
    for (int k = 0; k < 3; k++) word(fc, row + k, column);
  endfunction

  function automatic hb_ref_cfg custom_cfg(int sr, int sc, int r, int c);
    hb_ref_cfg cfg = new();
    cfg.Sr       = sr;
    cfg.Sc       = sc;
    cfg.R        = r;
    cfg.C        = c;
    cfg.memories = 2;
    cfg.set_memory(0, 64, 4, 16, 1'b1, sr, sc);
    cfg.set_memory(1, 64, 4, 8, 1'b0, sr, sc);
    return cfg;
  endfunction

  // =========================================================================
  // Directed collector and analyzer cases
  // =========================================================================
  task automatic directed_collector();
    hb_ref_collector fc;
    hb_ref_collector saved;

    // single fault
    fc = new(3, 3);
    word(fc, 5, 7);
    check_text(fc.to_string(), "P(5,7) | - | - | - | - | -", "single fault");
    expect_analysis(fc, 1, 7, "r5", "single fault");

    // shared row, then early row and early column
    fc = new(3, 3);
    word(fc, 5, 7);
    word(fc, 5, 9);
    check_text(fc.to_string(), "P(5,7) rs=9 | - | - | - | - | -", "row spill");
    word(fc, 5, 7);
    word(fc, 5, 9);
    word(fc, 5, 7, 9);
    check_text(fc.to_string(), "P(5,7) rs=9 | - | - | - | - | -", "repeated faults dropped");
    word(fc, 5, 12);
    check_text(fc.to_string(), "PR(5,7) | - | - | - | - | -", "early row");
    word(fc, 5, 3);
    check_text(fc.to_string(), "PR(5,7) | - | - | - | - | -", "covered row dropped");
    word(fc, 8, 7);
    check_text(fc.to_string(), "PR(5,7) cs=8 | - | - | - | - | -", "column spill of PIVOT_R");
    word(fc, 9, 7);
    check_text(fc.to_string(), "PR(5,7) | LC(7) | - | - | - | -", "early column from EMPTY");
    word(fc, 2, 7);
    check_text(fc.to_string(), "PR(5,7) | LC(7) | - | - | - | -", "covered column dropped");
    expect_analysis(fc, 1, 13, "r5 c7", "early allocations");

    // the same three faults in one word
    fc = new(3, 3);
    word(fc, 5, 7, 9, 12);
    check_text(fc.to_string(), "PR(5,7) | - | - | - | - | -", "three-bit word");

    // full rows until the rows run out
    fc = new(3, 3);
    wide(fc, 2);
    check_text(fc.to_string(), "LR(2) | - | - | - | - | -", "full row");
    wide(fc, 4);
    wide(fc, 6);
    wide(fc, 2);
    check_text(fc.to_string(), "LR(2) | LR(4) | LR(6) | - | - | -", "full rows");
    wide(fc, 8);
    check_text(fc.to_string(), "LR(2) | LR(4) | LR(6) | - | - | - ! EXHAUSTED", "rows exhausted");
    word(fc, 9, 9);
    check_text(fc.to_string(), "LR(2) | LR(4) | LR(6) | - | - | - ! EXHAUSTED", "after abort");

    // full column
    fc = new(3, 3);
    word(fc, 1, 4);
    word(fc, 2, 4);
    check_text(fc.to_string(), "P(1,4) cs=2 | - | - | - | - | -", "column spill");
    word(fc, 2, 4);
    word(fc, 1, 4);
    check_text(fc.to_string(), "P(1,4) cs=2 | - | - | - | - | -", "repeated column spill dropped");
    word(fc, 3, 4);
    check_text(fc.to_string(), "PC(1,4) | - | - | - | - | -", "early column");
    word(fc, 6, 4);
    word(fc, 1, 9);
    check_text(fc.to_string(), "PC(1,4) rs=9 | - | - | - | - | -", "row spill of PIVOT_C");
    expect_analysis(fc, 1, 14, "c4 c9", "full column");

    // pivot overflow
    fc = new(2, 2);
    for (int k = 0; k < 4; k++) word(fc, k, k);
    check_text(fc.to_string(), "P(0,0) | P(1,1) | P(2,2) | P(3,3)", "four pivots");
    word(fc, 4, 4);
    check_text(fc.to_string(), "P(0,0) | P(1,1) | P(2,2) | P(3,3) ! OVERFLOW", "overflow");

    // must-repair test counts only uncovered columns
    fc = new(3, 3);
    word(fc, 0, 2);
    word(fc, 1, 2);
    word(fc, 4, 2);
    check_text(fc.to_string(), "PC(0,2) | - | - | - | - | -", "column 2 covered");
    word(fc, 6, 2, 5, 9);
    check_text(fc.to_string(), "PC(0,2) | P(6,5) rs=9 | - | - | - | -", "two uncovered of three");
    word(fc, 7, 3, 5, 11);
    check_text(fc.to_string(), "PC(0,2) | P(6,5) rs=9 | LR(7) | - | - | -", "must-repair row");

    // pointers
    fc = new(3, 3);
    word(fc, 0, 0);
    word(fc, 0, 5);
    check_text(fc.to_string(), "P(0,0) rs=5 | - | - | - | - | -", "spill without pointer");
    word(fc, 3, 5);
    check_text(fc.to_string(), "P(0,0) rs=5@1 | P(3,5) | - | - | - | -", "pointer from new pivot");
    word(fc, 3, 0);
    check_text(fc.to_string(), "P(0,0) rs=5@1 | P(3,5) rs=0@0 | - | - | - | -",
               "pointer at spill write");
    word(fc, 0, 8);
    check_text(fc.to_string(), "PR(0,0) | P(3,5) rs=0@0 | - | - | - | -",
               "pointer kept when its slot changes kind");
    word(fc, 7, 5);
    word(fc, 7, 9);
    check_text(fc.to_string(), "PR(0,0) | P(3,5) rs=0@0 cs=7@2 | P(7,9) | - | - | -",
               "column spill pointer from new pivot");
    word(fc, 7, 0);
    check_text(fc.to_string(), "PR(0,0) | P(3,5) rs=0@0 cs=7@2 | P(7,9) rs=0@0 | - | - | -",
               "row spill on a PIVOT_R column points to it");
    expect_analysis(fc, 1, 7, "r0 r3 r7", "pointers");

    // in use, rule 2 and the word test
    fc = new(3, 3);
    begin
      hb_ref_spare_log log = new(3, 3);
      bit row_en[] = '{1'b1, 1'b0, 1'b0};
      int row_addr[] = '{3, 0, 0};
      bit col_en[] = '{1'b1, 1'b0, 1'b0};
      int col_addr[] = '{6, 0, 0};
      fc.seed(3, 3, row_en, row_addr, col_en, col_addr, log);
    end
    check_text(fc.to_string(), "FR(3) | FC(6) | - | - | - | -", "in-use seeding");
    word(fc, 3, 10);
    check_text(fc.to_string(), "FR(3) | FC(6) | LC(10) | - | - | -", "in-use row");
    word(fc, 12, 6);
    check_text(fc.to_string(), "FR(3) | FC(6) | LC(10) | LR(12) | - | -", "in-use column");
    word(fc, 9, 6, 7, 8);
    check_text(fc.to_string(), "FR(3) | FC(6) | LC(10) | LR(12) | LR(9) | -",
               "in-use column counts as uncovered");
    saved = fc.copy();
    check_text(saved.diff(fc), "", "copy and diff");
    expect_analysis(saved, 1, 25, "c10 r12 r9", "in use");
    word(fc, 3, 6);
    check_text(fc.to_string(), "FR(3) | FC(6) | LC(10) | LR(12) | LR(9) | - ! IN_USE",
               "in-use crossing");
    check(saved.diff(fc) != "", "diff sees the abort");

    fc = new(3, 3);
    begin
      hb_ref_spare_log log = new(3, 3);
      bit row_en[] = '{1'b1, 1'b0, 1'b0};
      int row_addr[] = '{3, 0, 0};
      bit col_en[] = '{1'b0, 1'b0, 1'b0};
      int col_addr[] = '{0, 0, 0};
      fc.seed(3, 3, row_en, row_addr, col_en, col_addr, log);
    end
    wide(fc, 3);
    check_text(fc.to_string(), "FR(3) | - | - | - | - | - ! IN_USE", "forced row in use");

    // early allocation without an EMPTY slot fails
    fc = new(2, 2);
    word(fc, 0, 0);
    word(fc, 1, 0);
    word(fc, 2, 0);
    word(fc, 0, 1);
    word(fc, 5, 5);
    word(fc, 6, 6);
    word(fc, 7, 7);
    check_text(fc.to_string(), "PC(0,0) rs=1 | P(5,5) | P(6,6) | P(7,7)", "slots full");
    word(fc, 0, 2);
    check_text(fc.to_string(), "PC(0,0) rs=1 | P(5,5) | P(6,6) | P(7,7) ! EXHAUSTED",
               "early row without EMPTY");

    // early allocations falling back to the other line
    fc = new(2, 2);
    wide(fc, 0);
    wide(fc, 1);
    word(fc, 5, 5);
    word(fc, 5, 7);
    word(fc, 5, 9);
    check_text(fc.to_string(), "LR(0) | LR(1) | P(5,5) rs=7 | LC(9)", "early row falls back");
    fc = new(2, 2);
    for (int k = 0; k < 3; k++) word(fc, k, 0);
    for (int k = 3; k < 6; k++) word(fc, k, 1);
    check_text(fc.to_string(), "PC(0,0) | PC(3,1) | - | -", "two early columns");
    word(fc, 6, 6);
    word(fc, 7, 6);
    check_text(fc.to_string(), "PC(0,0) | PC(3,1) | LR(6) | LR(7)",
               "no column left, words take rows");
    expect_analysis(fc, 1, 12, "c0 c1 r6 r7", "columns spent");
    word(fc, 8, 6);
    check_text(fc.to_string(), "PC(0,0) | PC(3,1) | LR(6) | LR(7) ! EXHAUSTED", "rows spent too");

    // walk
    fc = new(2, 2);
    word(fc, 1, 1);
    word(fc, 1, 5);
    word(fc, 7, 1);
    check_text(fc.to_string(), "P(1,1) rs=5 cs=7 | - | - | -", "two spills");
    expect_analysis(fc, 1, 3, "r1 r7", "walk takes a row");
    word(fc, 3, 3);
    expect_analysis(fc, 1, 3, "r1 r3 c1", "walk falls back to a column");

    // no solution
    fc = new(2, 2);
    word(fc, 0, 0);
    word(fc, 0, 1);
    word(fc, 1, 0);
    word(fc, 2, 2);
    word(fc, 2, 3);
    word(fc, 3, 2);
    word(fc, 4, 4);
    check_text(fc.to_string(), "P(0,0) rs=1 cs=1 | P(2,2) rs=3 cs=3 | P(4,4) | -", "L shapes");
    expect_analysis(fc, 0, 0, "", "no solution");
  endtask

  // =========================================================================
  // Shared lines, worked by hand at Sr = Sc = 3
  // =========================================================================
  // Counting every uncovered spill as a line of its own, the first, second
  // and fourth cases have no repair and the third takes a later assignment.
  // In the last two no free line of the shared kind is left.
  task automatic directed_shared();
    hb_ref_collector fc;

    // Two row spills on column 5. Rows are exhausted, so assignment 7 leaves
    // both pivots as columns and one free column, which the first spill
    // takes and the second finds taken.
    fc = new(3, 3);
    wide(fc, 10);
    wide(fc, 11);
    wide(fc, 12);
    faults(fc, '{0, 0, 0, 5, 1, 1, 1, 5});
    check_text(fc.to_string(), "LR(10) | LR(11) | LR(12) | P(0,0) rs=5 | P(1,1) rs=5 | -",
               "shared column state");
    check(!count_rule_finds(fc), "shared column: the spill count finds nothing");
    expect_analysis(fc, 1, 7, "r10 r11 r12 c0 c1 c5", "shared column");
    expect_shared(fc, 1, 0, 0, 0, 0, "shared column");

    // Two column spills on row 5. Three early columns fix the assignment
    // to 35, with one free row for row 5.
    fc = new(3, 3);
    faults(fc, '{0, 0, 1, 1, 5, 0, 5, 1});
    early_column(fc, 20, 100);
    early_column(fc, 23, 101);
    early_column(fc, 26, 102);
    check_text(fc.to_string(),
               "P(0,0) cs=5 | P(1,1) cs=5 | PC(20,100) | PC(23,101) | PC(26,102) | -",
               "shared row state");
    check(!count_rule_finds(fc), "shared row: the spill count finds nothing");
    expect_analysis(fc, 1, 35, "r0 r1 c100 c101 c102 r5", "shared row");
    expect_shared(fc, 0, 1, 0, 0, 0, "shared row");

    // The row spill of slot 3 lies on the column of pivot 2 and points to
    // it. With slot 2 a row, the row spill and slot 2's column spill both
    // need column 7, which the only free column covers.
    fc = new(3, 3);
    wide(fc, 10);
    wide(fc, 11);
    faults(fc, '{0, 7, 1, 1, 1, 7, 2, 7});
    early_column(fc, 20, 100);
    check_text(fc.to_string(), "LR(10) | LR(11) | P(0,7) cs=2 | P(1,1) rs=7@2 | PC(20,100) | -",
               "cross column state");
    check(!count_rule_at(fc, 7) && count_rule_at(fc, 35),
          "cross column: the spill count takes assignment 35");
    expect_analysis(fc, 1, 7, "r10 r11 r0 c1 c100 c7", "cross column");
    expect_shared(fc, 0, 0, 1, 0, 0, "cross column");

    // The column spill of slot 2 at (6,1) points to PIVOT_C slot 1 through
    // row 6. Assignments 13, 21 and 25 run out of lines. In 28 the row
    // spill of slot 0 takes the free column 3, the row spill of slot 1
    // finds no column left and takes row 6, and the column spill lies on it.
    fc = new(3, 3);
    faults(fc, '{1, 4, 2, 4, 6, 0, 1, 3, 3, 1, 0, 5, 5, 0, 3, 3, 6, 7, 2, 0, 6, 1});
    check_text(fc.to_string(),
               "P(1,4) rs=3 cs=2 | PC(6,0) rs=7 | P(3,1) rs=3 cs=6@1 | P(0,5) | - | -",
               "cross row state");
    check(!count_rule_finds(fc), "cross row: the spill count finds nothing");
    expect_analysis(fc, 1, 28, "c4 c0 r3 r0 r6 c3", "cross row");
    expect_shared(fc, 0, 0, 0, 1, 0, "cross row");

    // Both PIVOT_C slots hold a row spill on column 50, but every column is
    // fixed, so each spill takes a free row of its own.
    fc = new(3, 3);
    early_column(fc, 20, 100);
    word(fc, 20, 50);
    early_column(fc, 23, 101);
    word(fc, 23, 50);
    early_column(fc, 26, 102);
    word(fc, 0, 0);
    check_text(fc.to_string(), "PC(20,100) rs=50 | PC(23,101) rs=50 | PC(26,102) | LR(0) | - | -",
               "column exhausted state");
    expect_analysis(fc, 1, 56, "c100 c101 c102 r0 r20 r23", "column exhausted");
    expect_shared(fc, 0, 0, 0, 0, 2, "column exhausted");

    // One free row fewer and the same spills have no repair.
    fc = new(3, 3);
    early_column(fc, 20, 100);
    word(fc, 20, 50);
    early_column(fc, 23, 101);
    word(fc, 23, 50);
    early_column(fc, 26, 102);
    word(fc, 0, 0);
    word(fc, 1, 1);
    check_text(fc.to_string(),
               "PC(20,100) rs=50 | PC(23,101) rs=50 | PC(26,102) | LR(0) | LR(1) | -",
               "column exhausted, one row");
    expect_analysis(fc, 0, 0, "", "column exhausted, one row");
  endtask

  // =========================================================================
  // Closed form against the walk on random collector states
  // =========================================================================
  // Every assignment that is not rejected is tried, not only up to the first
  // feasible one.
  task automatic closed_form_cases(int count);
    int assignments = 0;
    int feasible = 0;
    int differ = 0;
    for (int t = 0; t < count; t++) begin
      int              size = t % 3 == 0 ? 2 : t % 3 == 1 ? 3 : 5;
      hb_ref_collector fc = new(size, size);
      hb_ref_analyzer  ra = new(size, size);
      int              span = 3 + $urandom_range(6);
      int              words = 2 + $urandom_range(6 * size);
      #1;
      for (int w = 0; w < words; w++) begin
        int r = $urandom_range(span - 1);
        int roll = $urandom_range(19);
        if (roll == 0) wide(fc, r + 20);
        else if (roll == 1) word(fc, r, $urandom_range(span - 1), $urandom_range(span - 1) + span);
        else if (roll == 2) early_column(fc, r + 40, $urandom_range(span - 1) + 2 * span);
        else word(fc, r, $urandom_range(span - 1));
      end
      if (fc.aborted) continue;
      for (int a = 0; a < (1 << fc.slots); a++) begin
        bit by_walk;
        if (ra.rejected(fc, a)) continue;
        assignments++;
        by_walk = ra.walk(fc, a);
        if (by_walk) feasible++;
        if (by_walk != ra.closed_form(fc, a)) begin
          differ++;
          check(1'b0, $sformatf("closed form %0d, walk %0d at assignment %0d of %s",
                                !by_walk, by_walk, a, fc.to_string()));
        end
      end
    end
    $display("closed form: %0d assignments of %0d collector states, %0d feasible, %0d differ",
             assignments, count, feasible, differ);
    check(assignments > 0 && feasible > 0 && feasible < assignments, "closed form cases ran");
  endtask

  // =========================================================================
  // Directed seeding cases
  // =========================================================================
  task automatic directed_seeding();
    hb_ref_collector fc;
    hb_ref_spare_log log;
    bit              no_en  [];
    int              no_addr[];

    // bad spare in use
    fc  = new(2, 2);
    log = new(2, 2);
    log.row_cell(0, 3);
    log.row_cell(0, 4);
    begin
      bit row_en  [] = '{1'b1, 1'b0};
      int row_addr[] = '{2, 0};
      bit col_en  [] = '{1'b0, 1'b0};
      int col_addr[] = '{0, 0};
      fc.seed(2, 2, row_en, row_addr, col_en, col_addr, log);
    end
    check_text(fc.to_string(), "FR(2) | - | - | - ! BAD_IN_USE", "multi spare row in use");

    // one-line spare in use with no column left
    fc  = new(2, 2);
    log = new(2, 2);
    log.row_cell(0, 3);
    log.row_cell(0, 3);
    begin
      bit row_en  [] = '{1'b1, 1'b0};
      int row_addr[] = '{2, 0};
      bit col_en  [] = '{1'b1, 1'b1};
      int col_addr[] = '{1, 5};
      fc.seed(2, 2, row_en, row_addr, col_en, col_addr, log);
    end
    check_text(fc.to_string(), "FR(2) | FC(1) | FC(5) | - ! BAD_IN_USE", "forced column exhausted");

    // one-line spare in use, column free
    fc = new(2, 2);
    begin
      bit row_en  [] = '{1'b1, 1'b0};
      int row_addr[] = '{2, 0};
      bit col_en  [] = '{1'b1, 1'b0};
      int col_addr[] = '{1, 0};
      fc.seed(2, 2, row_en, row_addr, col_en, col_addr, log);
    end
    check_text(fc.to_string(), "FR(2) | FC(1) | LC(3) | -", "forced column");

    // and the same column already in use
    fc = new(2, 2);
    begin
      bit row_en  [] = '{1'b1, 1'b0};
      int row_addr[] = '{2, 0};
      bit col_en  [] = '{1'b1, 1'b0};
      int col_addr[] = '{3, 0};
      fc.seed(2, 2, row_en, row_addr, col_en, col_addr, log);
    end
    check_text(fc.to_string(), "FR(2) | FC(3) | - | -", "failing cell under an in-use column");

    // two WEAK rows on one column
    fc  = new(2, 2);
    log = new(2, 2);
    log.row_cell(0, 3);
    log.row_cell(1, 3);
    fc.seed(2, 2, no_en, no_addr, no_en, no_addr, log);
    check_text(fc.to_string(), "LC(3) | - | - | -", "WEAK_R becomes LINE_C");
    begin
      bit row_en  [] = '{1'b0, 1'b0};
      int row_addr[] = '{0, 0};
      bit col_en  [] = '{1'b1, 1'b1};
      int col_addr[] = '{1, 5};
      fc.seed(2, 2, row_en, row_addr, col_en, col_addr, log);
    end
    check_text(fc.to_string(), "FC(1) | FC(5) | WR(0,3) | NR(1)", "no column left for WEAK_R");
    expect_analysis(fc, 1, 12, "", "WEAK_R discarded");

    // absent spares
    fc  = new(3, 3);
    log = new(3, 3);
    fc.seed(1, 2, no_en, no_addr, no_en, no_addr, log);
    check_text(fc.to_string(), "NR(1) | NR(2) | NC(2) | - | - | -", "absent spares");

    // WEAK overflow
    fc  = new(2, 2);
    log = new(2, 2);
    log.row_cell(0, 1);
    log.row_cell(1, 2);
    log.col_cell(0, 3);
    log.col_cell(1, 4);
    fc.seed(2, 2, no_en, no_addr, no_en, no_addr, log);
    check_text(fc.to_string(), "WR(0,1) | WR(1,2) | WC(3,0) | WC(4,1)", "four WEAK slots");
    expect_analysis(fc, 1, 3, "", "four WEAK slots");
    begin
      bit row_en  [] = '{1'b0, 1'b0};
      int row_addr[] = '{0, 0};
      bit col_en  [] = '{1'b1, 1'b0};
      int col_addr[] = '{7, 0};
      log.col_multi[0] = 1'b0;
      fc.seed(2, 2, row_en, row_addr, col_en, col_addr, log);
    end
    check_text(fc.to_string(), "FC(7) | WR(0,1) | WR(1,2) | LR(3) ! OVERFLOW", "WEAK overflow");
  endtask

  // =========================================================================
  // Directed session cases through hb_ref_memory
  // =========================================================================
  task automatic directed_memory();
    hb_ref_cfg    cfg;
    hb_ref_memory mem;
    hb_ref_check  chk;
    bit           no_en  [];
    int           no_addr[];

    // column mapping with and without interleave
    cfg = custom_cfg(3, 3, 6, 6);
    mem = new(cfg, 0);
    mem.array_read(3, 2, 128'h22);
    check_text(mem.fc.to_string(), "P(3,6) rs=22 | - | - | - | - | -", "interleaved columns");
    mem.finish();
    check_text(mem.result_text(), "REPAIRED r3", "interleaved result");
    check_text(mem.segment_text(), "rows 3 - - cols - - -", "interleaved segment");
    mem = new(cfg, 1);
    mem.array_read(3, 2, 128'h22);
    check_text(mem.fc.to_string(), "P(3,17) rs=21 | - | - | - | - | -", "plain columns");
    mem.array_read(4, 0, 128'hF);
    check_text(mem.fc.to_string(), "P(3,17) rs=21 | LR(4) | - | - | - | -", "wide word");
    mem.array_read(4, 1, 128'h1);
    check(mem.failing_words == 3, "failing words");

    // seeding with WEAK slots and a crossing cell
    mem = new(cfg, 0);
    begin
      bit row_en  [] = '{1'b1, 1'b0, 1'b0};
      int row_addr[] = '{20, 0, 0};
      bit col_en  [] = '{1'b0, 1'b1, 1'b0};
      int col_addr[] = '{0, 30, 0};
      mem.begin_memory(row_en, row_addr, col_en, col_addr);
    end
    mem.spare_row_read(0, 1, 128'h2);
    mem.spare_row_read(1, 1, 128'h4);
    mem.spare_row_read(1, 1, 128'h4);
    mem.spare_col_read(11, 1'b0, 128'h1);
    mem.spare_col_read(11, 1'b0, 128'h1);
    mem.spare_col_read(0, 1'b1, 128'h4);
    mem.finish();
    check_text(mem.fc.to_string(), "FR(20) | FC(30) | NC(2) | LC(5) | WR(1,9) | WC(11,0)",
               "seeding passes");
    check(mem.ra.assignment == 49, $sformatf("seeding assignment %0d", mem.ra.assignment));
    check_text(mem.result_text(), "REPAIRED c5 r11", "seeding result");
    check(mem.unusable_row == 16'h2 && mem.unusable_col == 16'h4, $sformatf(
          "unusable %0h %0h", mem.unusable_row, mem.unusable_col));
    check_text(mem.segment_text(), "rows 20 - 11 cols 5 30 -", "seeding segment");
    check(mem.rows_enabled == 2 && mem.cols_enabled == 2, "enabled counts");
    chk = new();
    chk.check_memory(mem);
    check(chk.failures() == 0 && chk.checks > 10, "seeding case sound");

    // formal build: crossing, multi, WEAK pivots and a stored spill
    cfg = hb_ref_cfg::formal_build();
    mem = new(cfg, 0);
    mem.spare_row_read(0, 1, 128'h2);
    mem.spare_col_read(4, 1'b0, 128'h1);
    mem.spare_col_read(5, 1'b0, 128'h1);
    mem.spare_col_read(6, 1'b0, 128'h2);
    mem.spare_col_read(1, 1'b1, 128'h2);
    mem.array_read(6, 1, 128'h2);
    check_text(mem.fc.to_string(), "NR(1) | NC(0) | WR(0,3) | WC(6,1) rs=3@2", "formal seeding");
    mem.finish();
    check(mem.ra.assignment == 9, $sformatf("formal assignment %0d", mem.ra.assignment));
    check_text(mem.result_text(), "REPAIRED c3 r6", "formal result");
    check(mem.unusable_row == 16'h2 && mem.unusable_col == 16'h1, "formal unusable");
    check_text(mem.segment_text(), "rows 6 - cols - 3", "formal segment");

    // the WEAK_C row taken by an early allocation
    mem = new(cfg, 0);
    mem.spare_row_read(0, 1, 128'h2);
    mem.spare_col_read(4, 1'b0, 128'h1);
    mem.spare_col_read(5, 1'b0, 128'h1);
    mem.spare_col_read(6, 1'b0, 128'h2);
    mem.spare_col_read(1, 1'b1, 128'h2);
    mem.array_read(6, 1, 128'h2);
    mem.array_read(6, 0, 128'h1);
    check_text(mem.fc.to_string(), "NR(1) | NC(0) | WR(0,3) | LR(6)", "WEAK_C becomes LINE_R");
    mem.finish();
    check_text(mem.result_text(), "REPAIRED c3 r6", "WEAK_C early result");

    // An unused spare column that failed in one row sits in slot 0, which the
    // first assignment makes a row, so the good main row is repaired.
    mem = new(cfg, 0);
    mem.spare_col_read(6, 1'b0, 128'h1);
    mem.finish();
    check_text(mem.fc.to_string(), "WC(6,0) | - | - | -", "lone WEAK_C");
    check_text(mem.result_text(), "REPAIRED r6", "lone WEAK_C result");

    // abort stops the collection
    mem = new(cfg, 0);
    for (int k = 0; k < 5; k++) mem.array_read(k, k % 2, 128'h1 << (k / 2));
    mem.array_read(7, 0, 128'h1);
    mem.finish();
    check_text(mem.result_text(), "UNREPAIRABLE/OVERFLOW", "overflow result");
    check_text(mem.segment_text(), "rows - - cols - -", "segment unchanged");
    check(mem.fc.words == 5 && mem.failing_words == 6, "reads after the abort are ignored");

    // bad spare in use
    mem = new(cfg, 1);
    begin
      bit row_en  [] = '{1'b0, 1'b1};
      int row_addr[] = '{0, 5};
      mem.begin_memory(row_en, row_addr, no_en, no_addr);
    end
    mem.spare_row_read(1, 0, 128'h3);
    mem.array_read(2, 0, 128'h1);
    mem.finish();
    check_text(mem.result_text(), "UNREPAIRABLE/BAD_IN_USE", "bad spare in use");
    check_text(mem.segment_text(), "rows - 5 cols - -", "bad spare segment");

    // no solution
    mem = new(cfg, 1);
    mem.array_read(0, 0, 128'h3);
    mem.array_read(1, 0, 128'h1);
    mem.array_read(2, 0, 128'h4);
    mem.array_read(2, 0, 128'h8);
    mem.array_read(3, 0, 128'h4);
    mem.array_read(4, 1, 128'h1);
    mem.finish();
    check_text(mem.fc.to_string(), "P(0,0) rs=1 cs=1 | P(2,2) rs=3 cs=3 | P(4,4) | -",
               "no-solution collection");
    check_text(mem.result_text(), "UNREPAIRABLE/NO_SOLUTION", "no-solution result");
    chk = new();
    begin
      hb_ref_bnb bnb = chk.solver_for(mem);
      check(!bnb.find_repair(), "solver agrees there is no repair");
    end

    // nothing failed
    mem = new(cfg, 0);
    mem.finish();
    check_text(mem.result_text(), "PASS", "clean memory");

    // test-only counting
    mem = new(cfg, 0);
    mem.array_read(0, 0, 128'h1);
    mem.array_read(0, 1, 128'h1);
    mem.finish_test_only();
    check(mem.state == RES_FAILED && mem.failing_words == 2, "test-only result");

    // the checker itself must catch a bad repair
    mem = new(cfg, 0);
    mem.array_read(2, 0, 128'h1);
    mem.finish();
    mem.row_addr[0] = 3;
    chk = new();
    chk.check_memory(mem);
    check(chk.failures() > 0, "checker flags an uncovered cell");
  endtask

  // =========================================================================
  // March program decoding and sessions without operations
  // =========================================================================
  task automatic directed_program();
    hb_ref_program march = new();
    hb_ref_cfg     cfg = hb_ref_cfg::large_build();
    hb_ref_cfg     small_cfg = hb_ref_cfg::small_build();
    hb_ref_memory  mem;
    hb_ref_check   chk;
    bit [31:0]     words[HB_MCODE_WORDS];

    // March C- after reset
    check(march.elements == 6 && march.reads == 5 && march.writes == 5, $sformatf(
          "March C-: %0d elements, %0d reads, %0d writes", march.elements, march.reads,
          march.writes));
    check_text(march.to_string(),
               "{up(w0); up(r0,w1); up(r1,w0); down(r0,w1); down(r1,w0); up(r0)}",
               "March C- elements");
    check(march.session_addresses(cfg, 12, 1'b0) == 207, "memory 12 addresses of a session");
    check(march.session_addresses(cfg, 12, 1'b1) == 128, "memory 12 addresses in test-only mode");
    check(march.session_addresses(cfg, 3, 1'b0) == 2048 + 1024, "memory 3 without spare rows");
    check(march.session_addresses(small_cfg, 3, 1'b0) == 1024 + 64, "small build memory 3");
    check(march.session_operations(cfg, 12, 1'b0) == 2070, "memory 12 operations");

    // An ending element first: the program is empty whatever follows it.
    words = '{32'h0000_FFF1, 32'h00C4, 32'h0064, 32'h00C5, 32'h0065, 32'h0002, 0, 0, 0, 0, 0,
              0, 0, 0, 0, 0};
    march.decode(words);
    check(march.empty() && march.reads == 0 && march.writes == 0, "empty program");
    check_text(march.to_string(), "{}", "empty program elements");
    for (int m = 0; m < cfg.memories; m++) begin
      check(march.session_operations(cfg, m, 1'b0) == 0, $sformatf("memory %0d operations", m));
      check(march.session_operations(cfg, m, 1'b1) == 0,
            $sformatf("memory %0d operations in test-only mode", m));
    end

    // count 7 runs six operations, and noise after the ending element is not read
    words = '{32'h0000_001E, 32'h0000_A5AF, 32'h0000_0000, 32'h0000_FFFE, 0, 0, 0, 0, 0, 0, 0,
              0, 0, 0, 0, 0};
    march.decode(words);
    check(march.elements == 2 && march.count[1] == 6, "count 7 taken as 6");
    check_text(march.to_string(), "{up(w0,r0,r0,r0,r0,r0); down(r1,r1,w0,w0,r1,r1)}",
               "count 7 and noise elements");

    // A memory without a single operation: the spare log stays clear, the
    // seeding takes the captured entries alone and the analysis adds nothing.
    cfg = custom_cfg(3, 3, 6, 6);
    mem = new(cfg, 0);
    begin
      bit row_en  [] = '{1'b1, 1'b0, 1'b1};
      int row_addr[] = '{20, 0, 7};
      bit col_en  [] = '{1'b0, 1'b1, 1'b0};
      int col_addr[] = '{0, 30, 0};
      mem.begin_memory(row_en, row_addr, col_en, col_addr);
    end
    mem.finish();
    check_text(mem.fc.to_string(), "FR(20) | FR(7) | FC(30) | - | - | -", "seeding alone");
    check_text(mem.result_text(), "PASS", "fused entries, no operation");
    check_text(mem.segment_text(), "rows 20 - 7 cols - 30 -", "segment kept");
    check(mem.rows_enabled == 2 && mem.cols_enabled == 1 && mem.failing_words == 0,
          "enabled counts kept");
    chk = new();
    chk.check_memory(mem);
    check(chk.failures() == 0, "no-operation case sound");

    // A spare in use is never read, so it cannot fail its test.
    cfg = hb_ref_cfg::formal_build();
    mem = new(cfg, 1);
    begin
      bit row_en  [] = '{1'b0, 1'b1};
      int row_addr[] = '{0, 5};
      bit no_en   [];
      int no_addr [];
      mem.begin_memory(row_en, row_addr, no_en, no_addr);
    end
    mem.finish();
    check_text(mem.result_text(), "PASS", "spare in use, no operation");
    check_text(mem.segment_text(), "rows - 5 cols - -", "spare in use segment");
  endtask

  // =========================================================================
  // Solver against brute force
  // =========================================================================
  function automatic int brute_force(hb_ref_bnb bnb);
    int rows_list [$];
    int cols_list [$];
    int best = -1;
    foreach (bnb.cell_row[k]) begin
      int r = bnb.cell_row[k];
      int c = bnb.cell_col[k];
      bit have = 1'b0;
      foreach (rows_list[n]) if (rows_list[n] == r) have = 1'b1;
      if (!have && !bnb.used_row.exists(r)) rows_list.push_back(r);
      have = 1'b0;
      foreach (cols_list[n]) if (cols_list[n] == c) have = 1'b1;
      if (!have && !bnb.used_col.exists(c)) cols_list.push_back(c);
    end
    for (int rm = 0; rm < (1 << rows_list.size()); rm++) begin
      if ($countones(rm) > bnb.rows_free) continue;
      for (int cmask = 0; cmask < (1 << cols_list.size()); cmask++) begin
        bit ok = 1'b1;
        int size = $countones(rm) + $countones(cmask);
        if ($countones(cmask) > bnb.cols_free) continue;
        if (best >= 0 && size >= best) continue;
        foreach (bnb.cell_row[k]) begin
          bit covered = 1'b0;
          foreach (rows_list[n]) if (rm[n] && rows_list[n] == bnb.cell_row[k]) covered = 1'b1;
          foreach (cols_list[n]) if (cmask[n] && cols_list[n] == bnb.cell_col[k]) covered = 1'b1;
          if (!covered) ok = 1'b0;
        end
        if (ok) best = size;
      end
    end
    return best;
  endfunction

  task automatic solver_cases(int count);
    int agree = 0;
    int repairable = 0;
    for (int t = 0; t < count; t++) begin
      hb_ref_bnb bnb = new();
      int        cells = 1 + $urandom_range(9);
      int        size = 3 + $urandom_range(3);
      int        expected;
      bit        solved;
      string     what;
      // Released class objects are freed only between time steps.
      #1;
      bnb.set_spares($urandom_range(3), $urandom_range(3));
      if ($urandom_range(3) == 0) bnb.add_used_row($urandom_range(size - 1));
      if ($urandom_range(3) == 0) bnb.add_used_col($urandom_range(size - 1));
      for (int k = 0; k < cells; k++) begin
        bnb.add_cell($urandom_range(size - 1), $urandom_range(size - 1));
      end
      expected = brute_force(bnb);
      solved   = bnb.find_repair();
      check(bnb.complete, "solver ran out of nodes");
      what = $sformatf("solver case %0d (%s)", t, bnb.to_string());
      check(solved == (expected >= 0), $sformatf("%s: %0d, brute %0d", what, solved, expected));
      if (solved && expected >= 0) begin
        bit all = 1'b1;
        check(bnb.best_count == expected, $sformatf(
              "solver case %0d: %0d spares, brute %0d", t, bnb.best_count, expected));
        check(
            bnb.best_rows.size() <= bnb.rows_free && bnb.best_cols.size() <= bnb.cols_free &&
                  bnb.best_rows.size() + bnb.best_cols.size() == bnb.best_count,
            $sformatf("solver case %0d: budget", t));
        foreach (bnb.best_rows[n]) if (bnb.used_row.exists(bnb.best_rows[n])) all = 1'b0;
        foreach (bnb.best_cols[n]) if (bnb.used_col.exists(bnb.best_cols[n])) all = 1'b0;
        foreach (bnb.cell_row[k]) begin
          bit covered = 1'b0;
          foreach (bnb.best_rows[n]) if (bnb.best_rows[n] == bnb.cell_row[k]) covered = 1'b1;
          foreach (bnb.best_cols[n]) if (bnb.best_cols[n] == bnb.cell_col[k]) covered = 1'b1;
          if (!covered) all = 1'b0;
        end
        check(all, $sformatf("solver case %0d: returned repair does not hold", t));
      end
      if (solved == (expected >= 0)) agree++;
      if (expected >= 0) repairable++;
    end
    $display("solver: %0d tiny cases, %0d repairable, %0d agree with brute force", count,
             repairable, agree);
  endtask

  // =========================================================================
  // Random sessions
  // =========================================================================
  localparam int KINDS = 4;  // uniform, clustered, incremental, failing spares
  int    runs        [KINDS];
  int    sound_ok    [KINDS];
  int    exact       [KINDS];
  int    solver_yes  [KINDS];
  int    model_yes   [KINDS];
  int    misses      [KINDS];
  int    spill_count [KINDS];
  int    extra_spares[KINDS];
  int    reason_count[    8];
  string miss_list   [    $];

  function automatic hb_ref_cfg random_cfg();
    hb_ref_cfg cfg;
    int        pick = $urandom_range(2);
    if (pick == 0) cfg = hb_ref_cfg::formal_build();
    else if (pick == 1) cfg = hb_ref_cfg::small_build();
    else cfg = hb_ref_cfg::large_build();
    if (pick == 0) cfg.set_memory(0, 8, 2, 4, 1'($urandom_range(1)), 2, 2);
    else begin
      int cm = 2 << $urandom_range(2);
      cfg.set_memory(0, 8 << $urandom_range(3), cm, 4 << $urandom_range(2), 1'($urandom_range(1)),
                     $urandom_range(7) == 0 ? $urandom_range(cfg.Sr) : cfg.Sr, $urandom_range(7
                     ) == 0 ? $urandom_range(cfg.Sc) : cfg.Sc);
    end
    return cfg;
  endfunction

  function automatic int read_mask();
    return $urandom_range(1) != 0 ? 31 : 1 + $urandom_range(30);
  endfunction

  function automatic void add_main(ref_pattern p, int r, int c);
    p.main_fail[longint'(r)*ref_pattern::KEY+longint'(c)] = read_mask();
  endfunction

  function automatic ref_pattern random_pattern(hb_ref_cfg cfg, int kind);
    ref_pattern p = new(cfg, 0);
    int         limit = 4 * (cfg.Sr + cfg.Sc);
    int         faults = 1 + $urandom_range(limit - 1);
    p.order = 1'($urandom_range(1));

    if (kind == 1) begin
      // clustered along a few lines
      int left = faults;
      while (left > 0) begin
        int r = $urandom_range(p.rows - 1);
        int c = $urandom_range(p.columns - 1);
        int n = 1 + $urandom_range(left > 6 ? 5 : left - 1);
        int shape = $urandom_range(2);
        for (int k = 0; k < n; k++) begin
          if (shape == 0) add_main(p, r, $urandom_range(p.columns - 1));
          else if (shape == 1) add_main(p, $urandom_range(p.rows - 1), c);
          else add_main(p, (r + $urandom_range(2)) % p.rows, (c + $urandom_range(2)) % p.columns);
        end
        left -= n;
      end
    end else
      for (int k = 0; k < faults; k++) begin
        add_main(p, $urandom_range(p.rows - 1), $urandom_range(p.columns - 1));
      end

    if (kind >= 2) begin
      // earlier repairs on distinct lines
      for (int i = 0; i < p.sr_m; i++) begin
        if ($urandom_range(2) == 0) begin
          int r = $urandom_range(p.rows - 1);
          if (p.entry_of(p.row_en, p.row_addr, r) < 0) begin
            p.row_en[i]   = 1'b1;
            p.row_addr[i] = r;
          end
        end
      end
      for (int j = 0; j < p.sc_m; j++) begin
        if ($urandom_range(2) == 0) begin
          int c = $urandom_range(p.columns - 1);
          if (p.entry_of(p.col_en, p.col_addr, c) < 0) begin
            p.col_en[j]   = 1'b1;
            p.col_addr[j] = c;
          end
        end
      end
    end

    if (kind == 3) begin
      int spare_faults = 1 + $urandom_range(3);
      for (int k = 0; k < spare_faults; k++) begin
        int where = $urandom_range(2);
        if (where == 0 && p.sr_m > 0)
          p.srow_fail[longint'($urandom_range(
              p.sr_m-1
          ))*ref_pattern::KEY+longint'($urandom_range(
              p.columns-1
          ))] = read_mask();
        else if (where == 1 && p.sc_m > 0)
          p.scol_fail[longint'($urandom_range(
              p.rows-1
          ))*16+longint'($urandom_range(
              p.sc_m-1
          ))] = read_mask();
        else if (p.sr_m > 0 && p.sc_m > 0 && $urandom_range(3) == 0)
          p.xcell_fail[longint'($urandom_range(
              p.sr_m-1
          ))*16+longint'($urandom_range(
              p.sc_m-1
          ))] = read_mask();
      end

      // late faults land on spares in use only, since the repair never
      // reaches an unused spare's cells
      if ($urandom_range(2) == 0) begin
        int i = $urandom_range(p.sr_m > 0 ? p.sr_m - 1 : 0);
        int j = $urandom_range(p.sc_m > 0 ? p.sc_m - 1 : 0);
        int where = $urandom_range(2);
        bit row_used = i < p.sr_m && p.row_en[i];
        bit col_used = j < p.sc_m && p.col_en[j];
        if (where == 0 && row_used)
          p.srow_late[longint'(i)*ref_pattern::KEY+longint'($urandom_range(
              p.columns-1
          ))] = read_mask();
        else if (where == 1 && col_used)
          p.scol_late[longint'($urandom_range(p.rows-1))*16+longint'(j)] = read_mask();
        else if (row_used && col_used) p.xcell_late[longint'(i)*16+longint'(j)] = read_mask();
      end
    end
    return p;
  endfunction

  task automatic random_sessions(int count);
    for (int t = 0; t < count; t++) begin
      int           kind = t % KINDS;
      hb_ref_cfg    cfg = random_cfg();
      ref_pattern   p = random_pattern(cfg, kind);
      hb_ref_memory mem = new(cfg, 0);
      hb_ref_check  chk = new();
      bit           exact_case = !p.spare_faults();
      bit           repaired;

      #1;
      p.run_captured(mem);
      runs[kind]++;
      if (t == show) begin
        hb_ref_bnb bnb = chk.solver_for(mem);
        void'(bnb.find_repair());
        $display("session %0d: Sr(m)=%0d Sc(m)=%0d rows=%0d columns=%0d order=%0d", t, p.sr_m,
                 p.sc_m, p.rows, p.columns, p.order);
        $display("  solver: %s, optimum %0d", bnb.to_string(), bnb.best_count);
        $display("  collector: %s", mem.fc.to_string());
        $display("  result: %s, %s", mem.result_text(), mem.segment_text());
      end
      reason_count[mem.reason]++;
      repaired = mem.state == RES_REPAIRED || mem.state == RES_PASS;

      // soundness against what was observed
      chk.check_memory(mem);
      foreach (chk.errors[n]) check(1'b0, $sformatf("session %0d: %s", t, chk.errors[n]));

      // the repair applied and the test run again
      if (repaired) begin
        hb_ref_memory again = new(cfg, 0);
        p.run(again, mem.row_en, mem.row_addr, mem.col_en, mem.col_addr);
        check(again.failing_words == 0, $sformatf(
              "session %0d: %0d words fail after the repair", t, again.failing_words));
        if (again.failing_words == 0 && chk.errors.size() == 0) sound_ok[kind]++;
      end else if (chk.errors.size() == 0) sound_ok[kind]++;

      // the optimal solver, exact when no spare failed
      if (exact_case) begin
        hb_ref_bnb bnb = chk.solver_for(mem);
        void'(bnb.find_repair());
        check(bnb.complete, $sformatf("session %0d: solver incomplete", t));
        exact[kind]++;
        chk.check_against(mem, bnb);
        foreach (chk.errors[n]) check(1'b0, $sformatf("session %0d: %s", t, chk.errors[n]));
        if (bnb.repairable) solver_yes[kind]++;
        if (repaired) model_yes[kind]++;
        if (repaired && bnb.repairable) begin
          int lines = mem.line_row.size();
          check(lines >= bnb.best_count, $sformatf(
                "session %0d: %0d lines beat the optimum %0d", t, lines, bnb.best_count));
          extra_spares[kind] += lines - bnb.best_count;
        end
        if (!repaired && bnb.repairable) begin
          bit by_count = mem.reason == WHY_NO_SOLUTION && mem.ra.found_by_lines(mem.fc);
          misses[kind]++;
          if (by_count) spill_count[kind]++;
          if (miss_list.size() < 40) begin
            string why = reason_name(mem.reason);
            string text;
            int    cells = bnb.cell_row.size();
            text = $sformatf("  session %0d (Sr=%0d Sc=%0d, %0d cells): %s", t, cfg.Sr, cfg.Sc,
                             cells, why);
            if (by_count) text = {text, " with an exact cover of the spills"};
            miss_list.push_back($sformatf("%s, optimum %0d", text, bnb.best_count));
          end
        end
      end
    end
  endtask

  task automatic report_random();
    string names[KINDS] = '{"uniform", "clustered", "incremental", "failing spares"};
    int    repairable = 0;
    int    repaired = 0;
    int    by_count = 0;
    $display("random sessions, per kind: runs, sound, exact cases, repairable by the solver,");
    $display("  repaired by the model, misses, misses that an exact cover of the spills repairs,");
    $display("  extra spares");
    for (int k = 0; k < KINDS; k++) begin
      $display("  %-14s %5d %5d %5d %5d %5d %4d %4d %5d", names[k], runs[k], sound_ok[k], exact[k],
               solver_yes[k], model_yes[k], misses[k], spill_count[k], extra_spares[k]);
      repairable += solver_yes[k];
      repaired += model_yes[k];
      by_count += spill_count[k];
    end
    $display("  results: none %0d, overflow %0d, exhausted %0d, in use %0d,",
             reason_count[WHY_NONE], reason_count[WHY_OVERFLOW], reason_count[WHY_EXHAUSTED],
             reason_count[WHY_IN_USE]);
    $display("    bad in use %0d, no solution %0d", reason_count[WHY_BAD_IN_USE],
             reason_count[WHY_NO_SOLUTION]);
    if (repairable > 0)
      $display(
          "  repaired %0d of %0d repairable (%0.4f), %0d misses with an exact cover of the spills",
          repaired,
          repairable,
          real'(repaired) / real'(repairable),
          by_count
      );
    if (miss_list.size() > 0) begin
      $display("  first misses:");
      foreach (miss_list[n]) $display("%s", miss_list[n]);
    end
  endtask

  // =========================================================================
  // Main
  // =========================================================================
  int seed;
  int sessions;
  int solver_count;
  int closed_count;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("show=%d", show)) show = -1;
    if (!$value$plusargs("sessions=%d", sessions)) sessions = 4000;
    if (!$value$plusargs("solver=%d", solver_count)) solver_count = 2000;
    if (!$value$plusargs("closed=%d", closed_count)) closed_count = 3000;
    void'($urandom(seed));

    directed_collector();
    directed_shared();
    directed_seeding();
    directed_memory();
    directed_program();
    $display("directed: %0d checks, %0d failures", checks, failures);

    solver_cases(solver_count);
    closed_form_cases(closed_count);
    random_sessions(sessions);
    report_random();

    $display("%0d checks, %0d failures", checks, failures);
    if (failures == 0 && checks > 0) $display("PASS ref_selftest");
    else $display("FAIL ref_selftest");
    $finish;
  end

  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on WIDTHEXPAND */
endmodule

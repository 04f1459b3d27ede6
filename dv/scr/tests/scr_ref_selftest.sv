// =============================================================================
// scr_ref_selftest.sv : hand-computed checks of the reference model
// =============================================================================

module scr_ref_selftest;
  import hb_scr_ref_pkg::*;

  int failures = 0;
  int widths[7] = '{4, 8, 16, 32, 40, 64, 128};

  task automatic expect_equal(string what, longint observed, longint expected);
    if (observed != expected) begin
      $display("selftest mismatch: %s observed %0h expected %0h", what, observed, expected);
      failures++;
    end
  endtask

  // ------------------------------------------------------------ W = 8 code
  // Four data bits take the weight-3 columns 0111, 1011, 1101 and 1110 in
  // that order, so the check bits are
  //   c0 = d0 ^ d1 ^ d2    c1 = d0 ^ d1 ^ d3
  //   c2 = d0 ^ d2 ^ d3    c3 = d1 ^ d2 ^ d3
  // and sit in word bits 4 to 7.
  task automatic code_w8();
    scr_decode_t decoded;

    expect_equal("r(8)", scr_check_bits(8), 4);
    expect_equal("column(8,0)", scr_column(8, 0), 'b0111);
    expect_equal("column(8,1)", scr_column(8, 1), 'b1011);
    expect_equal("column(8,2)", scr_column(8, 2), 'b1101);
    expect_equal("column(8,3)", scr_column(8, 3), 'b1110);
    expect_equal("column(8,4)", scr_column(8, 4), 'b0001);
    expect_equal("column(8,7)", scr_column(8, 7), 'b1000);

    // data 0001: c = 0111
    expect_equal("encode(8,1)", scr_encode(8, 'h1), 'h71);
    // data 0101: c0 = 0, c1 = 1, c2 = 0, c3 = 1
    expect_equal("encode(8,5)", scr_encode(8, 'h5), 'hA5);
    // data 1111: every check bit is the XOR of three ones
    expect_equal("encode(8,F)", scr_encode(8, 'hF), 'hFF);
    // data 0110: c0 = 0, c1 = 1, c2 = 1, c3 = 0
    expect_equal("encode(8,6)", scr_encode(8, 'h6), 'h66);
    expect_equal("encode(8,0)", scr_encode(8, 'h0), 'h00);

    // 0x71 with data bit 2 flipped: syndrome 1101, corrected at bit 2
    decoded = scr_decode(8, 'h75);
    expect_equal("syndrome 75", decoded.syndrome, 'b1101);
    expect_equal("class 75", decoded.kind, CLASS_CORRECTED);
    expect_equal("bit 75", decoded.bit_index, 2);
    expect_equal("fixed 75", decoded.fixed, 'h71);

    // 0x00 with check bit 3 flipped: syndrome 1000, corrected at bit 7
    decoded = scr_decode(8, 'h80);
    expect_equal("class 80", decoded.kind, CLASS_CORRECTED);
    expect_equal("bit 80", decoded.bit_index, 7);

    // 0x71 with bits 0 and 1 flipped: 0111 ^ 1011 = 1100, even weight
    decoded = scr_decode(8, 'h72);
    expect_equal("syndrome 72", decoded.syndrome, 'b1100);
    expect_equal("class 72", decoded.kind, CLASS_UNCORR);

    // 0xA5 is clean, and bits above W are ignored
    decoded = scr_decode(8, 'h3A5);
    expect_equal("class A5", decoded.kind, CLASS_CLEAN);
    expect_equal("fixed A5", decoded.fixed, 'hA5);
  endtask

  // ------------------------------------------------------------- other widths
  // r follows from 2^(r-1) >= W and the weight counts fill k exactly for
  // the power-of-two widths.
  task automatic code_widths();
    expect_equal("r(4)", scr_check_bits(4), 3);
    expect_equal("r(16)", scr_check_bits(16), 5);
    expect_equal("r(32)", scr_check_bits(32), 6);
    expect_equal("r(40)", scr_check_bits(40), 7);
    expect_equal("r(64)", scr_check_bits(64), 7);
    expect_equal("r(72)", scr_check_bits(72), 8);
    expect_equal("r(128)", scr_check_bits(128), 8);
    expect_equal("column(4,0)", scr_column(4, 0), 'b111);
    expect_equal("encode(4,1)", scr_encode(4, 'h1), 'hF);

    // W = 16: ten weight-3 columns, then 11111 for data bit 10
    expect_equal("column(16,0)", scr_column(16, 0), 'b00111);
    expect_equal("column(16,9)", scr_column(16, 9), 'b11100);
    expect_equal("column(16,10)", scr_column(16, 10), 'b11111);
    expect_equal("column(16,11)", scr_column(16, 11), 'b00001);

    // Every single flip of a random codeword is corrected at its own bit,
    // and a double flip is never clean.
    foreach (widths[w]) begin
      int width = widths[w];
      for (int trial = 0; trial < 20; trial++) begin
        scr_word_t   data = {$urandom, $urandom, $urandom, $urandom};
        scr_word_t   word = scr_encode(width, data);
        int          first = $urandom_range(width - 1);
        int          second = (first + 1 + $urandom_range(width - 2)) % width;
        scr_decode_t decoded = scr_decode(width, word);
        expect_equal($sformatf("clean W=%0d", width), decoded.kind, CLASS_CLEAN);
        word[first] = !word[first];
        decoded = scr_decode(width, word);
        expect_equal($sformatf("single W=%0d", width), decoded.bit_index, first);
        expect_equal($sformatf("single fixed W=%0d", width), decoded.fixed,
                     scr_encode(width, data));
        word[second] = !word[second];
        decoded = scr_decode(width, word);
        expect_equal($sformatf("double W=%0d", width), decoded.kind, CLASS_UNCORR);
      end
    end
  endtask

  // ----------------------------------------------------------- allocation
  // Memory 0 of the small group has three spare rows and three spare columns
  // of nine address bits each.
  task automatic allocation();
    hb_scr_group       group = new("small");
    hb_scr_alloc_model alloc = new(group);
    hb_scr_group       wide = new("large");
    int                column;

    expect_equal("large width 1", wide.width[1], 72);
    expect_equal("large rows 0", wide.rows[0], 1024);
    expect_equal("large spare rows 3", wide.sr[3], 0);

    expect_equal("small columns 0", group.columns(0), 512);
    expect_equal("small column_of interleave", group.column_of(0, 3, 5), 5 * 8 + 3);
    expect_equal("small column_of plain", group.column_of(1, 2, 7), 2 * 40 + 7);
    expect_equal("small segment 3", group.segment_bits(3), 3 * 10);

    alloc.repair_enable = 1;

    // no history, equal free counts: spare row 0
    void'(alloc.hard_cell(0, 10, 0, 7));
    column = group.column_of(0, 0, 7);
    expect_equal("first kind", alloc.last.kind, KIND_ROW);
    expect_equal("first entry", alloc.last.entry, 0);
    expect_equal("first line", alloc.row_line(0, 0), 10);
    expect_equal("first log", scr_log_pack(alloc.logs[$]), {LOG_REPAIR, 4'd0, 10'd10, 10'd0, 4'd0});

    // same column, another row: history prefers a column
    void'(alloc.hard_cell(0, 20, 0, 7));
    expect_equal("second kind", alloc.last.kind, KIND_COLUMN);
    expect_equal("second line", alloc.col_line(0, 0), column);
    expect_equal("second log", scr_log_pack(alloc.logs[$]),
                 {LOG_REPAIR, 4'd0, 10'd0, 10'(column), 4'b1000});

    // row 10 and that column are both repaired: crossing cell
    void'(alloc.hard_cell(0, 10, 0, 7));
    expect_equal("crossing", alloc.last.result, RESULT_NO_SPARE);
    expect_equal("crossing log", alloc.logs[$].detail, 4);
    expect_equal("crossing kind", alloc.last.kind, KIND_ROW);
    expect_equal("crossing line", alloc.last.line, 10);
    expect_equal("crossing entry", alloc.last.entry, 0);

    // row 10 repaired, a new column: column fixed
    void'(alloc.hard_cell(0, 10, 1, 0));
    expect_equal("fixed column", alloc.last.kind, KIND_COLUMN);
    expect_equal("fixed column entry", alloc.last.entry, 1);

    // a bad spare row 1 is skipped after its test fails
    alloc.spare_faults.push_back('{0, AREA_ROW_CELL, 1, 33});
    void'(alloc.hard_cell(0, 40, 2, 3));
    expect_equal("bad row log", alloc.logs[$-1].kind, LOG_SPARE_BAD);
    expect_equal("bad row bits", alloc.bad_spares(0), 32'h2);
    expect_equal("after bad row", alloc.last.entry, 2);

    // software request for a line that has an entry is refused
    alloc.software_request(0, 1'b0, 40);
    expect_equal("refused", alloc.last.result, RESULT_REFUSED);
    expect_equal("refused log", alloc.logs[$].detail, WHY_ENTRY_EXISTS);

    // no row spare left, software row request gets NO_SPARE
    alloc.software_request(0, 1'b0, 41);
    expect_equal("software no spare", alloc.last.result, RESULT_NO_SPARE);
    expect_equal("software no spare log", alloc.logs[$].detail, 2);
    expect_equal("software no spare entry", alloc.last.entry, 0);
    expect_equal("software no spare line", alloc.last.line, 41);

    // memory 3 has no spare rows: a cell goes to a column
    void'(alloc.hard_cell(3, 5, 4, 1));
    expect_equal("memory 3 kind", alloc.last.kind, KIND_COLUMN);

    // every spare of memory 1 fails: the free counts alternate the kind,
    // column 2 fails last and the row that is preferred then has no spare
    for (int e = 0; e < group.sr[1]; e++) alloc.spare_faults.push_back('{1, AREA_ROW_CELL, e, 3});
    for (int j = 0; j < group.sc[1]; j++) alloc.spare_faults.push_back('{1, AREA_COL_CELL, 9, j});
    void'(alloc.hard_cell(1, 30, 1, 2));
    expect_equal("all bad result", alloc.last.result, RESULT_NO_SPARE);
    expect_equal("all bad kind", alloc.last.kind, KIND_ROW);
    expect_equal("all bad line", alloc.last.line, 30);
    expect_equal("all bad entry", alloc.last.entry, 2);
    expect_equal("all bad bits", alloc.bad_spares(1), 32'h0703);
    expect_equal("all bad log", alloc.logs[$].detail, 0);
    expect_equal("all bad last test", alloc.logs[$-1].detail, 8 | 2);
  endtask

  initial begin
    code_w8();
    code_widths();
    allocation();
    if (failures == 0) $display("PASS ref_selftest");
    else $display("FAIL ref_selftest: %0d mismatches", failures);
    $finish;
  end
endmodule

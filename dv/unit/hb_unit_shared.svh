// =============================================================================
// hb_unit_shared.svh : directed shared-line cases
// =============================================================================

// The patterns of hb_ref_shared_case on the memory that the top-level tests
// use, read by the three r0 elements of March C- in column-fast order.
class hb_unit_shared;
  hb_unit_bench bench;
  hb_ref_cfg    cfg;
  int           memory;
  int           cases;
  int           failures;

  // up r0, down r0, up r0
  localparam int PASSES = 3;

  function new(hb_unit_bench bench, hb_ref_cfg cfg);
    this.bench = bench;
    this.cfg   = cfg;
    memory     = cfg.Sr == 5 ? 12 : 0;
  endfunction

  function hb_unit_case make(hb_ref_shared_case pattern, int index);
    hb_unit_case tc = new(cfg.Sr, cfg.Sc);
    bit [127:0]  word_bits[longint];
    longint      keys     [$];
    tc.index  = index;
    tc.memory = memory;
    tc.sr_m   = cfg.sr_m[memory];
    tc.sc_m   = cfg.sc_m[memory];
    foreach (pattern.cell_row[k]) begin
      int     c = hb_ref_shared_case::column(cfg, memory, pattern.cell_col[k]);
      int     s = cfg.interleave[memory] ? c % cfg.cm[memory] : c / cfg.width[memory];
      int     b = cfg.interleave[memory] ? c / cfg.cm[memory] : c % cfg.width[memory];
      longint key = longint'(pattern.cell_row[k]) * 16 + s;
      tc.cell_row.push_back(pattern.cell_row[k]);
      tc.cell_col.push_back(c);
      if (!word_bits.exists(key)) word_bits[key] = '0;
      word_bits[key][b] = 1'b1;
    end
    foreach (word_bits[key]) keys.push_back(key);
    for (int pass = 0; pass < PASSES; pass++) begin
      if (pass == 1) keys.reverse();
      foreach (keys[n]) begin
        int cols[$];
        int s = int'(keys[n] % 16);
        for (int b = 0; b < cfg.width[memory]; b++)
          if (word_bits[keys[n]][b]) cols.push_back(cfg.column_of(memory, s, b));
        if (cols.size() > cfg.Sc) begin
          cols.delete();
          tc.add_word(int'(keys[n] / 16), cfg.Sc + 1, cols, 1'b0);
        end else tc.add_word(int'(keys[n] / 16), cols.size(), cols, 1'b0);
      end
      if (pass == 1) keys.reverse();
    end
    tc.words[$].last = 1'b1;
    return tc;
  endfunction

  function void check(hb_unit_case tc, bit ok, string what);
    if (ok) return;
    failures++;
    bench.fail(tc, what, "", "");
  endfunction

  task automatic run();
    hb_unit_outcome out = new();
    bench.gap_percent     = 0;
    bench.ready_percent   = 100;
    bench.start_delay_max = 0;
    bench.abort_percent   = 0;
    for (int kind = 0; kind < HB_REF_SHARES; kind++) begin
      hb_ref_shared_case pattern = hb_ref_shared_case::make(kind, cfg.Sr);
      hb_unit_case       tc = make(pattern, kind);
      hb_ref_collector   fc = tc.seeded();
      hb_ref_analyzer    ra = new(cfg.Sr, cfg.Sc);
      hb_ref_bnb         bnb = new();
      bit                covered = 1'b1;

      foreach (tc.words[n]) fc.fault_word(tc.words[n].row, tc.words[n].count, tc.words[n].cols);
      ra.run(fc);
      foreach (tc.cell_row[k]) bnb.add_cell(tc.cell_row[k], tc.cell_col[k]);
      bnb.set_spares(tc.sr_m, tc.sc_m);
      void'(bnb.find_repair());

      bench.run_case(tc, out);
      cases++;
      foreach (tc.cell_row[k]) begin
        bit hit = 1'b0;
        foreach (out.line_row[n])
          if (out.line_addr[n] == (out.line_row[n] ? tc.cell_row[k] : tc.cell_col[k])) hit = 1'b1;
        covered &= hit;
      end
      $display("%s shared %s: %0d cells in %0d words, collector %s, lines %s, solver %0d lines",
               bench.tag, share_name(kind), tc.cell_row.size(), tc.words.size(), fc.to_string(),
               bench.lines_text(out.line_row, out.line_addr), bnb.best_count);
      check(tc, !out.mismatch, "hb_fc or hb_ra differs from the model");
      check(tc, bnb.complete && bnb.repairable, "optimal solver finds a repair");
      check(tc, ra.found && ra.shared[kind] > 0, $sformatf(
            "the model's walk meets a shared %s line", share_name(kind)));
      check(tc, out.repairable && covered, "reported repair covers every cell");
    end
  endtask
endclass

// =============================================================================
// hb_unit_compare.svh : random seeding and fault streams against the model
// =============================================================================

class hb_unit_compare;
  hb_unit_bench bench;
  hb_ref_cfg    cfg;
  int           Sr;
  int           Sc;
  int           R;
  int           C;

  // outcome tally
  int           seed_aborts[int];
  int           collect_aborts[int];
  int           repaired;
  int           with_lines;
  int           no_solution;
  int           ra_aborted;
  int           mismatches;
  int           resets;
  int           kind_cases          [12];
  int           walked;

  function new(hb_unit_bench bench, hb_ref_cfg cfg);
    this.bench = bench;
    this.cfg   = cfg;
    Sr         = cfg.Sr;
    Sc         = cfg.Sc;
    R          = cfg.R;
    C          = cfg.C;
  endfunction

  function int pick(int base, int span);
    return base + $urandom_range(span - 1);
  endfunction

  // Lines come from short ranges so that faults, spare logs and lines in
  // use meet on the same rows and columns.
  function hb_unit_case make(int index);
    hb_unit_case tc = new(Sr, Sc);
    int row_span = $urandom_range(16, 3);
    int col_span = $urandom_range(16, Sc + 1);
    int row_base = $urandom_range((1 << R) - row_span);
    int col_base = $urandom_range((1 << C) - col_span);
    int use_percent = $urandom_range(3) == 0 ? 0 : $urandom_range(40);
    int fail_percent = $urandom_range(1) == 0 ? 0 : $urandom_range(50);
    int cross_percent = $urandom_range(3) == 0 ? $urandom_range(10) : 0;
    int words = $urandom_range(4 * (Sr + Sc));

    tc.index  = index;
    tc.memory = $urandom_range(cfg.memories - 1);
    tc.sr_m   = cfg.sr_m[tc.memory];
    tc.sc_m   = cfg.sc_m[tc.memory];

    // segment, distinct lines
    for (int i = 0; i < tc.sr_m; i++) begin
      if ($urandom_range(99) < use_percent) begin
        int r = pick(row_base, row_span);
        bit taken = 1'b0;
        for (int k = 0; k < i; k++) if (tc.row_en[k] && tc.row_addr[k] == r) taken = 1'b1;
        tc.row_en[i]   = !taken;
        tc.row_addr[i] = taken ? 0 : r;
      end
    end
    for (int j = 0; j < tc.sc_m; j++) begin
      if ($urandom_range(99) < use_percent) begin
        int c = pick(col_base, col_span);
        bit taken = 1'b0;
        for (int k = 0; k < j; k++) if (tc.col_en[k] && tc.col_addr[k] == c) taken = 1'b1;
        tc.col_en[j]   = !taken;
        tc.col_addr[j] = taken ? 0 : c;
      end
    end

    // spare log of the spares that exist
    for (int i = 0; i < tc.sr_m; i++) begin
      if ($urandom_range(99) < fail_percent) begin
        tc.log.row_cell(i, pick(col_base, col_span));
        if ($urandom_range(99) < 20) tc.log.row_cell(i, pick(col_base, col_span));
      end
      for (int j = 0; j < tc.sc_m; j++) begin
        if ($urandom_range(99) < cross_percent) tc.log.cross_cell(i, j);
      end
    end
    for (int j = 0; j < tc.sc_m; j++) begin
      if ($urandom_range(99) < fail_percent) begin
        tc.log.col_cell(j, pick(row_base, row_span));
        if ($urandom_range(99) < 20) tc.log.col_cell(j, pick(row_base, row_span));
      end
    end

    // fault words, some read again as a later element would
    for (int w = 0; w < words; w++) begin
      int count;
      int cols[$];
      int roll = $urandom_range(99);
      if (w > 0 && $urandom_range(99) < 25) begin
        hb_unit_word old = tc.words[$urandom_range(w-1)];
        tc.add_word(old.row, old.count, old.cols, 1'b0);
        continue;
      end
      count = roll < 50 ? 1 : roll < 75 ? 2 : roll < 90 ? $urandom_range(Sc, 1) : Sc + 1;
      if (count <= Sc) begin
        bit used[int];
        while (cols.size() < count) begin
          int c = pick(col_base, col_span);
          if (!used.exists(c)) begin
            used[c] = 1'b1;
            cols.push_back(c);
          end
        end
        cols.sort();
      end
      tc.add_word(pick(row_base, row_span), count, cols, 1'b0);
    end

    // the last word, or a bare end marker
    if (tc.words.size() > 0 && $urandom_range(1) == 0) tc.words[$].last = 1'b1;
    else begin
      int none[$];
      tc.add_word(0, 0, none, 1'b1);
    end
    return tc;
  endfunction

  // Each pattern draws from its own seed, so one can be rerun alone.
  task automatic run(int seed, int first, int patterns);
    hb_unit_outcome out = new();
    for (int p = first; p < first + patterns; p++) begin
      hb_unit_case tc;
      process::self().srandom(seed * 100_003 + p);
      tc                    = make(p);

      // handshake pressure varies from case to case
      bench.gap_percent     = $urandom_range(3) == 0 ? 0 : $urandom_range(60);
      bench.ready_percent   = $urandom_range(3) == 0 ? 100 : $urandom_range(90, 20);
      bench.start_delay_max = 2;
      bench.abort_percent   = 3;
      if ($urandom_range(99) < 2) bench.reset_cycle = bench.vif.cycle + $urandom_range(80, 1);
      bench.run_case(tc, out);

      if (out.ra_run) begin
        for (int kind = 0; kind < 12; kind++) if (out.kinds[kind]) kind_cases[kind]++;
        if (out.walk_lines > 0) walked++;
      end
      if (out.mismatch) mismatches++;
      else if (out.was_reset) resets++;
      else if (out.seed_aborted) begin
        if (!seed_aborts.exists(out.reason)) seed_aborts[out.reason] = 0;
        seed_aborts[out.reason]++;
      end else if (out.aborted) begin
        if (!collect_aborts.exists(out.reason)) collect_aborts[out.reason] = 0;
        collect_aborts[out.reason]++;
      end else if (out.ra_aborted) ra_aborted++;
      else if (out.repairable) begin
        repaired++;
        if (out.line_row.size() > 0) with_lines++;
      end else no_solution++;
    end
  endtask

  function void summary(string tag, int patterns);
    string text = "";
    foreach (seed_aborts[why]) begin
      text = {text, $sformatf(" seed-%s %0d", reason_name(why), seed_aborts[why])};
    end
    foreach (collect_aborts[why]) begin
      text = {text, $sformatf(" collect-%s %0d", reason_name(why), collect_aborts[why])};
    end
    $display(
        "%s: %0d patterns, repaired %0d (%0d with new lines), no solution %0d, analyzer aborted %0d,%s, reset %0d, mismatched %0d",
        tag, patterns, repaired, with_lines, no_solution, ra_aborted, text, resets, mismatches);
    text = "";
    for (int kind = 0; kind < 12; kind++) begin
      text = {text, $sformatf(" %s %0d", kind_name(kind), kind_cases[kind])};
    end
    $display("%s: analyses holding each kind:%s, walk used %0d", tag, text, walked);
  endfunction
endclass

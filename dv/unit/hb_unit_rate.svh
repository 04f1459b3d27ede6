// =============================================================================
// hb_unit_rate.svh : normalized repair rate over random repairable patterns
// =============================================================================

// Patterns are built on memory 0 of the build's default group, which has
// every spare. A pattern places its cells on a few random rows and columns,
// so that it has a repair, and it counts only when the optimal solver
// confirms one with all spares free.
class hb_unit_rate;
  hb_unit_bench bench;
  hb_ref_cfg    cfg;
  int           Sr;
  int           Sc;
  int           rows;
  int           columns;
  int           cm;
  int           width;
  bit           interleave;
  bit           clustered;
  bit           march;
  int           max_faults;

  // cluster window
  int           window_rows;
  int           window_cols;

  // per fault count
  int           patterns       [];
  int           repaired       [];
  int           total;
  int           total_repaired;
  int           mismatches;
  int           unsound;
  int           solver_dropped;
  string        misses         [$ ];
  int           miss_count;
  int           model_count    [3];
  int           word_count;

  localparam int MISS_LIMIT = 1000;

  // March C- reads: up r0, up r1, down r0, down r1, up r0
  localparam int READS = 5;
  localparam int DOWN_READS = 5'b01100;

  // Read elements in which a cell fails, by fault model
  localparam int STUCK_ONE = 5'b10101;
  localparam int STUCK_ZERO = 5'b01010;
  localparam int SLOW_FALL = 5'b10100;

  function new(hb_unit_bench bench, hb_ref_cfg cfg, bit clustered, bit march);
    this.bench     = bench;
    this.cfg       = cfg;
    this.clustered = clustered;
    this.march     = march;
    Sr             = cfg.Sr;
    Sc             = cfg.Sc;
    rows           = cfg.rows[0];
    columns        = cfg.columns(0);
    cm             = cfg.cm[0];
    width          = cfg.width[0];
    interleave     = cfg.interleave[0];
    max_faults     = 4 * (Sr + Sc);
    window_rows    = 16;
    window_cols    = 4 * cm;
    patterns       = new[max_faults + 1];
    repaired       = new[max_faults + 1];
    foreach (patterns[k]) begin
      patterns[k] = 0;
      repaired[k] = 0;
    end
  endfunction

  // --------------------------------------------------------------- cells
  function void make_cells(hb_unit_case tc, int faults);
    int line_count;
    int row_lines;
    int col_lines;
    int line_row   [$];  // address, -1 for a column line
    int line_col   [$];
    int weight     [$];
    int weight_sum;
    int row_base;
    int col_base;
    int row_span;
    int col_span;
    bit taken      [longint];

    row_lines = $urandom_range(Sr);
    col_lines = $urandom_range(Sc);
    if (row_lines + col_lines == 0) begin
      if ($urandom_range(1) == 0) row_lines = 1;
      else col_lines = 1;
    end
    while (row_lines + col_lines > faults) begin
      if (row_lines > 0 && ($urandom_range(1) == 0 || col_lines == 0)) row_lines--;
      else col_lines--;
    end

    if (clustered) begin
      row_span = window_rows;
      col_span = window_cols;
      // the window must hold the cells
      while (row_lines * col_span + col_lines * row_span - row_lines * col_lines < faults) begin
        if (row_lines < Sr && ($urandom_range(1) == 0 || col_lines == Sc)) row_lines++;
        else col_lines++;
      end
    end else begin
      row_span = rows;
      col_span = columns;
    end
    row_base = $urandom_range(rows - row_span);
    col_base = $urandom_range(columns - col_span);

    // distinct lines
    while (line_row.size() < row_lines) begin
      int r = row_base + $urandom_range(row_span - 1);
      bit seen = 1'b0;
      foreach (line_row[n]) if (line_row[n] == r) seen = 1'b1;
      if (!seen) begin
        line_row.push_back(r);
        line_col.push_back(-1);
      end
    end
    while (line_row.size() < row_lines + col_lines) begin
      int c = col_base + $urandom_range(col_span - 1);
      bit seen = 1'b0;
      foreach (line_col[n]) if (line_col[n] == c) seen = 1'b1;
      if (!seen) begin
        line_row.push_back(-1);
        line_col.push_back(c);
      end
    end
    line_count = line_row.size();

    // Every line gets one cell, then the rest go by random weight.
    weight_sum = 0;
    for (int n = 0; n < line_count; n++) begin
      weight.push_back($urandom_range(16, 1));
      weight_sum += weight[n];
    end
    while (tc.cell_row.size() < faults) begin
      int     n;
      int     r;
      int     c;
      longint key;
      if (tc.cell_row.size() < line_count) n = tc.cell_row.size();
      else begin
        int roll = $urandom_range(weight_sum - 1);
        n = 0;
        while (roll >= weight[n]) begin
          roll -= weight[n];
          n++;
        end
      end
      if (line_row[n] >= 0) begin
        r = line_row[n];
        c = col_base + $urandom_range(col_span - 1);
      end else begin
        r = row_base + $urandom_range(row_span - 1);
        c = line_col[n];
      end
      key = longint'(r) * 65536 + c;
      if (taken.exists(key)) continue;
      taken[key] = 1'b1;
      tc.cell_row.push_back(r);
      tc.cell_col.push_back(c);
    end
  endfunction

  // A row-fast read meets the words by mux select, then row. The cells of
  // one word go in ascending column order.
  function void make_words(hb_unit_case tc);
    bit [127:0] word_bits[longint];
    foreach (tc.cell_row[k]) begin
      int     c = tc.cell_col[k];
      int     s = interleave ? c % cm : c / width;
      int     b = interleave ? c / cm : c % width;
      longint key = longint'(s) * rows + tc.cell_row[k];
      if (!word_bits.exists(key)) word_bits[key] = '0;
      word_bits[key][b] = 1'b1;
    end
    foreach (word_bits[key]) add_word_of(tc, int'(key / rows), int'(key % rows), word_bits[key]);
    tc.words[$].last = 1'b1;
  endfunction

  // March order. Each cell is stuck at one (fails the r0 reads), stuck at
  // zero (the r1 reads) or slow to fall (the r0 reads after a w0 that must
  // clear a one, so first seen by the descending element). Every read
  // element visits the words in its own row-fast order, and a cell is read
  // again by each later element in which it fails.
  function void make_march_words(hb_unit_case tc);
    bit [127:0] word_bits[longint];
    longint     keys     [$];
    int         mask     [$];
    foreach (tc.cell_row[k]) begin
      int roll = $urandom_range(9);
      int model = roll < 4 ? 0 : roll < 7 ? 1 : 2;
      model_count[model]++;
      mask.push_back(model == 0 ? STUCK_ONE : model == 1 ? STUCK_ZERO : SLOW_FALL);
    end
    for (int e = 0; e < READS; e++) begin
      word_bits.delete();
      keys.delete();
      foreach (tc.cell_row[k]) begin
        int     c = tc.cell_col[k];
        int     s = interleave ? c % cm : c / width;
        int     b = interleave ? c / cm : c % width;
        longint key = longint'(s) * rows + tc.cell_row[k];
        if (!mask[k][e]) continue;
        if (!word_bits.exists(key)) word_bits[key] = '0;
        word_bits[key][b] = 1'b1;
      end
      foreach (word_bits[key]) keys.push_back(key);
      if (DOWN_READS[e]) keys.reverse();
      foreach (keys[n])
        add_word_of(tc, int'(keys[n] / rows), int'(keys[n] % rows), word_bits[keys[n]]);
    end
    tc.words[$].last = 1'b1;
  endfunction

  function void add_word_of(hb_unit_case tc, int s, int r, bit [127:0] bits);
    int cols[$];
    for (int b = 0; b < width; b++) if (bits[b]) cols.push_back(cfg.column_of(0, s, b));
    if (cols.size() > Sc) begin
      cols.delete();
      tc.add_word(r, Sc + 1, cols, 1'b0);
    end else tc.add_word(r, cols.size(), cols, 1'b0);
    word_count++;
  endfunction

  function bit solver_repairs(hb_unit_case tc);
    hb_ref_bnb bnb = new();
    foreach (tc.cell_row[k]) bnb.add_cell(tc.cell_row[k], tc.cell_col[k]);
    bnb.set_spares(Sr, Sc);
    return bnb.find_repair() && bnb.complete;
  endfunction

  // Every cell lies on a reported line, within the spares.
  function bit covers(hb_unit_case tc, hb_unit_outcome out);
    int row_count = 0;
    int col_count = 0;
    foreach (out.line_row[n]) begin
      if (out.line_row[n]) row_count++;
      else col_count++;
    end
    if (row_count > Sr || col_count > Sc) return 1'b0;
    foreach (tc.cell_row[k]) begin
      bit hit = 1'b0;
      foreach (out.line_row[n]) begin
        int address = out.line_row[n] ? tc.cell_row[k] : tc.cell_col[k];
        if (out.line_addr[n] == address) hit = 1'b1;
      end
      if (!hit) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ----------------------------------------------------------------- run
  // Each pattern draws from its own seed, so one can be rerun alone.
  task automatic run(int seed, int first, int count);
    hb_unit_outcome out = new();
    bench.gap_percent     = 0;
    bench.ready_percent   = 100;
    bench.start_delay_max = 0;
    bench.abort_percent   = 0;
    for (int p = first; p < first + count; p++) begin
      int          faults = p % max_faults + 1;
      hb_unit_case tc;

      process::self().srandom(seed * 100_003 + p);

      // draw until the solver finds a repair
      do begin
        tc = new(Sr, Sc);
        make_cells(tc, faults);
        if (!solver_repairs(tc)) begin
          solver_dropped++;
          tc = null;
        end
      end while (tc == null);
      tc.index  = p;
      tc.memory = 0;
      tc.sr_m   = Sr;
      tc.sc_m   = Sc;
      if (march) make_march_words(tc);
      else make_words(tc);

      bench.run_case(tc, out);
      total++;
      patterns[faults]++;
      if (out.mismatch) mismatches++;
      if (!out.mismatch && out.repairable && !covers(tc, out)) begin
        unsound++;
        bench.fail(tc, "reported repair leaves a cell uncovered", "", bench.lines_text(
                   out.line_row, out.line_addr));
      end
      if (out.repairable) begin
        repaired[faults]++;
        total_repaired++;
      end else begin
        miss_count++;
        if (misses.size() < MISS_LIMIT)
          misses.push_back($sformatf(
                           "pattern %0d, %0d cells, %s:%s",
                           p,
                           faults,
                           out.aborted ? reason_name(
                               out.reason
                           ) : "NO_SOLUTION",
                           tc.cells_text()
                           ));
      end
    end
  endtask

  function real rate(int done, int of);
    return of == 0 ? 0.0 : real'(done) / real'(of);
  endfunction

  function void summary(string tag);
    string line;
    $display("%s: memory 0, %0d rows by %0d columns (W %0d, CM %0d%s), %s", tag, rows, columns,
             width, cm, interleave ? ", interleaved" : "", clustered ? $sformatf
             ("lines and cells in a window of %0d rows by %0d columns", window_rows, window_cols)
             : "lines and cells anywhere");
    if (march)
      $display(
          "%s: March C- order, %0d words, cells stuck at one %0d, at zero %0d, slow to fall %0d",
          tag, word_count, model_count[0], model_count[1], model_count[2]);
    else $display("%s: one row-fast pass, %0d words", tag, word_count);
    $display("%s: rate per fault count (faults patterns repaired rate)", tag);
    line = "";
    for (int k = 1; k <= max_faults; k++) begin
      line = {
        line,
        $sformatf(
            "  %2d %4d %4d %6.4f", k, patterns[k], repaired[k], rate(repaired[k], patterns[k])
        )
      };
      if (k % 4 == 0 || k == max_faults) begin
        $display("%s", line);
        line = "";
      end
    end
    $display("%s: misses %0d", tag, miss_count);
    foreach (misses[n]) $display("  miss %s", misses[n]);
    if (miss_count > misses.size()) $display("  ... %0d more misses", miss_count - misses.size());
    $display(
        "RATE %s: patterns %0d repaired %0d rate %6.4f (solver rejected %0d draws, mismatched %0d, unsound %0d)",
        tag, total, total_repaired, rate(total_repaired, total), solver_dropped, mismatches,
        unsound);
  endfunction
endclass

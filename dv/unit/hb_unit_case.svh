// =============================================================================
// hb_unit_case.svh : one collector and analyzer test case
// =============================================================================

// ---------------------------------------------------------------- fault word
class hb_unit_word;
  int row;
  int count;  // failing bits, Sc+1 when saturated, 0 on a bare end marker
  int cols[$];
  bit last;

  function string text();
    string out;
    if (count == 0) return "end";
    out = $sformatf("r%0d:", row);
    if (cols.size() == 0) return {out, $sformatf("n%0d", count)};
    foreach (cols[k]) out = {out, k == 0 ? "" : ",", $sformatf("%0d", cols[k])};
    return out;
  endfunction
endclass

// ---------------------------------------------------------------- test case
class hb_unit_case;
  int              Sr;
  int              Sc;
  int              index;
  int              memory;
  int              sr_m;
  int              sc_m;

  // captured segment and spare log
  bit              row_en  [];
  int              row_addr[];
  bit              col_en  [];
  int              col_addr[];
  hb_ref_spare_log log;

  hb_unit_word     words   [$ ];

  // failing cells of a repair-rate pattern
  int              cell_row[$ ];
  int              cell_col[$ ];

  function new(int spare_rows, int spare_cols);
    Sr       = spare_rows;
    Sc       = spare_cols;
    row_en   = new[Sr];
    row_addr = new[Sr];
    col_en   = new[Sc];
    col_addr = new[Sc];
    log      = new(Sr, Sc);
    foreach (row_en[i]) begin
      row_en[i]   = 1'b0;
      row_addr[i] = 0;
    end
    foreach (col_en[j]) begin
      col_en[j]   = 1'b0;
      col_addr[j] = 0;
    end
  endfunction

  function void add_word(int row, int count, int cols[$], bit last);
    hb_unit_word word = new();
    word.row   = row;
    word.count = count;
    word.cols  = cols;
    word.last  = last;
    words.push_back(word);
  endfunction

  // Collector after seeding
  function hb_ref_collector seeded();
    hb_ref_collector fc = new(Sr, Sc);
    fc.seed(sr_m, sc_m, row_en, row_addr, col_en, col_addr, log);
    return fc;
  endfunction

  // ------------------------------------------------------------ reporting
  function string seed_text();
    string out = $sformatf("memory %0d (Sr(m)=%0d Sc(m)=%0d) in use rows", memory, sr_m, sc_m);
    foreach (row_en[i]) out = {out, row_en[i] ? $sformatf(" %0d", row_addr[i]) : " -"};
    out = {out, " cols"};
    foreach (col_en[j]) out = {out, col_en[j] ? $sformatf(" %0d", col_addr[j]) : " -"};
    out = {out, "; log rows"};
    for (int i = 0; i < Sr; i++) begin
      if (!log.row_fail[i]) out = {out, " -"};
      else out = {out, $sformatf(" %0d%s", log.row_line[i], log.row_multi[i] ? "m" : "")};
    end
    out = {out, " cols"};
    for (int j = 0; j < Sc; j++) begin
      if (!log.col_fail[j]) out = {out, " -"};
      else out = {out, $sformatf(" %0d%s", log.col_line[j], log.col_multi[j] ? "m" : "")};
    end
    out = {out, " cross"};
    for (int i = 0; i < Sr; i++) begin
      for (int j = 0; j < Sc; j++) begin
        if (log.get_cross(i, j)) out = {out, $sformatf(" (%0d,%0d)", i, j)};
      end
    end
    return out;
  endfunction

  function string words_text();
    string out = "";
    foreach (words[k]) out = {out, k == 0 ? "" : " ", words[k].text()};
    return out;
  endfunction

  function string cells_text();
    string out = "";
    foreach (cell_row[k]) out = {out, $sformatf(" (%0d,%0d)", cell_row[k], cell_col[k])};
    return out;
  endfunction
endclass

// ---------------------------------------------------------------- outcome
class hb_unit_outcome;
  bit mismatch;
  bit seed_aborted;
  bit aborted;
  int reason;
  bit ra_run;
  bit ra_aborted;
  bit repairable;
  bit line_row                                               [$];
  int line_addr                                              [$];
  int latency;
  bit was_reset;
  int kinds;  // kinds present at analysis, one bit per code
  int walk_lines;  // lines placed by the walk in EMPTY slots
  int stalls;  // cycles a word waited for s_fw_ready
endclass

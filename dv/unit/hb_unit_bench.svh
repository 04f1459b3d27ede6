// =============================================================================
// hb_unit_bench.svh : drives hb_fc and hb_ra and checks them
// =============================================================================

// Inputs change at the falling edge and handshakes are sampled 1 ns later,
// once the logic behind a ready or valid output has settled on them.
class hb_unit_bench;
  virtual hb_unit_if vif;
  string             tag;
  string             rerun;
  int                Sr;
  int                Sc;
  int                R;
  int                C;
  int                slots;

  // stimulus knobs, set per case by the test
  int                gap_percent;
  int                ready_percent;
  int                start_delay_max;
  int                abort_percent;
  longint            reset_cycle;

  // limits in cycles
  int                seed_limit;
  int                word_limit;
  int                search_limit;
  int                latency_budget;

  // results
  int                failures;
  int                reports;
  int                max_latency;
  int                max_latency_infeasible;
  int                latency_checked;
  int                words_checked;
  int                states_checked;
  int                stall_cycles;
  int                resets;

  localparam int REPORT_LIMIT = 8;

  function new(virtual hb_unit_if vif, string tag, int Sr, int Sc, int R, int C);
    int assignments = 1;
    this.vif = vif;
    this.tag = tag;
    this.Sr  = Sr;
    this.Sc  = Sc;
    this.R   = R;
    this.C   = C;
    slots    = Sr + Sc;
    for (int i = 1; i <= Sr; i++) assignments = assignments * (slots - Sr + i) / i;

    // The unit share of the analysis budget leaves out the 8 cycles from
    // the last operation to the collector, which belong to hb_cmp.
    latency_budget  = assignments + 32 - 8;
    seed_limit      = 4 * slots + 16;
    word_limit      = Sc + 8;
    search_limit    = assignments + slots + 16;
    gap_percent     = 0;
    ready_percent   = 100;
    start_delay_max = 0;
    abort_percent   = 0;
    reset_cycle     = -1;
  endfunction

  // ================================================================= basics
  task automatic reset();
    vif.rst_n         = 1'b0;
    vif.fc_seed_start = 1'b0;
    vif.fc_memory     = '0;
    vif.s_fw_valid    = 1'b0;
    vif.s_fw_last     = 1'b0;
    vif.ra_start      = 1'b0;
    vif.ra_abort      = 1'b0;
    vif.m_res_ready   = 1'b0;
    drive_word(null);
    repeat (4) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    @(negedge vif.clk);
  endtask

  function hb_ref_collector rtl_state();
    hb_ref_collector fc = new(Sr, Sc);
    for (int k = 0; k < slots; k++) begin
      fc.load_slot(k, vif.slot_kind[k], vif.slot_row[k], vif.slot_col[k], vif.rspill_valid[k],
                   vif.rspill_col[k], vif.rspill_ptr_valid[k], vif.rspill_ptr[k],
                   vif.cspill_valid[k], vif.cspill_row[k], vif.cspill_ptr_valid[k],
                   vif.cspill_ptr[k]);
    end
    fc.aborted = vif.fc_aborted;
    fc.reason  = vif.fc_reason;
    return fc;
  endfunction

  // Columns past the count and every column of a saturated word carry
  // random values, which the collector must ignore.
  function void drive_word(hb_unit_word word);
    for (int k = 0; k < 5; k++) vif.s_fw_cols[k] = 10'($urandom);
    if (word == null) begin
      vif.s_fw_row   = 10'($urandom);
      vif.s_fw_count = 3'($urandom);
      vif.s_fw_last  = 1'($urandom);
      return;
    end
    vif.s_fw_row   = 10'(word.row);
    vif.s_fw_count = 3'(word.count);
    vif.s_fw_last  = word.last;
    foreach (word.cols[k]) vif.s_fw_cols[k] = 10'(word.cols[k]);
  endfunction

  function void drive_seed(hb_unit_case tc);
    vif.fc_memory     = 4'(tc.memory);
    vif.inuse_row_en  = '0;
    vif.inuse_col_en  = '0;
    vif.log_row_fail  = '0;
    vif.log_row_multi = '0;
    vif.log_col_fail  = '0;
    vif.log_col_multi = '0;
    vif.log_cross     = '0;
    for (int i = 0; i < 5; i++) begin
      vif.inuse_row_addr[i] = 10'($urandom);
      vif.inuse_col_addr[i] = 10'($urandom);
      vif.log_row_line[i]   = 10'($urandom);
      vif.log_col_line[i]   = 10'($urandom);
    end
    for (int i = 0; i < Sr; i++) begin
      vif.inuse_row_en[i]  = tc.row_en[i];
      vif.log_row_fail[i]  = tc.log.row_fail[i];
      vif.log_row_multi[i] = tc.log.row_multi[i];
      if (tc.row_en[i]) vif.inuse_row_addr[i] = 10'(tc.row_addr[i]);
      if (tc.log.row_fail[i]) vif.log_row_line[i] = 10'(tc.log.row_line[i]);
      for (int j = 0; j < Sc; j++) vif.log_cross[i][j] = tc.log.get_cross(i, j);
    end
    for (int j = 0; j < Sc; j++) begin
      vif.inuse_col_en[j]  = tc.col_en[j];
      vif.log_col_fail[j]  = tc.log.col_fail[j];
      vif.log_col_multi[j] = tc.log.col_multi[j];
      if (tc.col_en[j]) vif.inuse_col_addr[j] = 10'(tc.col_addr[j]);
      if (tc.log.col_fail[j]) vif.log_col_line[j] = 10'(tc.log.col_line[j]);
    end
  endfunction

  // ================================================================ reports
  function void fail(hb_unit_case tc, string what, string expected, string observed);
    failures++;
    reports++;
    if (reports > REPORT_LIMIT) return;
    $display("FAIL-CASE %s pattern %0d: %s", tag, tc.index, what);
    $display("  rerun    : %s +FIRST=%0d +PATTERNS=1", rerun, tc.index);
    $display("  seeding  : %s", tc.seed_text());
    $display("  words    : %s", tc.words_text());
    if (tc.cell_row.size() > 0) $display("  cells    :%s", tc.cells_text());
    if (expected != "") $display("  expected : %s", expected);
    if (observed != "") $display("  observed : %s", observed);
  endfunction

  function string lines_text(bit rows[$], int addrs[$]);
    string out = "";
    foreach (rows[n]) begin
      out = {out, n == 0 ? "" : " ", $sformatf("%s%0d", rows[n] ? "r" : "c", addrs[n])};
    end
    return out == "" ? "(none)" : out;
  endfunction

  function bit same_lines(bit rows[$], int addrs[$], bit want_rows[$], int want_addrs[$]);
    if (rows.size() != want_rows.size()) return 1'b0;
    foreach (rows[n]) if (rows[n] != want_rows[n] || addrs[n] != want_addrs[n]) return 1'b0;
    return 1'b1;
  endfunction

  // Reset lands in the middle of a case. The collector and the analyzer
  // must come out of it empty, and the next case starts in the first cycle
  // after it.
  task automatic apply_reset(hb_unit_case tc, hb_unit_outcome out);
    vif.rst_n         = 1'b0;
    vif.fc_seed_start = 1'b0;
    vif.s_fw_valid    = 1'b0;
    vif.ra_start      = 1'b0;
    vif.ra_abort      = 1'b0;
    vif.m_res_ready   = 1'($urandom);
    drive_word(null);
    repeat ($urandom_range(3, 1)) @(negedge vif.clk);
    vif.rst_n     = 1'b1;
    reset_cycle   = -1;
    out.was_reset = 1'b1;
    resets++;
    for (int k = 0; k < slots; k++) begin
      if (vif.slot_kind[k] != KIND_EMPTY || vif.rspill_valid[k] || vif.cspill_valid[k]) begin
        fail(tc, "collector not empty after reset", "", rtl_state().to_string());
        out.mismatch = 1'b1;
        break;
      end
    end
    if (vif.fc_aborted || vif.fc_seed_done || vif.fc_collect_done || vif.ra_done ||
        vif.m_res_valid) begin
      fail(tc, "status after reset", "all low", $sformatf(
           "aborted %0d seed_done %0d collect_done %0d ra_done %0d res_valid %0d",
           vif.fc_aborted,
           vif.fc_seed_done,
           vif.fc_collect_done,
           vif.ra_done,
           vif.m_res_valid
           ));
      out.mismatch = 1'b1;
    end
  endtask

  function bit reset_due();
    return reset_cycle >= 0 && vif.cycle >= reset_cycle;
  endfunction

  // ============================================================== one case
  task automatic run_case(hb_unit_case tc, hb_unit_outcome out);
    hb_ref_collector                  model;
    hb_ref_collector                  rtl;
    hb_ref_collector                  snaps           [$];
    longint                           accept_cycle    [$];
    hb_ref_analyzer                   ra;
    bit                               valid_now;
    bit                               xfer;
    int                               accepted;
    int                               matched;
    int                               abort_word;
    bit                               done_seen;
    longint                           done_cycle;
    longint                           xfer_cycle;
    longint                           last_cycle;
    longint                           start_cycle;
    longint                           offered_cycle;
    bit              [SLOT_STATE-1:0] last_bits;
    bit              [SLOT_STATE-1:0] held_bits;
    bit                               check_now;
    bit                               stop;
    int                               delay;
    int                               abort_at;
    bit                               ra_done_seen;
    bit                               beat_row        [$];
    int                               beat_addr       [$];
    bit                               beat_last       [$];
    bit                               got_last;
    int                               quiet;
    int                               failures_before;
    bit              [           4:0] rows_expected;
    bit              [           4:0] cols_expected;

    out.mismatch     = 1'b0;
    out.seed_aborted = 1'b0;
    out.aborted      = 1'b0;
    out.reason       = WHY_NONE;
    out.ra_run       = 1'b0;
    out.ra_aborted   = 1'b0;
    out.repairable   = 1'b0;
    out.latency      = -1;
    out.was_reset    = 1'b0;
    out.kinds        = 0;
    out.walk_lines   = 0;
    out.stalls       = 0;
    out.line_row.delete();
    out.line_addr.delete();
    failures_before = failures;

    // ------------------------------------------------------------ seeding
    drive_seed(tc);
    vif.fc_seed_start = 1'b1;
    model             = tc.seeded();
    @(negedge vif.clk);
    vif.fc_seed_start = 1'b0;
    start_cycle       = vif.cycle;
    while (!vif.fc_seed_done && vif.cycle - start_cycle < seed_limit) begin
      if (reset_due()) begin
        apply_reset(tc, out);
        return;
      end
      @(negedge vif.clk);
    end
    if (!vif.fc_seed_done) begin
      fail(tc, "no fc_seed_done", model.to_string(), rtl_state().to_string());
      out.mismatch = 1'b1;
      return;
    end

    rtl = rtl_state();
    states_checked++;
    if (model.aborted) begin
      out.seed_aborted = 1'b1;
      out.aborted      = 1'b1;
      out.reason       = model.reason;
      if (!vif.fc_aborted || vif.fc_reason != 3'(model.reason)) begin
        fail(tc, "seeding abort", $sformatf("aborted %s", reason_name(model.reason)), $sformatf(
             "aborted %0d reason %s", vif.fc_aborted, reason_name(vif.fc_reason)));
        out.mismatch = 1'b1;
      end
      return;
    end
    if (model.diff(rtl) != "") begin
      fail(tc, {"seeded state: ", model.diff(rtl)}, model.to_string(), rtl.to_string());
      out.mismatch = 1'b1;
      return;
    end

    // ------------------------------------------------------------ words
    snaps.push_back(model.copy());
    accept_cycle.push_back(vif.cycle);
    matched       = 1;
    accepted      = 0;
    abort_word    = -1;
    valid_now     = 1'b0;
    offered_cycle = 0;
    xfer          = 1'b0;
    done_seen     = 1'b0;
    done_cycle    = 0;
    xfer_cycle    = 0;
    last_cycle    = vif.cycle;
    last_bits     = vif.state_bits;
    held_bits     = '0;
    stop          = 1'b0;
    while (!stop) begin
      check_now = 1'b0;
      if (reset_due()) begin
        apply_reset(tc, out);
        return;
      end

      // word taken at the edge just passed
      if (xfer) begin
        hb_unit_word word = tc.words[accepted];
        accepted++;
        valid_now = 1'b0;
        if (!model.aborted) begin
          model.fault_word(word.row, word.count, word.cols);
          if (model.aborted) abort_word = accepted;
        end
        snaps.push_back(model.copy());
        accept_cycle.push_back(vif.cycle);
        if (word.last) last_cycle = xfer_cycle;
        check_now = 1'b1;
        words_checked++;
      end

      // slot state against the model after each word, in order
      if (!done_seen || !vif.fc_aborted) begin
        if (check_now || vif.state_bits != last_bits) begin
          last_bits = vif.state_bits;
          rtl       = rtl_state();
          while (matched <= accepted && (abort_word < 0 || matched < abort_word)) begin
            if (snaps[matched].diff(rtl) != "") break;
            matched++;
            states_checked++;
          end
        end
        if (matched <= accepted && (abort_word < 0 || matched < abort_word) &&
            vif.cycle - accept_cycle[matched] > word_limit) begin
          rtl = rtl_state();
          fail(tc, $sformatf(
               "state after word %0d (%s) never seen: %s",
               matched,
               tc.words[matched-1].text(),
               snaps[matched].diff(
                   rtl
               )
               ), snaps[matched].to_string(), rtl.to_string());
          out.mismatch = 1'b1;
          break;
        end
      end

      // end of collection
      if (vif.fc_collect_done) begin
        if (done_seen) begin
          fail(tc, "second fc_collect_done", "", "");
          out.mismatch = 1'b1;
          break;
        end
        done_seen  = 1'b1;
        done_cycle = vif.cycle;
        held_bits  = vif.state_bits;
        rtl        = rtl_state();
        if (vif.fc_aborted) begin
          if (abort_word < 0 || vif.fc_reason != 3'(model.reason)) begin
            fail(tc, $sformatf(
                 "collector aborted with %s after %0d words", reason_name(vif.fc_reason), accepted),
                 model.to_string(), rtl.to_string());
            out.mismatch = 1'b1;
            break;
          end
          if (matched < abort_word) begin
            fail(tc, $sformatf("aborted before the state of word %0d was seen", matched),
                 snaps[matched].to_string(), rtl.to_string());
            out.mismatch = 1'b1;
            break;
          end
        end else begin
          if (accepted < tc.words.size()) begin
            fail(tc, $sformatf("fc_collect_done after %0d of %0d words", accepted, tc.words.size()),
                 "", "");
            out.mismatch = 1'b1;
            break;
          end
          if (abort_word >= 0 || model.diff(rtl) != "") begin
            fail(tc, {"final state: ", model.diff(rtl)}, model.to_string(), rtl.to_string());
            out.mismatch = 1'b1;
            break;
          end
        end
      end else if (done_seen && vif.state_bits != held_bits) begin
        fail(tc, "state changed after fc_collect_done", "", rtl_state().to_string());
        out.mismatch = 1'b1;
        break;
      end

      // missing end of collection
      if (!done_seen) begin
        longint due = abort_word >= 0 ? accept_cycle[abort_word] :
            accepted == tc.words.size() ? accept_cycle[accepted] : -1;
        if (due >= 0 && vif.cycle - due > word_limit) begin
          fail(tc, abort_word >= 0 ? $sformatf(
               "no abort (%s) after word %0d", reason_name(model.reason), abort_word
               ) : "no fc_collect_done after the last word", model.to_string(),
               rtl_state().to_string());
          out.mismatch = 1'b1;
          break;
        end
      end

      if (done_seen && accepted == tc.words.size() && vif.cycle > done_cycle) begin
        stop = 1'b1;
        continue;
      end

      // offer the next word, holding a beat until it is taken
      if (!valid_now && accepted < tc.words.size() && $urandom_range(99) >= gap_percent) begin
        valid_now     = 1'b1;
        offered_cycle = vif.cycle;
        drive_word(tc.words[accepted]);
      end else if (!valid_now) drive_word(null);
      if (valid_now && vif.cycle - offered_cycle > 4 * word_limit) begin
        fail(tc, $sformatf("word %0d (%s) not taken", accepted, tc.words[accepted].text()), "", "");
        out.mismatch = 1'b1;
        break;
      end
      vif.s_fw_valid = valid_now;
      #1;
      xfer = valid_now && vif.s_fw_ready;

      // one word per cycle while words carry at most two columns
      if (valid_now && !vif.s_fw_ready) begin
        out.stalls++;
        stall_cycles++;
        if (accepted > 0 && tc.words[accepted-1].count <= 2 &&
            vif.cycle == accept_cycle[accepted] && !done_seen) begin
          fail(tc, $sformatf(
               "word %0d (%s) held after word %0d (%s)",
               accepted,
               tc.words[accepted].text(),
               accepted - 1,
               tc.words[accepted-1].text()
               ), "", "");
          out.mismatch = 1'b1;
          break;
        end
      end
      if (xfer) xfer_cycle = vif.cycle;
      @(negedge vif.clk);
    end
    vif.s_fw_valid = 1'b0;
    drive_word(null);
    if (out.mismatch) begin
      @(negedge vif.clk);
      return;
    end

    out.aborted = model.aborted;
    out.reason  = model.reason;
    if (model.aborted) return;

    // ------------------------------------------------------------ analysis
    // The analyzer is checked against the model run on the collector's own
    // state, which here equals the model's collector.
    ra  = new(Sr, Sc);
    rtl = rtl_state();
    ra.run(rtl);
    out.ra_run = 1'b1;
    for (int k = 0; k < slots; k++) out.kinds |= 1 << rtl.slot_kind[k];
    foreach (ra.line_slot[n]) if (rtl.slot_kind[ra.line_slot[n]] == KIND_EMPTY) out.walk_lines++;

    delay = $urandom_range(start_delay_max);
    repeat (delay) @(negedge vif.clk);
    abort_at     = $urandom_range(99) < abort_percent ? $urandom_range(search_limit / 2) : -1;
    vif.ra_start = 1'b1;
    start_cycle  = vif.cycle;
    ra_done_seen = 1'b0;
    got_last     = 1'b0;
    quiet        = 0;
    while (1) begin
      longint elapsed = vif.cycle - start_cycle;

      if (reset_due()) begin
        apply_reset(tc, out);
        return;
      end

      if (vif.state_bits != held_bits) begin
        fail(tc, "collector state changed during analysis", "", "");
        out.mismatch = 1'b1;
        break;
      end
      if (elapsed > 0) vif.ra_start = 1'b0;
      if (vif.ra_done) begin
        if (ra_done_seen) begin
          fail(tc, "second ra_done", "", "");
          out.mismatch = 1'b1;
          break;
        end
        ra_done_seen = 1'b1;
        out.latency  = int'(vif.cycle - last_cycle) - delay;
        if (vif.ra_abort || out.ra_aborted) begin
          if (vif.ra_repairable || vif.ra_has_new) begin
            fail(tc, "ra_done after ra_abort reports a repair", "", "");
            out.mismatch = 1'b1;
            break;
          end
        end else begin
          latency_checked++;
          if (out.latency > max_latency) max_latency = out.latency;
          if (!ra.found && out.latency > max_latency_infeasible)
            max_latency_infeasible = out.latency;
          if (out.latency > latency_budget) begin
            fail(tc, $sformatf(
                 "analysis latency %0d over the budget of %0d", out.latency, latency_budget), "",
                 "");
            out.mismatch = 1'b1;
          end
          if (vif.ra_repairable != ra.found) begin
            fail(tc, "ra_repairable", $sformatf("%0d", ra.found), $sformatf("%0d", vif.ra_repairable
                 ));
            out.mismatch = 1'b1;
            break;
          end
          if (ra.found) begin
            rows_expected = ra.unusable_row[4:0];
            cols_expected = ra.unusable_col[4:0];
            for (int i = Sr; i < 5; i++) rows_expected[i] = 1'b0;
            for (int j = Sc; j < 5; j++) cols_expected[j] = 1'b0;
            if (vif.ra_has_new != (ra.line_row.size() > 0) ||
                vif.ra_unusable_row != rows_expected || vif.ra_unusable_col != cols_expected) begin
              fail(tc, "analyzer result", $sformatf(
                   "new %0d unusable rows %b cols %b",
                   ra.line_row.size() > 0,
                   rows_expected,
                   cols_expected
                   ), $sformatf(
                   "new %0d unusable rows %b cols %b",
                   vif.ra_has_new,
                   vif.ra_unusable_row,
                   vif.ra_unusable_col
                   ));
              out.mismatch = 1'b1;
              break;
            end
          end
          out.repairable = vif.ra_repairable;
        end
      end

      // abort the search at its chosen cycle
      vif.ra_abort = 1'b0;
      if (!ra_done_seen && abort_at >= 0 && elapsed == abort_at) begin
        vif.ra_abort   = 1'b1;
        out.ra_aborted = 1'b1;
      end

      if (!ra_done_seen && elapsed > search_limit) begin
        fail(tc, "no ra_done", "", "");
        out.mismatch = 1'b1;
        break;
      end

      // result stream
      // A result left over from a failed case stays offered until this
      // start, so ready waits for ra_done.
      vif.m_res_ready = ra_done_seen && $urandom_range(99) < ready_percent;
      #1;
      if (vif.m_res_valid && vif.m_res_ready) begin
        if (!ra_done_seen || got_last) begin
          fail(tc, "result beat outside the result", "", "");
          out.mismatch = 1'b1;
          break;
        end
        beat_row.push_back(vif.m_res_row);
        beat_addr.push_back(int'(vif.m_res_addr));
        beat_last.push_back(vif.m_res_last);
        got_last = vif.m_res_last;
      end
      if (ra_done_seen && (got_last || !vif.ra_has_new)) begin
        quiet++;
        if (quiet > 3) break;
      end
      @(negedge vif.clk);
    end
    vif.ra_start    = 1'b0;
    vif.ra_abort    = 1'b0;
    vif.m_res_ready = 1'b0;
    @(negedge vif.clk);

    if (out.mismatch || out.ra_aborted) return;

    // stream against the model's lines in slot order
    begin
      bit last_ok = 1'b1;
      foreach (beat_last[n]) if (beat_last[n] != (n == beat_last.size() - 1)) last_ok = 1'b0;
      if (ra.found && (!same_lines(
              beat_row, beat_addr, ra.line_row, ra.line_addr
          ) || !last_ok)) begin
        fail(tc, "result stream", lines_text(ra.line_row, ra.line_addr), lines_text(
             beat_row, beat_addr));
        out.mismatch = 1'b1;
      end
      if (!ra.found && beat_row.size() > 0) begin
        fail(tc, "result stream without a repair", "(none)", lines_text(beat_row, beat_addr));
        out.mismatch = 1'b1;
      end
    end
    out.line_row  = beat_row;
    out.line_addr = beat_addr;
    if (ra.found && failures == failures_before) check_result(tc, ra, beat_row, beat_addr);
    if (failures != failures_before) out.mismatch = 1'b1;
  endtask

  // A result never repeats a line, never names a line in use and fits the
  // free, usable entries of the segment.
  function void check_result(hb_unit_case tc, hb_ref_analyzer ra, bit rows[$], int addrs[$]);
    string problem = "";
    foreach (rows[n]) begin
      for (int m = 0; m < n; m++) begin
        if (rows[m] == rows[n] && addrs[m] == addrs[n]) problem = "a line is repeated";
      end
      for (int i = 0; i < tc.sr_m; i++) begin
        if (rows[n] && tc.row_en[i] && tc.row_addr[i] == addrs[n]) problem = "a row in use";
      end
      for (int j = 0; j < tc.sc_m; j++) begin
        if (!rows[n] && tc.col_en[j] && tc.col_addr[j] == addrs[n]) problem = "a column in use";
      end
    end
    if (ra.form_mismatches > 0)
      problem = "an assignment on which the closed form and the walk differ";
    if (!ra.write(tc.sr_m, tc.sc_m, tc.row_en, tc.row_addr, tc.col_en, tc.col_addr))
      problem = "more lines than free, usable entries";
    if (problem != "") fail(tc, {"result names ", problem}, "", lines_text(rows, addrs));
  endfunction
endclass

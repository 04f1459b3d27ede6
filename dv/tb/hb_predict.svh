// =============================================================================
// hb_predict.svh : reference model prediction of one memory
// =============================================================================

function hb_ref_cfg ref_config();
  hb_ref_cfg cfg = new();
  cfg.Sr       = build.spare_rows;
  cfg.Sc       = build.spare_cols;
  cfg.R        = build.row_bits;
  cfg.C        = build.col_bits;
  cfg.memories = build.memories;
  for (int m = 0; m < build.memories; m++)
    cfg.set_memory(m, build.rows[m], build.cm[m], build.width[m], build.interleave[m] != 0,
                   build.sr_m[m], build.sc_m[m]);
  return cfg;
endfunction

// Replays the failing reads of the session into the model. The chain before
// the session is the segment the capture rotation sees.
function void predict(int m, output int state, output int reason, output bit after[]);
  hb_ref_cfg    cfg = ref_config();
  hb_ref_memory model = new(cfg, m);
  bit           row_en[];
  int           row_addr[];
  bit           col_en[];
  int           col_addr[];

  srams[m].decode_segment(chain_before[m], row_en, row_addr, col_en, col_addr);
  model.begin_memory(row_en, row_addr, col_en, col_addr);
  foreach (srams[m].fails[k]) begin
    hb_fail_t fail = srams[m].fails[k];
    case (fail.kind)
      READ_SPARE_ROW: model.spare_row_read(fail.row, fail.mux, fail.failing);
      READ_SPARE_COL: model.spare_col_read(fail.row, 1'b0, fail.failing);
      READ_CROSS:     model.spare_col_read(fail.row, 1'b1, fail.failing);
      default: begin
        if (coverage != null) cover_word(model, fail);
        model.array_read(fail.row, fail.mux, fail.failing);
      end
    endcase
  end
  model.finish();
  if (coverage != null) begin
    if (!model.fc.words) coverage.seeded(model.fc);
    coverage.result(model.state, model.reason);
  end
  check_soundness(model);

  state  = model.state;
  reason = model.reason;
  if (state == RES_REPAIRED)
    srams[m].encode(model.row_en, model.row_addr, model.col_en, model.col_addr, after);
  else after = chain_before[m];
endfunction

// Covergroup replay of one failing array word, checked against the model's
// own step so that the rules it counts are the ones the model took.
function void cover_word(hb_ref_memory model, hb_fail_t fail);
  hb_ref_collector replayed;
  hb_ref_collector expected;
  int              cols[$];
  if (!model.seeded) begin
    model.seed();
    coverage.seeded(model.fc);
  end
  for (int b = 0; b < model.cfg.width[model.memory]; b++)
    if (fail.failing[b]) cols.push_back(model.cfg.column_of(model.memory, fail.mux, b));
  if (cols.size() > model.Sc) cols.delete();
  replayed = coverage.word(model.fc, fail.row, cols.size() == 0 ? model.Sc + 1 : cols.size(), cols);
  expected = model.fc.copy();
  expected.fault_word(fail.row, cols.size() == 0 ? model.Sc + 1 : cols.size(), cols);
  void'(sb.check(replayed.diff(expected) == "", $sformatf(
                 "covergroup replay of memory %0d row %0d agrees with the model: %s", model.memory,
                 fail.row, replayed.diff(expected))));
endfunction

// Soundness rules and the optimal solver's verdict on the predicted result
function void check_soundness(hb_ref_memory model);
  hb_ref_check soundness = new();
  soundness.check_memory(model);
  soundness.check_against(model, soundness.solver_for(model));
  void'(sb.check(soundness.checks > 0, "soundness checks ran"));
  foreach (soundness.errors[k]) void'(sb.check(0, {"soundness: ", soundness.errors[k]}));
endfunction

// =============================================================================
// hb_coverage.svh : covergroups of the test plan's cover points
// =============================================================================

// ------------------------------------------------------------ collector rules
localparam int RULE_WORD_COVERED = 0;
localparam int RULE_WORD_FORCED  = 1;
localparam int RULE_COVERED      = 2;
localparam int RULE_IN_USE_BOTH  = 3;
localparam int RULE_IN_USE_ROW   = 4;
localparam int RULE_IN_USE_COL   = 5;
localparam int RULE_STORED       = 6;
localparam int RULE_ROW_SPILL    = 7;
localparam int RULE_COL_SPILL    = 8;
localparam int RULE_EARLY_ROW    = 9;
localparam int RULE_EARLY_COL    = 10;
localparam int RULE_NEW_PIVOT    = 11;
localparam int RULE_OVERFLOW     = 12;

// ---------------------------------------------------------------- allocations
localparam int LINE_ROW_PIVOT = 0;
localparam int LINE_ROW_WEAK  = 1;
localparam int LINE_ROW_NEW   = 2;
localparam int LINE_COL_PIVOT = 3;
localparam int LINE_COL_WEAK  = 4;
localparam int LINE_COL_NEW   = 5;
localparam int LINE_FAILED    = 6;

// ----------------------------------------------------------- phase events
localparam int EVENT_ABORT = 0;
localparam int EVENT_RESET = 1;

// A STATUS read names the phase of an abort or reset only this many cycles,
// except fuse programming, which lasts while the fuse port is active.
localparam int PHASE_WINDOW = 16;

class hb_coverage;
  // sampled values
  int        order;
  int        background;
  int        mode;
  int        direction;
  int        operations;
  int        state;
  int        reason;
  int        outcome;
  int        event_kind;
  int        phase;
  int        rule;
  int        cause;
  int        line;
  int        kind;
  int        released;
  int        model_state;
  int        model_reason;

  // register shadows
  bit [31:0] mcode  [16];
  bit [31:0] options;
  bit [31:0] status;
  longint    status_cycle;
  longint    fuse_cycle;
  bit        busy;
  bit        previous_rst_n;
  longint    cycle;

  bit        trace;

  // --------------------------------------------------------------- session
  covergroup cg_session;
    cp_order: coverpoint order {bins row_fast = {0}; bins column_fast = {1};}
    cp_background: coverpoint background {
      bins solid = {0}; bins checkerboard = {1}; bins row_stripe = {2}; bins column_stripe = {3};
    }
    cp_mode: coverpoint mode {
      bins repair = {0}; bins repair_fuse = {1}; bins test_only = {2}; bins test_only_fuse = {3};
    }
    x_order_background: cross cp_order, cp_background;
  endgroup

  covergroup cg_element;
    cp_direction: coverpoint direction {bins up = {0}; bins down = {1};}
    cp_operations: coverpoint operations {bins count[] = {[1:6]};}
    cp_order: coverpoint order {bins row_fast = {0}; bins column_fast = {1};}
    x_direction_order: cross cp_direction, cp_order;
  endgroup

  // -------------------------------------------------------------- results
  covergroup cg_result;
    cp_state: coverpoint state {
      bins not_run = {0}; bins pass = {1}; bins repaired = {2}; bins unrepairable = {3};
      bins aborted = {4}; bins failed = {5};
    }
    cp_reason: coverpoint reason iff (state == 3) {
      bins overflow = {1}; bins exhausted = {2}; bins in_use = {3}; bins bad_in_use = {4};
      bins no_solution = {5};
    }
  endgroup

  covergroup cg_fuse;
    cp_outcome: coverpoint outcome {
      bins none = {0}; bins committed = {1}; bins nothing_to_add = {2}; bins verify_error = {3};
      bins full = {4}; bins aborted = {5};
    }
  endgroup

  covergroup cg_phase_event;
    cp_event: coverpoint event_kind {bins abort = {EVENT_ABORT}; bins reset = {EVENT_RESET};}
    cp_phase: coverpoint phase {
      bins capture = {1}; bins spare_test = {2}; bins seeding = {3}; bins array_test = {4};
      bins analysis = {5}; bins write = {6}; bins fuse_programming = {7};
    }
    x_event_phase: cross cp_event, cp_phase;
  endgroup

  // ------------------------------------------------------ reference model
  covergroup cg_rule;
    cp_rule: coverpoint rule {
      bins word_row_covered = {RULE_WORD_COVERED}; bins word_forced_row = {RULE_WORD_FORCED};
      bins covered = {RULE_COVERED}; bins in_use_both = {RULE_IN_USE_BOTH};
      bins in_use_row = {RULE_IN_USE_ROW}; bins in_use_col = {RULE_IN_USE_COL};
      bins stored = {RULE_STORED}; bins row_spill = {RULE_ROW_SPILL};
      bins col_spill = {RULE_COL_SPILL}; bins early_row = {RULE_EARLY_ROW};
      bins early_col = {RULE_EARLY_COL}; bins new_pivot = {RULE_NEW_PIVOT};
      bins overflow = {RULE_OVERFLOW};
    }
  endgroup

  covergroup cg_allocation;
    cp_cause: coverpoint cause {
      bins word_forced_row = {RULE_WORD_FORCED}; bins in_use_row = {RULE_IN_USE_ROW};
      bins in_use_col = {RULE_IN_USE_COL}; bins early_row = {RULE_EARLY_ROW};
      bins early_col = {RULE_EARLY_COL};
    }
    cp_line: coverpoint line {
      bins row_from_pivot = {LINE_ROW_PIVOT}; bins row_from_weak = {LINE_ROW_WEAK};
      bins row_new = {LINE_ROW_NEW}; bins col_from_pivot = {LINE_COL_PIVOT};
      bins col_from_weak = {LINE_COL_WEAK}; bins col_new = {LINE_COL_NEW};
      bins failed = {LINE_FAILED};
    }
    x_cause_line: cross cp_cause, cp_line;
  endgroup

  covergroup cg_release;
    cp_released: coverpoint released {bins row_spill = {0}; bins col_spill = {1};}
  endgroup

  covergroup cg_slot_kind;
    cp_kind: coverpoint kind {
      bins empty = {KIND_EMPTY}; bins pivot = {KIND_PIVOT}; bins pivot_r = {KIND_PIVOT_R};
      bins pivot_c = {KIND_PIVOT_C}; bins line_r = {KIND_LINE_R}; bins line_c = {KIND_LINE_C};
      bins fused_r = {KIND_FUSED_R}; bins fused_c = {KIND_FUSED_C}; bins none_r = {KIND_NONE_R};
      bins none_c = {KIND_NONE_C}; bins weak_r = {KIND_WEAK_R}; bins weak_c = {KIND_WEAK_C};
    }
  endgroup

  covergroup cg_model_result;
    cp_state: coverpoint model_state {
      bins pass = {RES_PASS}; bins repaired = {RES_REPAIRED}; bins unrepairable = {RES_UNREPAIRABLE};
    }
    cp_reason: coverpoint model_reason iff (model_state == RES_UNREPAIRABLE) {
      bins overflow = {WHY_OVERFLOW}; bins exhausted = {WHY_EXHAUSTED}; bins in_use = {WHY_IN_USE};
      bins bad_in_use = {WHY_BAD_IN_USE}; bins no_solution = {WHY_NO_SOLUTION};
    }
  endgroup

  function new();
    cg_session      = new();
    cg_element      = new();
    cg_result       = new();
    cg_fuse         = new();
    cg_phase_event  = new();
    cg_rule         = new();
    cg_allocation   = new();
    cg_release      = new();
    cg_slot_kind    = new();
    cg_model_result = new();
    reset_shadows();
    previous_rst_n = 1'b1;
    status_cycle   = -1;
    trace          = $test$plusargs("TRACE_COVER");
  endfunction

  // The reset values of the interface, section 3
  function void reset_shadows();
    bit [31:0] march_c[6] = '{32'h0012, 32'h00C4, 32'h0064, 32'h00C5, 32'h0065, 32'h0002};
    foreach (mcode[e]) mcode[e] = e < 6 ? march_c[e] : 32'h0;
    options       = 32'h0;
    status        = 32'h0;
    status_cycle  = -1;
    busy          = 1'b0;
  endfunction

  // ----------------------------------------------------------- bus monitor
  // Called at every rising edge with the values before the edge. An APB
  // transfer completes at the edge that ends an access phase with PREADY.
  function void clock(bit rst_n, bit ready, bit fuse_active, bit psel, bit penable, bit pready,
                      bit pwrite, bit [11:0] paddr, bit [31:0] pwdata, bit [31:0] prdata,
                      bit pslverr);
    cycle++;
    if (fuse_active) fuse_cycle = cycle;
    if (!rst_n) begin
      if (previous_rst_n) phase_event(EVENT_RESET);
      reset_shadows();
      previous_rst_n = rst_n;
      return;
    end
    previous_rst_n = rst_n;
    if (!(psel && penable && pready) || pslverr) return;
    if (pwrite) bus_write({paddr[11:2], 2'b00}, pwdata, ready);
    else bus_read({paddr[11:2], 2'b00}, prdata);
  endfunction

  // A START is taken as a session when the block is known to be idle and the
  // reload has finished, the only case in which it is never refused. The
  // block is known to be idle after a reset and after a STATUS read without
  // BUSY.
  function void bus_write(bit [11:0] address, bit [31:0] data, bit ready);
    if (address >= REG_MCODE && address < REG_MCODE + 12'd64) mcode[(address - REG_MCODE) >> 2] = data;
    if (address == REG_OPTIONS) options = data;
    if (address != REG_CTRL) return;
    // START and ABORT in one write is a START
    if (data[0]) begin
      if (!busy && ready) begin
        mode = {data[2], data[3]};
        busy = 1'b1;
        session();
      end
    end else if (data[1]) phase_event(EVENT_ABORT);
  endfunction

  function void bus_read(bit [11:0] address, bit [31:0] data);
    if (address == REG_STATUS) begin
      status       = data;
      status_cycle = cycle;
      busy         = data[0];
    end
    if (address >= REG_RESULT && address < REG_RESULT + 12'd64) begin
      state  = data[2:0];
      reason = data[6:4];
      cg_result.sample();
    end
    if (address == REG_FUSE_STATUS) begin
      outcome = data[2:0];
      cg_fuse.sample();
    end
  endfunction

  function void session();
    order      = options[0];
    background = options[2:1];
    cg_session.sample();
    for (int e = 0; e < 16 && mcode[e][3:1] != 0; e++) begin
      direction  = mcode[e][0];
      operations = mcode[e][3:1] == 3'd7 ? 6 : mcode[e][3:1];
      cg_element.sample();
    end
  endfunction

  // The phase comes from a STATUS read of the running session a few cycles
  // earlier.
  function void phase_event(int kind_of_event);
    bit programming = status[6:4] == 3'd7 && cycle - fuse_cycle <= PHASE_WINDOW;
    if (status_cycle < 0 || !status[0]) return;
    if (cycle - status_cycle > PHASE_WINDOW && !programming) return;
    event_kind = kind_of_event;
    phase      = status[6:4];
    cg_phase_event.sample();
    status_cycle = -1;
  endfunction

  // ------------------------------------------------------- collector replay
  // A failing array word is replayed on a copy of the collector state before
  // it, rule by rule in the order of the specification, and the allocations
  // are read from the slots that change.
  function void seeded(hb_ref_collector state_now);
    for (int k = 0; k < state_now.slots; k++) begin
      kind = state_now.slot_kind[k];
      cg_slot_kind.sample();
    end
  endfunction

  function bit stored(hb_ref_collector s, int r, int c);
    for (int k = 0; k < s.slots; k++) begin
      if (s.slot_kind[k] == KIND_PIVOT && s.slot_row[k] == r && s.slot_col[k] == c) return 1;
      if (s.rspill_valid[k] && s.slot_row[k] == r && s.rspill_col[k] == c) return 1;
      if (s.cspill_valid[k] && s.cspill_row[k] == r && s.slot_col[k] == c) return 1;
    end
    return 0;
  endfunction

  function int single_rule(hb_ref_collector s, int r, int c);
    int i;
    int j;
    if (s.row_covered(r) || s.col_covered(c)) return RULE_COVERED;
    if (s.row_in_use(r) && s.col_in_use(c)) return RULE_IN_USE_BOTH;
    if (s.row_in_use(r)) return RULE_IN_USE_ROW;
    if (s.col_in_use(c)) return RULE_IN_USE_COL;
    if (stored(s, r, c)) return RULE_STORED;
    i = s.row_pivot_slot(r);
    j = s.col_pivot_slot(c);
    if (i != HB_REF_NO_SLOT && !s.rspill_valid[i]) return RULE_ROW_SPILL;
    if (j != HB_REF_NO_SLOT && !s.cspill_valid[j]) return RULE_COL_SPILL;
    if (i != HB_REF_NO_SLOT) return RULE_EARLY_ROW;
    if (j != HB_REF_NO_SLOT) return RULE_EARLY_COL;
    if (s.lowest_empty() == HB_REF_NO_SLOT) return RULE_OVERFLOW;
    return RULE_NEW_PIVOT;
  endfunction

  // Slot changes of one step
  function void changes(int step_rule, hb_ref_collector old_state, hb_ref_collector new_state);
    bit allocation = step_rule inside {RULE_WORD_FORCED, RULE_IN_USE_ROW, RULE_IN_USE_COL,
                                       RULE_EARLY_ROW, RULE_EARLY_COL};
    rule = step_rule;
    cg_rule.sample();
    if (trace) $display("cover: rule %0d, %s", step_rule, new_state.to_string());
    cause = step_rule;
    for (int k = 0; k < new_state.slots; k++) begin
      int from = old_state.slot_kind[k];
      int to = new_state.slot_kind[k];
      line = -1;
      if (from == KIND_PIVOT && to == KIND_PIVOT_R) line = LINE_ROW_PIVOT;
      if (from == KIND_WEAK_C && to == KIND_LINE_R) line = LINE_ROW_WEAK;
      if (from == KIND_EMPTY && to == KIND_LINE_R) line = LINE_ROW_NEW;
      if (from == KIND_PIVOT && to == KIND_PIVOT_C) line = LINE_COL_PIVOT;
      if (from == KIND_WEAK_R && to == KIND_LINE_C) line = LINE_COL_WEAK;
      if (from == KIND_EMPTY && to == KIND_LINE_C) line = LINE_COL_NEW;
      if (allocation && line >= 0) cg_allocation.sample();
      if (old_state.rspill_valid[k] && !new_state.rspill_valid[k]) begin
        released = 0;
        cg_release.sample();
      end
      if (old_state.cspill_valid[k] && !new_state.cspill_valid[k]) begin
        released = 1;
        cg_release.sample();
      end
    end
    if (allocation && new_state.aborted && !old_state.aborted) begin
      line = LINE_FAILED;
      cg_allocation.sample();
    end
    for (int k = 0; k < new_state.slots; k++) begin
      kind = new_state.slot_kind[k];
      cg_slot_kind.sample();
    end
  endfunction

  // Returns the collector after the word, for comparison with the model.
  function hb_ref_collector word(hb_ref_collector old_state, int row, int n, int cols[$]);
    hb_ref_collector work = old_state.copy();
    hb_ref_collector prior;
    int              uncovered = 0;
    if (work.aborted || n == 0) return work;
    work.words++;
    if (work.row_covered(row)) begin
      changes(RULE_WORD_COVERED, work, work);
      return work;
    end
    if (n > work.Sc) uncovered = n;
    else foreach (cols[k]) if (!work.col_covered(cols[k])) uncovered++;
    if (uncovered > work.cols_left()) begin
      prior = work.copy();
      work.forced_row(row);
      changes(RULE_WORD_FORCED, prior, work);
      return work;
    end
    if (n <= work.Sc)
      foreach (cols[k]) begin
        int step_rule;
        if (work.aborted) break;
        prior = work.copy();
        step_rule = single_rule(work, row, cols[k]);
        work.single_fault(row, cols[k]);
        changes(step_rule, prior, work);
      end
    return work;
  endfunction

  function void result(int predicted_state, int predicted_reason);
    model_state  = predicted_state;
    model_reason = predicted_reason;
    cg_model_result.sample();
  endfunction
endclass

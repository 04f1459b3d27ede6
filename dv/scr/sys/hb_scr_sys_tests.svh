// =============================================================================
// hb_scr_sys_tests.svh : tests of the system build
// =============================================================================

// STATUS.PHASE of the engine
localparam int PHASE_FIELD_LSB = 8;

class hb_scr_sys_tests;
  hb_scr_sys_env env;
  int            ring_bits;
  scr_repair_t   fused[$];

  // Short runs reset for exactly one cycle, at points drawn from the seed.
  bit            short_reset;
  int            reset_length = 8;

  function new(hb_scr_sys_env env);
    this.env  = env;
    ring_bits = env.group.chain_bits() + 1;
  endfunction

  // Windows with s_fn_ready low (engine specification, section 11.2). During
  // a copy a full mirror queue holds ready low for at most 4 cycles (row) or
  // 6 (column), and a column copy's retry for at most 5. The update window
  // of a line that is never written has no mirror entry and no crossing
  // write, so n = x = 0 and it lasts 2 cycles for either kind.
  localparam int WINDOW_UNWRITTEN = 2;

  function int copy_hold_bound(int kind);
    return kind == KIND_COLUMN ? 6 : 4;
  endfunction

  // ---------------------------------------------------------------- steps
  task bring_up();
    env.common_reset();
    env.wait_ready();
    env.preload();
    env.start_agents();
    env.traffic(1'b1);
    env.model.repair_enable = 1'b1;
    env.scr_write(SCR_REG_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task reset_engine_model();
    env.model.history.delete();
    for (int m = 0; m < 16; m++)
      for (int e = 0; e < 8; e++) begin
        env.model.bad_row[m][e] = 1'b0;
        env.model.bad_col[m][e] = 1'b0;
      end
  endtask

  // random main cell
  function void pick_cell(int m, output int row, output int mux, output int bit_index);
    row       = env.rng.below(env.group.rows[m]);
    mux       = env.rng.below(env.group.cm[m]);
    bit_index = env.rng.below(env.group.width[m]);
  endfunction

  function int phase_of(bit [31:0] status);
    return int'(status[PHASE_FIELD_LSB+:4]);
  endfunction

  task read_counter(bit [11:0] address, output int value);
    bit [31:0] data;
    env.scr_read(address, data);
    value = int'(data[15:0]);
  endtask

  task wait_counter(bit [11:0] address, int at_least, int limit, string what);
    int value = 0;
    int waited = 0;
    forever begin
      read_counter(address, value);
      if (value >= at_least) break;
      env.stop_on_hang(waited < limit, $sformatf("%s reached %0d within %0d cycles", what,
                                                 at_least, limit));
      env.cycles(128);
      waited += 128;
    end
  endtask

  task wait_status_bit(int field, bit value, int limit, string what);
    bit [31:0] status;
    int        waited = 0;
    forever begin
      env.scr_status(status);
      if (status[field] == value) break;
      env.stop_on_hang(waited < limit, what);
      env.cycles(16);
      waited += 16;
    end
  endtask

  // Expected repair from the model. With keep low the model's chain stays
  // as it was, for a repair that will abort.
  function scr_repair_t expect_repair(int m, int row, int mux, int bit_index, bit keep = 1'b1);
    bit          saved[];
    scr_repair_t want;
    saved = env.model.segment[m];
    void'(env.model.hard_cell(m, row, mux, bit_index));
    want = env.model.last;
    env.sb.note($sformatf("model: result %0d, memory %0d, %s entry %0d, line %0d", want.result,
                          want.memory, want.kind == KIND_COLUMN ? "column" : "row", want.entry,
                          want.line));
    if (!keep) env.model.load_segment(m, saved);
    return want;
  endfunction

  function bit [31:0] last_model_log();
    return scr_log_pack(env.model.logs[env.model.logs.size()-1]);
  endfunction

  // engine repair under traffic
  task repair_cell(int m, output scr_repair_t want, output int row, output int mux,
                   output int bit_index, output bit value);
    bit [31:0] result;
    bit [31:0] expected[$];
    int        count;

    pick_cell(m, row, mux, bit_index);
    env.inject_hard(m, row, mux, bit_index, value);
    want = expect_repair(m, row, mux, bit_index);
    env.scr_control(1'b1, 1'b1);
    env.wait_repair_end(600000, result);
    env.check_result(result, want, RESULT_REPAIRED);
    env.check_chain("after the engine's repair");
    env.check_in_use(m, want);
    env.drain_log();
    expected.push_back(last_model_log());
    env.check_log(env.hard_entry(m, row, env.group.column_of(m, mux, bit_index)), expected,
                  "engine repair");
  endtask

  // -------------------------------------------------------------- tests
  // soft repair fused and reloaded
  task fuse_repair();
    int first = env.seed % 2 == 1 ? 1 : 2;
    bring_up();
    fuse_round(first);

    // A second repair goes into a second fuse block, and the first one comes
    // back at this reload too.
    fuse_round(3 - first);
  endtask

  task fuse_round(int m);
    int          row;
    int          mux;
    int          bit_index;
    bit          value;
    int          state;
    int          reason;
    int          count;
    bit          after[];
    bit [31:0]   status;
    bit [31:0]   ctrl_result;
    int          words[$];
    scr_repair_t want;

    repair_cell(m, want, row, mux, bit_index, value);
    read_counter(SCR_REG_REPAIR_COUNT, count);
    void'(env.sb.compare(count, 1, "REPAIR_COUNT"));
    env.cycles(2000);

    // repair off, scrub off and memory m quiet before the session
    env.scr_control(1'b1, 1'b0);
    env.wait_release();
    env.scr_control(1'b0, 1'b0);
    env.agents[m].running = 1'b0;
    env.wait_agent(m);
    env.cycles(200);
    env.run_session(1 << m, 1'b1, status);
    env.predict(m, state, reason, after);
    env.read_reg(REG_RESULT + 12'(4 * m), ctrl_result);
    void'(env.sb.compare(result_state(ctrl_result), state,
                         $sformatf("controller RESULT[%0d].STATE", m)));
    void'(env.sb.compare(result_unfused(ctrl_result), 1, $sformatf(
                         "controller RESULT[%0d].UNFUSED counts the soft repair", m)));
    void'(env.sb.compare(status[2], 0, "controller STATUS.ERROR"));
    env.sb.note($sformatf("controller RESULT[%0d] 0x%05h after the session with fuse programming",
                          m, ctrl_result));
    env.check_fuse(1'b1);
    env.agents[m].forget();
    fused.push_back(want);

    // common reset and reload
    env.common_reset();
    reset_engine_model();
    env.wait_ready();
    env.check_chain("after the reload");
    foreach (fused[k]) env.check_in_use(fused[k].memory, fused[k]);
    env.traffic(1'b1);
    env.line_words(m, want.kind == KIND_COLUMN, want.line, words);
    env.agents[m].protect.delete(env.agents[m].address(row, mux));
    env.rewrite_exact(m, words, env.agents[m].address(row, mux), bit_index, value);

    // clean scrub pass
    env.scr_control(1'b1, 1'b0);
    wait_counter(SCR_REG_PASS_COUNT, 1, 200000, "PASS_COUNT");
    read_counter(SCR_REG_HARD_COUNT, count);
    void'(env.sb.compare(count, 0, "HARD_COUNT after the reload"));
    read_counter(SCR_REG_SOFT_COUNT, count);
    void'(env.sb.compare(count, 0, "SOFT_COUNT after the reload"));
    read_counter(SCR_REG_UNCORR_COUNT, count);
    void'(env.sb.compare(count, 0, "UNCORR_COUNT after the reload"));
    env.scr_control(1'b0, 1'b0);
    env.wait_release();
  endtask

  // unfused repair lost at reload
  task reload_drop();
    int          m = env.rng.below(3);
    int          row;
    int          mux;
    int          bit_index;
    bit          value;
    int          hard_before;
    int          repairs;
    int          words[$];
    int          address;
    scr_repair_t want;
    longint      checked;

    bring_up();
    repair_cell(m, want, row, mux, bit_index, value);
    env.scr_control(1'b1, 1'b0);
    env.wait_release();
    read_counter(SCR_REG_HARD_COUNT, hard_before);

    // The spare's data goes with the repair, so memory m stops until the
    // line has been written again.
    env.agents[m].running = 1'b0;
    env.wait_agent(m);
    env.reset(8);
    env.wait_ready();
    env.clear_model_chain();
    env.check_chain("after the controller's reload");
    if (want.kind == KIND_COLUMN)
      void'(env.sb.compare(srams[m].col_entry[want.line], -1, "column back on its main cells"));
    else void'(env.sb.compare(srams[m].row_entry[want.line], -1, "row back on its main cells"));

    env.line_words(m, want.kind == KIND_COLUMN, want.line, words);
    env.forget_words(m, words);
    address = env.agents[m].address(row, mux);
    env.agents[m].running = 1'b1;

    // stuck cell visible again
    begin
      hb_scr_access_t access;
      access.write   = 1'b1;
      access.address = address;
      do access.data = env.agents[m].random_codeword(); while (access.data[bit_index] == value);
      env.agents[m].script.push_back(access);
      env.agents[m].script.push_back('{1'b0, address, '0});
      checked = env.agents[m].reads_corrected;
      env.wait_agent(m);
      void'(env.sb.check(env.agents[m].reads_corrected > checked, $sformatf(
                         "memory %0d word 0x%0h reads one bit wrong without the repair", m,
                         address)));
    end
    wait_counter(SCR_REG_HARD_COUNT, hard_before + 1, 200000, "HARD_COUNT");
    env.drain_log();
    begin
      int column = env.group.column_of(m, mux, bit_index);
      bit found = 0;
      foreach (env.logged[k]) if (env.logged[k] == env.hard_entry(m, row, column)) found = 1;
      void'(env.sb.check(found, "HARD logged again for the cell"));
      env.logged.delete();
    end
    read_counter(SCR_REG_REPAIR_COUNT, repairs);
    void'(env.sb.compare(repairs, 1, "no repair with REPAIR_EN low"));
  endtask

  // controller reset during a repair
  task ctrl_reset_case(int m, bit in_rotation);
    int          row;
    int          mux;
    int          bit_index;
    bit          value;
    longint      shifts_start;
    longint      updates_start;
    longint      release_cycle;
    longint      shifts_at_reset;
    bit [31:0]   status;
    bit [31:0]   result;
    bit [31:0]   expected[$];
    scr_repair_t want;
    string       where = in_rotation ? "write rotation" : "copy";

    pick_cell(m, row, mux, bit_index);
    env.inject_hard(m, row, mux, bit_index, value);
    want = expect_repair(m, row, mux, bit_index, 1'b0);
    shifts_start  = env.sys.shifts;
    updates_start = env.sys.updates;
    env.scr_write(SCR_REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.scr_control(1'b1, 1'b1);

    // the point of the reset
    if (in_rotation) begin
      env.wait_shifts(shifts_start + ring_bits + 40);
      env.scr_status(status);
      void'(env.sb.compare(phase_of(status), PHASE_COPY, "PHASE in the write rotation"));
      env.wait_shifts(shifts_start + ring_bits +
                      (short_reset ? 45 + env.rng.below(ring_bits - 60) : 90));
    end else begin
      // A column copy outlasts the write rotation by about 9 rows(m) - L.
      int span = 9 * env.group.rows[m] - ring_bits - 100;
      env.wait_shifts(shifts_start + 2 * ring_bits);
      env.cycles(short_reset && want.kind == KIND_COLUMN && span > 1 ? 30 + env.rng.below(span) :
                 30);
      env.scr_status(status);
      void'(env.sb.compare(phase_of(status), PHASE_COPY, "PHASE in the copy after the rotation"));
    end
    void'(env.sb.compare(env.sys.updates, updates_start,
                         $sformatf("no update before the %s ended", where)));
    env.traffic(1'b1, 100, 30);
    env.controller_reset(reset_length, shifts_at_reset);
    void'(env.sb.check(env.sys.shifts - shifts_at_reset <= 1, $sformatf(
                       "%0d shifts after the first reset cycle, the grant falls at once",
                       env.sys.shifts - shifts_at_reset)));
    release_cycle = env.vif.released;
    env.cycles(copy_hold_bound(want.kind) + 2);
    env.traffic(1'b1);
    void'(env.check_first_cycle_held(release_cycle, m, copy_hold_bound(want.kind),
                                     "the controller's reset"));

    env.scr_status(status);
    void'(env.sb.compare(status[STATUS_CHAIN_GRANT], 0, "grant low after the controller's reset"));
    env.wait_repair_end(100000, result);
    env.check_result(result, want, RESULT_ABORTED);
    env.drain_log();
    expected.push_back(env.line_entry(LOG_ABORT, want, WHY_GRANT_LOST));
    env.check_log(env.hard_entry(m, row, env.group.column_of(m, mux, bit_index)), expected,
                  $sformatf("abort in the %s", where));

    env.wait_ready();
    void'(env.sb.compare(env.sys.updates, updates_start + 1, "only the reload's update"));
    env.check_chain($sformatf("after the reload that cut the %s", where));

    // the cell is found again and repaired
    want = expect_repair(m, row, mux, bit_index);
    env.wait_repair_end(600000, result);
    env.check_result(result, want, RESULT_REPAIRED);
    env.check_chain("after the repair that followed the reload");
    env.check_in_use(m, want);
    env.drain_log();
    expected.delete();
    expected.push_back(last_model_log());
    env.check_log(env.hard_entry(m, row, env.group.column_of(m, mux, bit_index)), expected,
                  "repair after the reload");
  endtask

  // controller reset in the update window
  task ctrl_reset_window(int m, bit early);
    int          row;
    int          mux;
    int          bit_index;
    bit          value;
    int          waited = 0;
    int          words[$];
    bit          pulsed;
    longint      shifts_start;
    longint      updates_start;
    longint      release_cycle;
    bit [31:0]   result;
    bit [31:0]   abort_entry;
    int          held_after;
    scr_repair_t want;

    pick_cell(m, row, mux, bit_index);
    env.inject_hard(m, row, mux, bit_index, value);
    want = expect_repair(m, row, mux, bit_index, 1'b0);

    // The line is never written, so its main cells and its spare agree
    // whether or not the strobe comes before the reset.
    env.line_words(m, want.kind == KIND_COLUMN, want.line, words);
    foreach (words[k]) env.agents[m].protect[words[k]] = 1'b1;

    shifts_start  = env.sys.shifts;
    updates_start = env.sys.updates;
    env.scr_write(SCR_REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.scr_control(1'b1, 1'b1);
    env.wait_shifts(shifts_start + 2 * ring_bits);
    env.traffic(1'b1, 100, 30);
    while (env.sys.fn_ready[m] !== 1'b0 && waited < 200) begin
      @(negedge env.vif.clk);
      waited++;
    end
    env.stop_on_hang(env.sys.fn_ready[m] === 1'b0, "update window opened after the write rotation");

    // An early reset is driven at this falling edge, so the edge that ends
    // the window's first cycle samples it and the strobe cannot pass.
    if (early) begin
      env.vif.rst_n = 1'b0;
      env.apb.idle();
      env.cycles(reset_length);
      #1 env.vif.rst_n = 1'b1;
    end else begin
      if (short_reset) env.cycles(env.rng.below(20));
      env.reset(reset_length);
    end
    pulsed        = env.sys.updates != updates_start;
    release_cycle = env.vif.released;
    env.cycles(WINDOW_UNWRITTEN + 2);
    env.traffic(1'b1);
    held_after = env.check_first_cycle_held(release_cycle, m, WINDOW_UNWRITTEN,
                                            "the controller's reset in the update window");
    if (pulsed) env.sb.note("controller reset after the strobe");
    else env.sb.note("controller reset before the strobe");

    env.wait_repair_end(100000, result);
    abort_entry = env.line_entry(LOG_ABORT, want, WHY_GRANT_LOST);
    env.drain_log();
    if (!pulsed) begin
      bit [31:0] expected[$];
      expected.push_back(abort_entry);
      env.check_result(result, want, RESULT_ABORTED);
      env.check_log(env.hard_entry(m, row, env.group.column_of(m, mux, bit_index)), expected,
                    "abort in the update window");
    end else begin
      void'(env.sb.check(result[3:0] == RESULT_ABORTED || result[3:0] == RESULT_REPAIRED,
                         $sformatf("REPAIR_RESULT.RESULT %0d after the strobe", result[3:0])));
      env.logged.delete();
    end

    env.wait_ready();
    void'(env.sb.compare(pulsed, !early, "strobe before the reset"));
    void'(env.sb.compare(env.sys.updates, updates_start + pulsed + 1, "updates up to the reload"));
    env.check_chain("after the reload that cut the update window");
    void'(env.sb.compare(env.agents[m].ready_low_after(release_cycle), held_after, $sformatf(
                         "memory %0d ready held after the reset only by the window", m)));
  endtask

  // The reload drops every soft repair that is not fused, so one run takes
  // one case by its seed: the copy, the write rotation, or the update window
  // before or after the strobe.
  task ctrl_reset();
    bring_up();
    case (env.seed % 4)
      1:       ctrl_reset_case(1, 1'b0);
      2:       ctrl_reset_case(2, 1'b1);
      3:       ctrl_reset_window(2, 1'b1);
      default: ctrl_reset_window(2, 1'b0);
    endcase
  endtask

  // engine reset in mid-rotation
  task reload_required();
    int          m = 2;
    int          row;
    int          mux;
    int          bit_index;
    bit          value;
    longint      shifts_start;
    longint      updates_start;
    longint      release_cycle;
    longint      shifts_held;
    bit [31:0]   status;
    bit [31:0]   control;
    bit [31:0]   result;
    scr_repair_t want;

    bring_up();
    pick_cell(m, row, mux, bit_index);
    env.inject_hard(m, row, mux, bit_index, value);
    shifts_start  = env.sys.shifts;
    updates_start = env.sys.updates;
    env.scr_control(1'b1, 1'b1);
    env.wait_shifts(shifts_start + ring_bits +
                    (short_reset ? 20 + env.rng.below(ring_bits - 40) : 90));
    env.traffic(1'b1, 100, 30);
    engine_reset_first_cycle(m, env.agents[m].address(row, mux), control);
    release_cycle = env.scr_vif.released;
    env.cycles(4);
    env.traffic(1'b1);
    env.check_first_cycle(release_cycle, "the engine's reset");
    reset_engine_model();
    void'(env.sb.compare(env.sys.updates, updates_start, "no update from the cut rotation"));
    void'(env.sb.compare(env.sys.reload_required, 1, "reload_required after the engine's reset"));
    void'(env.sb.compare(control, 0, "CTRL read in the first cycle after the engine's reset"));

    // repair on again: the request waits without a grant
    env.scr_control(1'b1, 1'b1);
    wait_status_bit(STATUS_CHAIN_REQUEST, 1'b1, 200000, "engine requests the chain again");
    shifts_held = env.sys.shifts;
    repeat (40) begin
      env.cycles(50);
      env.scr_status(status);
      void'(env.sb.compare(status[STATUS_CHAIN_GRANT], 0, "no grant while reload_required"));
    end
    void'(env.sb.compare(env.sys.shifts, shifts_held, "no shift while reload_required"));
    void'(env.sb.compare(env.sys.reload_required, 1, "reload_required held until a reload"));

    // the controller's reload ends it
    want = expect_repair(m, row, mux, bit_index);
    env.reset(reset_length);
    env.scr_status(status);
    void'(env.sb.compare(status[STATUS_CHAIN_GRANT], 0, "no grant during the reload"));
    env.wait_ready();
    env.cycles(4);
    void'(env.sb.compare(env.sys.reload_required, 0, "reload_required low after the reload"));
    env.wait_repair_end(600000, result);
    env.check_result(result, want, RESULT_REPAIRED);
    env.check_chain("after the repair that followed the reload");
    env.check_in_use(m, want);

    // HARD found by the first-cycle event
    env.drain_log();
    begin
      int         column = env.group.column_of(m, mux, bit_index);
      bit [31:0]  by_event = scr_log_pack(scr_log(LOG_HARD, m, row, column, 1));
      bit [31:0]  repair = last_model_log();
      int         events = 0;
      int         repairs = 0;
      foreach (env.logged[k]) begin
        if (env.logged[k] == by_event) events++;
        else if (env.logged[k] == repair) repairs++;
        else if (env.logged[k] != env.hard_entry(m, row, column))
          void'(env.sb.check(0, $sformatf("unexpected log entry %s", scr_log_text(env.logged[k]))));
      end
      void'(env.sb.check(events > 0, "HARD logged by the event read"));
      void'(env.sb.compare(repairs, 1, "REPAIR logged once"));
      env.logged.delete();
    end
  endtask

  // engine reset, then APB read and event
  task engine_reset_first_cycle(int m, int address, output bit [31:0] control);
    bit error;
    bit completed;
    @(posedge env.vif.clk);
    #1 env.scr_vif.rst_n = 1'b0;
    env.scr_apb.idle();
    env.cycles(short_reset ? reset_length : 4);
    #1;
    env.scr_vif.rst_n    = 1'b1;
    env.sys.event_valid  = 1'b1;
    env.sys.event_memory = 2'(m);
    env.sys.event_addr   = 13'(address);
    env.scr_apb.setup(1'b0, SCR_REG_CTRL, 32'h0, 4'h0);
    @(posedge env.vif.clk);
    #1 env.sys.event_valid = 1'b0;
    env.scr_vif.penable = 1'b1;
    begin
      int waited = 0;
      forever begin
        @(negedge env.vif.clk);
        if (env.scr_vif.pready === 1'b1 || ++waited >= 64) break;
      end
      control   = env.scr_vif.prdata;
      error     = env.scr_vif.pslverr;
      completed = env.scr_vif.pready === 1'b1;
    end
    @(posedge env.vif.clk);
    #1 env.scr_apb.idle();
    void'(env.sb.check(completed && !error,
                       "APB read started in the first cycle after the engine's reset"));
  endtask

  // controller session under a held grant
  task session_held();
    int          m = 1;
    int          session_memory = 3;
    int          row;
    int          mux;
    int          bit_index;
    bit          value;
    int          state;
    int          reason;
    bit          after[];
    bit          shift_before[4][];
    bit          active_before[4][];
    longint      shifts_start;
    longint      updates_start;
    bit [31:0]   status;
    bit [31:0]   ctrl_result;
    bit [31:0]   result;
    scr_repair_t want;

    bring_up();
    pick_cell(m, row, mux, bit_index);
    env.inject_hard(m, row, mux, bit_index, value);
    want = expect_repair(m, row, mux, bit_index);
    env.scr_write(SCR_REG_MEM_ENABLE, 32'h7);
    env.scr_control(1'b1, 1'b1);

    // Reads on every cycle of memory m with the guard off keep the repair
    // in its spare test, holding the grant.
    wait_status_bit(STATUS_CHAIN_GRANT, 1'b1, 200000, "engine holds the grant");
    env.scr_write(SCR_REG_STEAL, 32'h0);
    env.agents[m].load        = 100;
    env.agents[m].write_share = 0;
    env.cycles(3 * ring_bits);
    env.scr_status(status);
    void'(env.sb.compare(phase_of(status), PHASE_TEST, "engine held in its spare test"));

    env.agents[session_memory].running = 1'b0;
    env.wait_agent(session_memory);
    begin
      int cell_row = env.rng.below(env.group.rows[session_memory]);
      int cell_col = env.rng.below(env.group.columns(session_memory));
      srams[session_memory].stuck_at(AREA_MAIN, cell_row, cell_col, 1'b1);
    end
    for (int k = 0; k < 4; k++) begin
      shift_before[k]  = srams[k].shift_reg;
      active_before[k] = srams[k].active_reg;
    end
    shifts_start  = env.sys.shifts;
    updates_start = env.sys.updates;

    env.run_session(1 << session_memory, 1'b0, status);
    env.predict(session_memory, state, reason, after);
    env.read_reg(REG_RESULT + 12'(4 * session_memory), ctrl_result);
    void'(env.sb.compare(result_state(ctrl_result), state, "controller RESULT.STATE"));
    void'(env.sb.compare(state, RES_REPAIRED, "controller repairs the session memory"));
    void'(env.sb.compare(env.sys.shifts, shifts_start, "controller shifts dropped"));
    void'(env.sb.compare(env.sys.updates, updates_start, "controller update dropped"));
    for (int k = 0; k < 4; k++) begin
      void'(env.sb.check(env.same_bits(srams[k].shift_reg, shift_before[k]), $sformatf(
                         "memory %0d ring unchanged by the held session", k)));
      void'(env.sb.check(env.same_bits(srams[k].active_reg, active_before[k]), $sformatf(
                         "memory %0d active repair unchanged by the held session", k)));
    end
    env.scr_status(status);
    void'(env.sb.compare(status[STATUS_CHAIN_GRANT], 1,
                         "engine held the grant through the session"));

    // released, the engine finishes its own repair
    env.agents[session_memory].forget();
    env.agents[session_memory].running = 1'b1;
    env.agents[m].load        = 40;
    env.agents[m].write_share = 30;
    env.scr_write(SCR_REG_STEAL, 32'(SCR_STEAL_RESET));
    env.wait_repair_end(600000, result);
    env.check_result(result, want, RESULT_REPAIRED);
    env.check_chain("after the engine's repair, the controller's write lost");
    env.check_in_use(m, want);
  endtask
endclass

// ---------------------------------------------------------------- selector
task automatic run(virtual hb_tb_if ctrl_vif, virtual hb_tb_if scr_vif,
                   virtual hb_scr_sys_if sys_vif, hb_build_cfg build, string name, int seed,
                   output bit passed);
  hb_scr_sys_env   env   = new(ctrl_vif, scr_vif, sys_vif, build, name, seed);
  hb_scr_sys_tests tests = new(env);
  case (name)
    "sys_fuse_repair":     tests.fuse_repair();
    "sys_reload_drop":     tests.reload_drop();
    "sys_ctrl_reset":      tests.ctrl_reset();
    "sys_reload_required": tests.reload_required();
    "sys_ctrl_reset_short": begin
      tests.short_reset  = 1'b1;
      tests.reset_length = 1;
      tests.ctrl_reset();
    end
    "sys_reload_required_short": begin
      tests.short_reset  = 1'b1;
      tests.reset_length = 1;
      tests.reload_required();
    end
    "sys_session_held":    tests.session_held();
    default:               void'(env.sb.check(0, $sformatf("unknown test %s", name)));
  endcase
  env.finish();
  passed = env.sb.passed();
endtask

// =============================================================================
// hb_test_abort_analysis.sv : ABORT during a long redundancy search
// =============================================================================

class hb_test_abort_analysis extends hb_test_collector_base;
  // The search takes one assignment a cycle and the abort stops it, so an
  // ABORT that takes effect LEAD or more cycles before the unaborted analysis
  // ends must bring DONE at least LEAD / 2 cycles before that end. The small
  // build searches only C(6,3) = 20 assignments, so its lead is one search.
  localparam int LEAD_LARGE = 100;
  localparam int LEAD_SMALL = 20;

  int     m;
  int     later;
  int     spares;
  longint start_cycle;

  // unaborted session, cycles from START
  longint analysis_first;
  longint analysis_last;
  longint analysis_end;
  longint done_unaborted;

  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int lead = env.build.is_large ? LEAD_LARGE : LEAD_SMALL;
    int offsets[$];

    m      = env.build.is_large ? 1 : 0;
    later  = m + 1;
    spares = env.build.spare_rows;
    env.options = 3'((env.seed - 1) % 8);
    env.sb.note($sformatf("OPTIONS %0d", env.options));
    bring_up();
    void'(env.sb.check(env.build.sr_m[m] == spares && env.build.sc_m[m] == spares &&
                       env.build.spare_cols == spares, $sformatf(
                       "memory %0d has every spare of both kinds", m)));
    place_faults();

    unaborted();

    // earliest point, a point drawn from the seed, and exactly the lead
    // before the end
    offsets.push_back(2);
    offsets.push_back(2 + env.rng.below(int'(analysis_end - analysis_first) - 4));
    offsets.push_back(analysis_end - lead - 1 - analysis_first);
    foreach (offsets[k]) begin
      if (!env.sb.check(offsets[k] >= 2, $sformatf(
                        "ABORT point %0d cycles into an analysis of %0d cycles", offsets[k],
                        analysis_end - analysis_first))) continue;
      aborted(offsets[k], lead);
    end
  endtask

  // ----------------------------------------------------------------- faults
  // 2S pivots in mux 0 on ascending rows, in slot order whatever the address
  // order. The first S each get a column spill from a later row, the others
  // a row spill from a higher bit of the same word. With no EMPTY slot every
  // spill must be covered, so the only feasible assignment makes the first S
  // slots columns and the rest rows. That is the last one searched.
  function void place_faults();
    for (int k = 0; k < 2 * spares; k++) begin
      int row = 8 + 2 * k;
      place(row, column(m, 0, k));
      if (k < spares) place(100 + k, column(m, 0, k));
      else place(row, column(m, 0, k + spares));
    end
  endfunction

  // Stuck at the inverse background, so every r0 read of the cell fails.
  function void place(int row, int col);
    bit value;
    case (env.options[2:1])
      BG_CHECKER: value = row[0] ^ col[0];
      BG_ROW:     value = row[0];
      BG_COLUMN:  value = col[0];
      default:    value = 1'b0;
    endcase
    stuck(m, row, col, !value);
  endfunction

  // --------------------------------------------------------------- bus steps
  task wait_cycle(longint c);
    while (env.vif.cycle < c) begin
      @(posedge env.vif.clk);
      #1;
    end
  endtask

  // One access with its setup phase in the current cycle.
  task access_now(bit write, bit [11:0] address, bit [31:0] data, output bit [31:0] read_data);
    bit error;
    bit completed;
    env.apb.setup(write, address, data, 4'hF);
    env.apb.finish(read_data, error, completed);
    void'(env.sb.check(completed && !error, $sformatf("%s of 0x%03h completed without PSLVERR",
                                                      write ? "write" : "read", address)));
  endtask

  // START with its setup phase in start_cycle
  task start_timed();
    bit [31:0] unused;
    for (int k = 0; k < env.build.memories; k++) begin
      srams[k].fails.delete();
      srams[k].reads      = 0;
      srams[k].writes     = 0;
      env.chain_before[k] = srams[k].shift_reg;
    end
    env.write_reg(REG_OPTIONS, 32'(env.options));
    env.write_reg(REG_MEM_MASK, 32'((1 << m) | (1 << later)));
    env.write_reg(REG_CTRL, 32'h0);
    start_cycle = env.vif.cycle;
    access_now(1'b1, REG_CTRL, CTRL_START, unused);
  endtask

  function bit in_analysis(bit [31:0] status);
    return status[0] && status[6:4] == 3'd5 && status[11:8] == 4'(m);
  endfunction

  // Back-to-back STATUS reads until DONE. Returns the setup cycle, from
  // START, of the first read that shows DONE.
  task poll_done(output longint done, output bit [31:0] status);
    done = -1;
    for (int k = 0; k < env.wait_limit / 2; k++) begin
      longint setup = env.vif.cycle - start_cycle;
      access_now(1'b0, REG_STATUS, 32'h0, status);
      if (status[1] && !status[0]) begin
        done = setup;
        break;
      end
    end
    env.stop_on_hang(done >= 0, "session ended");
    env.check_models("session");
  endtask

  // ------------------------------------------------------- unaborted session
  task unaborted();
    bit [31:0] status;
    bit [31:0] latency_first;
    int        search = env.choose(2 * spares, spares);
    int        state;
    int        reason;
    bit        after[];

    start_timed();
    analysis_first = -1;
    analysis_last  = -1;
    analysis_end   = -1;
    done_unaborted = -1;
    for (int k = 0; k < env.wait_limit / 2 && done_unaborted < 0; k++) begin
      longint setup = env.vif.cycle - start_cycle;
      access_now(1'b0, REG_STATUS, 32'h0, status);
      if (in_analysis(status)) begin
        if (analysis_first < 0) analysis_first = setup;
        analysis_last = setup;
      end else if (analysis_last >= 0 && analysis_end < 0) begin
        analysis_end = setup;
        env.read_reg(REG_LATENCY, latency_first);
      end
      if (status[1] && !status[0]) done_unaborted = setup;
    end
    env.stop_on_hang(done_unaborted >= 0 && analysis_end > 0, $sformatf(
                     "unaborted session: analysis of memory %0d from %0d to %0d, DONE at %0d", m,
                     analysis_first, analysis_end, done_unaborted));
    env.check_models("unaborted session");
    env.sb.note($sformatf("unaborted: PHASE 5 read from cycle %0d to %0d, gone at %0d, DONE at %0d",
                          analysis_first, analysis_last, analysis_end, done_unaborted));
    void'(env.sb.check(!status[2], "STATUS.ERROR clear after the unaborted session"));

    // the model searches every assignment and repairs
    model = replay(m);
    void'(env.sb.compare(model.ra.visited, search, "model: assignments visited"));
    void'(env.sb.compare(model.ra.assignment, ((1 << spares) - 1) << spares,
                         "model: winning assignment"));
    expect_lines(spares, spares, "unaborted session");
    void'(env.sb.check(analysis_end - analysis_first >= search, $sformatf(
                       "PHASE 5 seen for %0d cycles, at least the %0d of the search",
                       analysis_end - analysis_first, search)));
    void'(env.sb.check(latency_first >= search && latency_first <= search + 32, $sformatf(
                       "LATENCY %0d of memory %0d between %0d and %0d", latency_first, m, search,
                       search + 32)));

    env.predict(m, state, reason, after);
    expect_state(state, RES_REPAIRED, "unaborted session: model state");
    check_memories(state, reason, after, "unaborted session");
  endtask

  // RESULT, chain and active repair of every memory after a session of m
  // and the later memory. The later memory has no fault.
  task check_memories(int state, int reason, bit after[], string when);
    bit [31:0] result;
    for (int k = 0; k < env.build.memories; k++) begin
      bit want[] = k == m ? after : env.chain_before[k];
      int want_state = k == m ? state : k == later && state != RES_ABORTED ? RES_PASS :
          RES_NOT_RUN;
      env.read_reg(REG_RESULT + 12'(4 * k), result);
      void'(env.sb.compare(result[2:0], want_state, $sformatf("%s: RESULT[%0d].STATE", when, k)));
      if (k == m && state != RES_ABORTED)
        void'(env.sb.compare(result[6:4], reason, $sformatf("%s: RESULT[%0d].REASON", when, k)));
      void'(env.sb.check(env.same_bits(srams[k].shift_reg, want), $sformatf(
                         "%s: memory %0d chain %s, expected %s", when, k,
                         srams[k].chain_text(srams[k].shift_reg), srams[k].chain_text(want))));
      void'(env.sb.check(env.same_bits(srams[k].active_reg, srams[k].shift_reg), $sformatf(
                         "%s: memory %0d active repair equals the chain", when, k)));
      if (k != m && k != later)
        void'(env.sb.compare(srams[k].reads + srams[k].writes, 0, $sformatf(
                             "%s: operations on memory %0d", when, k)));
    end
  endtask

  // --------------------------------------------------------- aborted session
  // Sessions repeat cycle for cycle from START, so the ABORT goes to a
  // known point of the analysis.
  task aborted(longint offset, int lead);
    bit [31:0] status;
    bit [31:0] unused;
    longint    abort_setup = analysis_first + offset;
    longint    effect = abort_setup + 1;
    longint    done;
    longint    ahead = analysis_end - effect;
    longint    saved;
    int        memories[$] = '{m, later};
    int        states[$];
    string     when = $sformatf("ABORT %0d cycles into the analysis", offset);

    env.reset();
    env.wait_ready();
    start_timed();
    wait_cycle(start_cycle + abort_setup - 2);
    access_now(1'b0, REG_STATUS, 32'h0, status);
    void'(env.sb.check(in_analysis(status), $sformatf("%s: STATUS 0x%03h before the ABORT", when,
                                                      status)));
    access_now(1'b1, REG_CTRL, CTRL_ABORT, unused);
    poll_done(done, status);
    saved = analysis_end - done;
    env.sb.note($sformatf({"%s: effect at cycle %0d, %0d before the unaborted analysis ends, ",
                           "DONE %0d cycles after it and %0d before that end"}, when, effect,
                          ahead, done - effect, saved));

    // timing bound
    void'(env.sb.check(done > effect, $sformatf("%s: DONE after the ABORT", when)));
    if (ahead >= lead)
      void'(env.sb.check(saved >= ahead / 2, $sformatf(
                         "%s: DONE %0d cycles before the unaborted analysis end, at least %0d",
                         when, saved, ahead / 2)));

    // outcome
    void'(env.sb.check(status[2], {when, ": STATUS.ERROR"}));
    void'(env.sb.compare(srams[later].reads + srams[later].writes, 0,
                         {when, ": operations on the later memory"}));
    check_memories(RES_ABORTED, WHY_NONE, env.chain_before[m], when);

    // the next session is normal
    group_session(memories, states);
    if (env.sb.compare(states.size(), 2, {when, ": memories of the next session"})) begin
      expect_state(states[0], RES_REPAIRED, {when, ": next session, memory under test"});
      expect_state(states[1], RES_PASS, {when, ": next session, later memory"});
      rerun(m, states[0]);
    end
  endtask
endclass

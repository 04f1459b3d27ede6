// =============================================================================
// hb_tan_sys_env.svh : four controllers, the host port and the shared box
// =============================================================================

class hb_tan_sys_env;
  virtual hb_tan_host_if vif;
  virtual hb_tan_sys_if  cif;
  hb_tan_host_driver     host;
  hb_tan_ref             ref_model;
  hb_tan_scoreboard      sb;
  hb_rng                 rng;
  hb_tan_unit            units[4];
  int                    seed;
  int                    wait_limit = 4000000;
  bit [2:0]              options;
  bit                    use_irq;
  longint                longest_access;

  // test build: windows (base, size in bits) and the box's reset timing
  int                    window_base[4] = '{0, 1024, 3072, 4608};
  int                    window_size[4] = '{1024, 2048, 1536, 1024};
  int                    box_bits = 8192;
  int                    box_read = 6;
  int                    box_pulse = 12;

  // hop allowance for the ready and irq summaries
  int                    summary_cycles = 32;

  // cycle counts of the last reload
  longint                release_cycle;
  longint                reload_cycles[4];

  // worst fuse wait W of each leaf since the last clear, first request flit
  // to the box port
  longint                box_wait_worst[4];

  function new(virtual hb_tan_host_if vif, virtual hb_tan_sys_if cif, string test, int seed);
    this.vif  = vif;
    this.cif  = cif;
    this.seed = seed;
    host      = new(vif);
    sb        = new(test, "tan_test", seed);
    void'($value$plusargs("MAX_MESSAGES=%d", sb.max_messages));
    rng       = new(64'(seed) * 64'd7919 + 64'd5);
    ref_model = new(4, box_bits, box_read, box_pulse);
    ref_model.trace = $test$plusargs("TAN_MODEL_TRACE");
    for (int k = 0; k < 4; k++) begin
      ref_model.set_window(k, window_base[k], window_size[k]);
      units[k] = new(this, k, window_base[k], window_size[k]);
    end
  endfunction

  // --------------------------------------------------------- network model
  // Feeds the model, once a cycle, with what the edge before saw: dropped
  // requests, the network reset, new requests, finished box accesses, then
  // answers, in that order.
  task monitor();
    forever begin
      hb_tan_probe_pkg::hb_tan_event_t batch[$];
      @(negedge vif.clk);
      batch = hb_tan_probe_pkg::events;
      hb_tan_probe_pkg::events.delete();
      for (int kind = hb_tan_probe_pkg::EVENT_ABANDON; kind <= hb_tan_probe_pkg::EVENT_REQUEST;
           kind++)
        foreach (batch[k])
          if (batch[k].kind == kind)
            case (kind)
              hb_tan_probe_pkg::EVENT_ABANDON: ref_model.fuse_abandon(batch[k].leaf);
              hb_tan_probe_pkg::EVENT_NET_RESET: ref_model.network_reset(batch[k].cycle);
              default:
              ref_model.fuse_request(batch[k].leaf, batch[k].pulse, batch[k].address,
                                     batch[k].cycle);
            endcase
      while (fuse_box.log.size() > 0) begin
        hb_tan_box_access access = fuse_box.log.pop_front();
        ref_model.box_access(access.pulse, access.address, access.length, access.start_cycle,
                             access.end_cycle, access.cut);
      end
      foreach (batch[k])
        if (batch[k].kind == hb_tan_probe_pkg::EVENT_ANSWER)
          void'(ref_model.fuse_answer(batch[k].leaf, batch[k].data, batch[k].cycle));
      for (int k = 0; k < 4; k++)
        ref_model.set_leaf_levels(k, hb_tan_probe_pkg::irq[k], hb_tan_probe_pkg::ready[k]);
    end
  endtask

  // Model findings so far, and nothing in flight once every controller is
  // idle
  function void check_network(string when, bit idle = 1);
    if (idle) ref_model.settle(when);
    foreach (ref_model.errors[k]) void'(sb.check(0, $sformatf("%s: network model: %s", when,
                                                               ref_model.errors[k])));
    ref_model.errors.delete();
    void'(sb.compare(hb_tan_probe_pkg::anomalies, 0, $sformatf(
                     "%s: fuse requests opened with wait low or dropped without a reset", when)));
  endfunction

  // PREADY is low in every cycle of a network reset and in the first cycle
  // after it.
  task watch_pready();
    bit after_reset = 1'b0;
    forever begin
      @(negedge vif.clk);
      if ((vif.rst_n !== 1'b1 || after_reset) && vif.pready !== 1'b0)
        void'(sb.check(0, $sformatf("PREADY high %s at cycle %0d", vif.rst_n !== 1'b1 ?
                                    "in reset" : "in the first cycle after reset", now() + 1)));
      @(posedge vif.clk);
      after_reset = vif.rst_n === 1'b0;
    end
  endtask

  // ---------------------------------------------------------------- helpers
  task cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  function bit same_bits(bit a[], bit b[]);
    if (a.size() != b.size()) return 0;
    foreach (a[k]) if (a[k] != b[k]) return 0;
    return 1;
  endfunction

  function int choose(int n, int k);
    longint value = 1;
    for (int i = 1; i <= k; i++) value = value * (n - k + i) / i;
    return int'(value);
  endfunction

  function longint now();
    return hb_tan_probe_pkg::cycle;
  endfunction

  function void check_models(string when);
    for (int s = 0; s < 16; s++) begin
      foreach (srams[s].errors[k])
        void'(sb.check(0, $sformatf("%s: leaf %0d %s", when, s / 4, srams[s].errors[k])));
      srams[s].errors.delete();
    end
    foreach (fuse_box.errors[k])
      void'(sb.check(0, $sformatf("%s: fuse box %s", when, fuse_box.errors[k])));
    fuse_box.errors.delete();
  endfunction

  // A hang ends the run at once, so later steps do not wait again.
  task stop_on_hang(bit ok, string what);
    if (sb.check(ok, what)) return;
    check_models("hang");
    sb.report();
    $fatal(1, "hang");
  endtask

  // ----------------------------------------------------------- host accesses
  function void note_access();
    if (host.round_trip() > longest_access) longest_access = host.round_trip();
  endfunction

  task write_reg(int target, bit [11:0] offset, bit [31:0] data, bit refuse = 0,
                 bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    bit        error;
    bit        completed;
    host.transfer(1'b1, tan_address(target, offset), data, strobe, unused, error, completed);
    note_access();
    stop_on_hang(completed, $sformatf("write to %0d:0x%03h completed", target, offset));
    void'(sb.compare(error, refuse, $sformatf("PSLVERR of write to %0d:0x%03h", target, offset)));
  endtask

  // With now set the setup phase goes on the bus at once, for example in
  // the first cycle after a reset.
  task read_reg(int target, bit [11:0] offset, output bit [31:0] data, input bit refuse = 0,
                input bit now = 0);
    bit error;
    bit completed;
    host.transfer(1'b0, tan_address(target, offset), 32'h0, 4'h0, data, error, completed, now);
    note_access();
    stop_on_hang(completed, $sformatf("read of %0d:0x%03h completed", target, offset));
    void'(sb.compare(error, refuse, $sformatf("PSLVERR of read of %0d:0x%03h", target, offset)));
  endtask

  task expect_reg(int target, bit [11:0] offset, bit [31:0] value, bit [31:0] mask = '1,
                  bit now = 0);
    bit [31:0] data;
    read_reg(target, offset, data, 0, now);
    void'(sb.compare(data & mask, value & mask, $sformatf("register %0d:0x%03h", target, offset)));
  endtask

  // ------------------------------------------------------------- wait bound
  // The specification's bound on W with T = 12, P = 13, D = 6 and Lr = 6.
  // Leaves 0 and 1 sit below two hub levels, leaves 2 and 3 below one.
  function int hub_levels(int leaf);
    return leaf < 2 ? 2 : 1;
  endfunction

  function int wait_bound(int leaf);
    int levels = hub_levels(leaf);
    return (levels + 1) * 6 + 1 + (4 - 2 + levels) * 13 + levels * 6;
  endfunction

  // The controller sees W plus the leaf's own cycles, the access, the
  // response path and a REG_REQ ahead at the root's down sender.
  function int controller_wait_bound(int leaf);
    return wait_bound(leaf) + 1 + 12 + 2 + 7 + 2 * (hub_levels(leaf) + 1) + 6 + 1;
  endfunction

  // W of every answered request, one cycle at the leaf taken off the span
  // from its request to its box access, against the bound. A request made
  // while the answer of one dropped in a controller reset was still owed is
  // left out, because its first flit waits for that answer at the leaf.
  function void check_wait_bounds(string when);
    foreach (ref_model.answered[k]) begin
      hb_tan_ref_request request = ref_model.answered[k];
      longint            wait_cycles;
      if (request.request_cycle < 0 || request.start_cycle < 0 || request.deferred) continue;
      wait_cycles = request.start_cycle - request.request_cycle - 1;
      if (wait_cycles > box_wait_worst[request.leaf]) box_wait_worst[request.leaf] = wait_cycles;
      void'(sb.check(wait_cycles <= wait_bound(request.leaf), $sformatf(
                     "%s: %s waited %0d cycles for the box, bound %0d", when, request.describe(),
                     wait_cycles, wait_bound(request.leaf))));
    end
    ref_model.answered.delete();
    for (int k = 0; k < 4; k++)
      void'(sb.check(hb_tan_probe_pkg::wait_worst[k] <= controller_wait_bound(k), $sformatf(
                     "%s: leaf %0d controller wait %0d within %0d cycles", when, k,
                     hb_tan_probe_pkg::wait_worst[k], controller_wait_bound(k))));
  endfunction

  // ----------------------------------------------------------------- probes
  task clear_probes();
    check_wait_bounds("before a clear");
    box_wait_worst = '{default: 0};
    @(posedge vif.clk);
    #1 hb_tan_probe_pkg::clear_request = 1'b1;
    @(posedge vif.clk);
    #1 hb_tan_probe_pkg::clear_request = 1'b0;
  endtask

  function longint worst_wait();
    longint worst = 0;
    for (int k = 0; k < 4; k++)
      if (hb_tan_probe_pkg::wait_worst[k] > worst) worst = hb_tan_probe_pkg::wait_worst[k];
    return worst;
  endfunction

  // -------------------------------------------------------------- resets
  // Network and controller resets together. The macros keep their cells and
  // their chains take random values, as at power-on.
  task common_reset(int length = 8);
    @(posedge vif.clk);
    #1;
    vif.rst_n      = 1'b0;
    cif.ctrl_rst_n = 4'h0;
    host.idle();
    for (int s = 0; s < 16; s++) srams[s].randomize_chain();
    check_wait_bounds("before a common reset");
    box_wait_worst = '{default: 0};
    hb_tan_probe_pkg::clear_request = 1'b1;
    cycles(length);
    #1;
    vif.rst_n      = 1'b1;
    cif.ctrl_rst_n = 4'hF;
    hb_tan_probe_pkg::clear_request = 1'b0;
    release_cycle = now();
  endtask

  // Network reset alone. The controllers keep running and hold their
  // requests through it.
  task network_reset(int length);
    @(posedge vif.clk);
    #1;
    vif.rst_n = 1'b0;
    host.idle();
    cycles(length);
    #1 vif.rst_n = 1'b1;
  endtask

  task controller_reset(int k, int length = 8);
    @(posedge vif.clk);
    #1;
    cif.ctrl_rst_n[k] = 1'b0;
    for (int m = 0; m < 4; m++) srams[4*k+m].randomize_chain();
    cycles(length);
    #1 cif.ctrl_rst_n[k] = 1'b1;
    release_cycle = now();
  endtask

  // Waits for the controllers of who to finish their reload. The ready
  // output must stay low while any of them reloads and rise within the hop
  // allowance after the last.
  task wait_reload(bit [3:0] who, bit others_idle = 1);
    longint last = 0;
    longint top_rise = -1;
    int     waited = 0;
    bit     all;

    cycles(summary_cycles);
    void'(sb.check(vif.ready === 1'b0, "ready output low while the controllers reload"));
    do begin
      @(posedge vif.clk);
      #1;
      waited++;
      all = 1;
      for (int k = 0; k < 4; k++)
        if (who[k] && !(hb_tan_probe_pkg::ready[k] && hb_tan_probe_pkg::ready_rise[k] > release_cycle))
          all = 0;
      if (vif.ready === 1'b1 && top_rise < 0) top_rise = now();
      if (vif.ready === 1'b1 && !all)
        void'(sb.check(0, $sformatf("ready output high at cycle %0d before every reload ended",
                                    now())));
    end while (!all && waited < wait_limit);
    stop_on_hang(all, "every controller ready after reset");

    for (int k = 0; k < 4; k++)
      if (who[k]) begin
        reload_cycles[k] = hb_tan_probe_pkg::ready_rise[k] - release_cycle;
        if (hb_tan_probe_pkg::ready_rise[k] > last) last = hb_tan_probe_pkg::ready_rise[k];
      end
    waited = 0;
    while (vif.ready !== 1'b1 && waited < summary_cycles) begin
      @(posedge vif.clk);
      waited++;
    end
    void'(sb.check(vif.ready === 1'b1, $sformatf(
                   "ready output high within %0d cycles of the last controller's ready",
                   summary_cycles)));
    expect_reg(TAN_ID_ROOT, TAN_REG_READY, 32'h1);
    check_models("reload");
    check_network("reload", others_idle);
  endtask

  // ---------------------------------------------------------------- sessions
  // Options, mask and interrupt enable go to each controller, then START as
  // one broadcast write when every controller takes part.
  task start_sessions(bit [3:0] who, int mask, bit fuse_prog, bit [31:0] fuse_timing = 0);
    bit [31:0] control = fuse_prog ? CTRL_FUSE_PROG : 32'h0;
    bit [31:0] status;

    for (int k = 0; k < 4; k++) if (who[k]) units[k].prepare_session();
    fuse_box.clear_counts();
    clear_probes();
    for (int k = 0; k < 4; k++)
      if (who[k]) begin
        write_reg(k, REG_OPTIONS, 32'(options));
        write_reg(k, REG_MEM_MASK, 32'(mask));
        write_reg(k, REG_IRQ_ENABLE, use_irq ? IRQ_DONE : 32'h0);
        if (fuse_timing != 0 && who != 4'hF) write_reg(k, REG_FUSE_TIMING, fuse_timing);
      end
    if (who == 4'hF) begin
      if (fuse_timing != 0) write_reg(TAN_ID_BROADCAST, REG_FUSE_TIMING, fuse_timing);
      write_reg(TAN_ID_BROADCAST, REG_CTRL, control);
      write_reg(TAN_ID_BROADCAST, REG_CTRL, control | CTRL_START);
    end else
      for (int k = 0; k < 4; k++)
        if (who[k]) begin
          write_reg(k, REG_CTRL, control);
          write_reg(k, REG_CTRL, control | CTRL_START);
        end
    for (int k = 0; k < 4; k++)
      if (who[k]) begin
        read_reg(k, REG_STATUS, status);
        void'(sb.compare(status[1:0], 2'b01, $sformatf("leaf %0d STATUS BUSY and DONE after START",
                                                      k)));
        if (fuse_timing != 0) expect_reg(k, REG_FUSE_TIMING, fuse_timing);
      end
  endtask

  task wait_sessions(bit [3:0] who, output bit [31:0] status[4]);
    bit [3:0] done = ~who;
    int       waited = 0;
    foreach (status[k]) status[k] = 0;
    while (done != 4'hF && waited < wait_limit) begin
      cycles(512);
      waited += 512;
      for (int k = 0; k < 4; k++)
        if (!done[k]) begin
          read_reg(k, REG_STATUS, status[k]);
          done[k] = status[k][1];
        end
    end
    stop_on_hang(done == 4'hF, $sformatf("every session DONE within %0d cycles", wait_limit));
    cycles(64);
    for (int k = 0; k < 4; k++)
      if (who[k]) void'(sb.check(!status[k][0], $sformatf("leaf %0d BUSY clear at DONE", k)));
    check_models("session");
    check_network("session");
  endtask

  task run_sessions(bit [3:0] who, int mask, bit fuse_prog, bit [31:0] fuse_timing = 0);
    bit [31:0] status[4];
    start_sessions(who, mask, fuse_prog, fuse_timing);
    wait_sessions(who, status);
    for (int k = 0; k < 4; k++) if (who[k]) units[k].check_session(mask, status[k]);
  endtask

  // ----------------------------------------------------------- fuse box
  // No bit of the box is set outside the part of a window its controller can
  // address, and the box equals the network model's image.
  function void check_box_bounds(string when, bit repeats_allowed = 0);
    int outside = 0;
    int first = -1;
    int differ = 0;
    for (int b = 0; b < fuse_box.fuse_bits; b++) begin
      bit covered = 0;
      for (int k = 0; k < 4; k++)
        if (b >= window_base[k] && b < window_base[k] + units[k].build.fuse_bits) covered = 1;
      if (!covered && fuse_box.fuse[b]) begin
        outside++;
        if (first < 0) first = b;
      end
      if (fuse_box.fuse[b] != ref_model.fuse[b]) differ++;
    end
    void'(sb.compare(outside, 0, $sformatf("%s: box bits set outside the windows, first %0d", when,
                                           first)));
    void'(sb.compare(differ, 0, $sformatf("%s: box bits that differ from the network model", when)));
    void'(sb.compare(hb_tan_probe_pkg::box_outside, 0,
                     $sformatf("%s: box accesses outside the windows", when)));
    if (!repeats_allowed)
      void'(sb.compare(fuse_box.reprogrammed, 0, $sformatf("%s: pulses on bits already programmed",
                                                           when)));
  endfunction

  // One box access for each controller access, window by window, and the
  // root's registers against the network model
  task check_traffic(string when, bit per_access = 1);
    check_wait_bounds(when);
    for (int k = 0; k < 4 && per_access; k++) begin
      void'(sb.compare(hb_tan_probe_pkg::box_reads[k], hb_tan_probe_pkg::reads[k],
                       $sformatf("%s: box reads in window %0d against controller reads", when, k)));
      void'(sb.compare(hb_tan_probe_pkg::box_pulses[k], hb_tan_probe_pkg::pulses[k],
                       $sformatf("%s: box pulses in window %0d against controller pulses", when,
                                 k)));
    end
    expect_root(TAN_REG_FUSE_READS, when);
    expect_root(TAN_REG_FUSE_PULSES, when);
    expect_root(TAN_REG_REFUSED, when);
    expect_root(TAN_REG_REFUSED_ID, when);
    expect_root(TAN_REG_IRQ_STATUS, when);
    expect_root(TAN_REG_READY, when);
  endtask

  task expect_root(bit [11:0] offset, string when);
    bit [31:0] value;
    read_reg(TAN_ID_ROOT, offset, value);
    void'(sb.compare(value, ref_model.root_value(offset), $sformatf("%s: root register 0x%03h",
                                                                    when, offset)));
  endtask
endclass

// =============================================================================
// hb_tan_stress_env.svh : stress bench environment, checks and resets
// =============================================================================

class hb_tan_stress_env;
  localparam int LEAVES = 4;

  virtual hb_tan_host_if vhost;
  virtual hb_tan_leaf_if vleaf[LEAVES];
  hb_tan_host_driver     host;
  hb_tan_requester       requesters[LEAVES];
  hb_tan_ref             model;
  hb_tan_scoreboard      sb;
  hb_tan_rng             rng;
  int                    seed;

  // build
  int                    win_base[LEAVES] = '{0, 512, 2048, 4096};
  int                    win_size[LEAVES] = '{512, 1024, 2048, 4096};
  int                    hub_levels[LEAVES] = '{2, 2, 1, 1};
  int                    fuse_box_bits = 8192;
  int                    read_cycles_reset = 6;
  int                    pulse_cycles_reset = 12;
  int                    fuse_addr_bits = 12;

  // Edges that sampled the network reset low, as (first, last) per reset
  longint                reset_first[$];
  longint                reset_last[$];
  bit                    net_in_reset;
  // the same per controller
  longint                ctrl_reset_first[LEAVES][$];
  longint                ctrl_reset_last[LEAVES][$];

  // Every network and controller reset lasts exactly one cycle when set.
  bit                    one_cycle_resets;
  int                    one_cycle_count;
  // cycles in which the reset outputs were checked at the ports
  longint                reset_cycles_checked;

  function new(virtual hb_tan_host_if vhost, virtual hb_tan_leaf_if vleaf[LEAVES], string test,
               int seed);
    this.vhost = vhost;
    this.vleaf = vleaf;
    this.seed  = seed;
    host       = new(vhost);
    sb         = new(test, "stress", seed);
    rng        = new(64'(seed) * 64'd7919 + 64'd3);
    model      = new(LEAVES, fuse_box_bits, read_cycles_reset, pulse_cycles_reset);
    model.trace = $test$plusargs("TAN_MODEL_TRACE");
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      hb_tan_rng leaf_rng = new(64'(seed) * 64'd104729 + 64'(leaf) * 64'd17 + 64'd1);
      model.set_window(leaf, win_base[leaf], win_size[leaf]);
      requesters[leaf] = new(leaf, vleaf[leaf], model, leaf_rng);
    end
  endfunction

  // ----------------------------------------------------------------- helpers
  task cycles(int count);
    repeat (count) @(posedge vhost.clk);
  endtask

  // one time unit after the next edge
  task next_cycle();
    @(posedge vhost.clk);
    #1;
  endtask

  function longint now();
    return vhost.cycle;
  endfunction

  // Box accesses go to the model one edge after the box saw them end.
  task drain_box();
    forever begin
      @(posedge vhost.clk);
      #2;
      while (fuse_box.log.size() > 0) begin
        hb_tan_box_access access = fuse_box.log.pop_front();
        model.box_access(access.pulse, access.address, access.length, access.start_cycle,
                         access.end_cycle, access.cut);
      end
    end
  endtask

  // The outputs that the specification gates with a reset hold their reset
  // values in every cycle of it, the first one included. PREADY also stays
  // low in the first cycle after a network reset, because it comes from a
  // flop that the reset cleared.
  task watch_resets();
    bit after_reset = 1'b0;
    forever begin
      @(negedge vhost.clk);
      if (vhost.rst_n !== 1'b1 || after_reset) begin
        string when = vhost.rst_n !== 1'b1 ? "in reset" : "in the first cycle after reset";
        reset_cycles_checked++;
        if (vhost.pready !== 1'b0)
          void'(sb.check(0, $sformatf("PREADY high %s at cycle %0d", when, vhost.cycle + 1)));
      end
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        if ((vhost.rst_n !== 1'b1 || vleaf[leaf].ctrl_rst_n !== 1'b1) &&
            (vleaf[leaf].psel !== 1'b0 || vleaf[leaf].penable !== 1'b0))
          void'(sb.check(0, $sformatf("leaf %0d PSEL %b PENABLE %b in %s reset at cycle %0d", leaf,
                                      vleaf[leaf].psel, vleaf[leaf].penable,
                                      vhost.rst_n !== 1'b1 ? "network" : "controller",
                                      vhost.cycle + 1)));
        if (vhost.rst_n !== 1'b1 && vleaf[leaf].fuse_wait !== 1'b1)
          void'(sb.check(0, $sformatf("leaf %0d wait low in reset at cycle %0d", leaf,
                                      vhost.cycle + 1)));
      end
      @(posedge vhost.clk);
      after_reset = vhost.rst_n === 1'b0;
    end
  endtask

  function void check_models(string when);
    foreach (model.errors[k]) void'(sb.check(0, $sformatf("%s: model %s", when, model.errors[k])));
    model.errors.delete();
    foreach (fuse_box.errors[k])
      void'(sb.check(0, $sformatf("%s: fuse box %s", when, fuse_box.errors[k])));
    fuse_box.errors.delete();
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      foreach (slaves[leaf].errors[k])
        void'(sb.check(0, $sformatf("%s: APB %s", when, slaves[leaf].errors[k])));
      slaves[leaf].errors.delete();
      foreach (requesters[leaf].errors[k])
        void'(sb.check(0, $sformatf("%s: %s", when, requesters[leaf].errors[k])));
      requesters[leaf].errors.delete();
    end
    // model checks passed count as checks
    sb.checks += model.checks;
    model.checks = 0;
  endfunction

  // A hang ends the test at once.
  task stop_on_hang(bit ok, string what);
    if (sb.check(ok, what)) return;
    check_models("hang");
    sb.report();
    $fatal(1, "hang");
  endtask

  // -------------------------------------------------------------- start up
  task start();
    vhost.rst_n = 1'b0;
    host.idle();
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      vleaf[leaf].ctrl_rst_n = 1'b0;
      vleaf[leaf].ctrl_irq   = 1'b0;
      vleaf[leaf].ctrl_ready = 1'b1;
      model.set_leaf_levels(leaf, 1'b0, 1'b1);
      requesters[leaf].idle();
    end
    fork
      drain_box();
    join_none
    cycles(2);
    fork
      watch_resets();
    join_none
    cycles(4);
    #1;
    for (int leaf = 0; leaf < LEAVES; leaf++) vleaf[leaf].ctrl_rst_n = 1'b1;
    network_reset(6);
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      automatic int index = leaf;
      fork
        requesters[index].watch();
      join_none
    end
    cycles(4);
    #1;
  endtask

  // Fuse box and model start with the same random contents.
  function void preload_box(int percent);
    for (int word = 0; word < fuse_box_bits / 32; word++) begin
      bit [31:0] value = rng.chance(percent) ? rng.next() : 32'h0;
      fuse_box.preload_word(word, value);
      model.preload_word(word, value);
    end
  endfunction

  // ---------------------------------------------------------------- resets
  // Called one time unit after an edge. Returns one time unit after the
  // last reset edge, so the caller can act in the first cycle after it.
  task network_reset(int length);
    if (one_cycle_resets) length = 1;
    if (length == 1) one_cycle_count++;
    vhost.rst_n  = 1'b0;
    net_in_reset = 1'b1;
    // The model resets after the answers sampled at the first reset edge.
    @(posedge vhost.clk);
    #1;
    reset_first.push_back(vhost.cycle);
    reset_last.push_back(longint'(1) << 62);
    model.network_reset(vhost.cycle);
    repeat (length - 1) @(posedge vhost.clk);
    #1 vhost.rst_n = 1'b1;
    reset_last[reset_last.size()-1] = vhost.cycle;
    net_in_reset = 1'b0;
  endtask

  // Both are called one time unit after an edge. A request that rises in
  // the cycle in which the controller reset falls is seen by the leaf only
  // together with the reset, and the specification does not say whether it
  // is an access, so the reset then waits one cycle.
  task ctrl_reset_begin(int leaf);
    if (requesters[leaf].requesting && requesters[leaf].raise_cycle == vhost.cycle + 1)
      next_cycle();
    vleaf[leaf].ctrl_rst_n = 1'b0;
    ctrl_reset_first[leaf].push_back(vhost.cycle + 1);
    ctrl_reset_last[leaf].push_back(-1);
  endtask

  function void ctrl_reset_end(int leaf);
    vleaf[leaf].ctrl_rst_n = 1'b1;
    ctrl_reset_last[leaf][ctrl_reset_last[leaf].size()-1] = vhost.cycle;
  endfunction

  task ctrl_reset(int leaf, int length);
    if (one_cycle_resets) length = 1;
    if (length == 1) one_cycle_count++;
    if (model.trace) $display("env %0d: controller %0d reset for %0d cycles", vhost.cycle + 1,
                              leaf, length);
    ctrl_reset_begin(leaf);
    repeat (length) @(posedge vhost.clk);
    #1 ctrl_reset_end(leaf);
  endtask

  function bit net_reset_between(longint first, longint last);
    foreach (reset_first[k]) if (reset_first[k] <= last && reset_last[k] >= first) return 1;
    return 0;
  endfunction

  // last reset edge of the latest network reset that meets the span, -1 for none
  function longint net_reset_end(longint first, longint last);
    longint found = -1;
    foreach (reset_first[k])
      if (reset_first[k] <= last && reset_last[k] >= first) found = reset_last[k];
    return found;
  endfunction

  // The sideband levels pass a register at every hop and restart from their
  // reset values, so READY and IRQ_STATUS.LEAF settle some cycles after a
  // network reset.
  function bit sidebands_settled(longint cycle);
    if (reset_last.size() == 0) return 1;
    return cycle > reset_last[reset_last.size()-1] + 16;
  endfunction

  function bit ctrl_reset_between(int leaf, longint first, longint last);
    foreach (ctrl_reset_first[leaf][k])
      if (ctrl_reset_first[leaf][k] <= last &&
          (ctrl_reset_last[leaf][k] < 0 || ctrl_reset_last[leaf][k] >= first))
        return 1;
    if (vleaf[leaf].ctrl_rst_n !== 1'b1) return 1;
    return 0;
  endfunction

  function void set_levels(int leaf, bit irq, bit ready);
    vleaf[leaf].ctrl_irq   = irq;
    vleaf[leaf].ctrl_ready = ready;
    model.set_leaf_levels(leaf, irq, ready);
  endfunction

  // ------------------------------------------------------------ host side
  // One host access checked against the model and the slaves' logs.
  // check_data 0 skips the read data of root statistics that fuse traffic
  // changes while the access runs.
  task host_access(bit write, bit [19:0] address, bit [31:0] write_data, bit [3:0] strobe,
                   output bit [31:0] read_data, output bit error, input bit now = 0,
                   input bit check_data = 1);
    int        kind = model.host_kind(write, address);
    int        marks[LEAVES];
    int        targets[$];
    bit        completed;
    bit        held_reset;
    bit        want_error;
    bit [31:0] want_data;
    string     what = $sformatf("host %s 0x%05h", write ? "write" : "read", address);

    for (int leaf = 0; leaf < LEAVES; leaf++) marks[leaf] = slaves[leaf].log.size();
    host.transfer(write, address, write_data, strobe, read_data, error, completed, now);
    stop_on_hang(completed, $sformatf("%s completed", what));
    // A reset first sampled at the PREADY edge comes after the access.
    held_reset = net_reset_between(host.setup_cycle, host.ready_cycle - 1);

    // An access held across a network reset has PREADY in the second cycle
    // after the reset, so the edge L + 2 samples it for a last reset edge L.
    if (held_reset) begin
      longint last = net_reset_end(host.setup_cycle, host.ready_cycle - 1);
      void'(sb.compare(host.ready_cycle, last + 2, $sformatf(
          "%s held across the reset ending at cycle %0d: PREADY edge", what, last)));
    end
    model.host_targets(write, address, targets);

    // transfers seen at the leaves
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      int seen = slaves[leaf].transfers_since(marks[leaf]);
      bit target = leaf inside {targets};
      if (target && !held_reset && !ctrl_reset_between(leaf, host.setup_cycle, host.ready_cycle))
        void'(sb.compare(seen, 1, $sformatf("%s: transfers at leaf %0d", what, leaf)));
      else if (target)
        void'(sb.check(seen <= 1, $sformatf("%s: %0d transfers at leaf %0d", what, seen, leaf)));
      else
        void'(sb.compare(seen, 0, $sformatf("%s: transfers at leaf %0d", what, leaf)));
      for (int k = marks[leaf]; k < slaves[leaf].log.size(); k++)
        check_leaf_transfer(slaves[leaf].log[k], write, address, write_data, strobe, what);
    end

    // expected result
    want_data = 32'h0;
    case (kind)
      TAN_HOST_ROOT: begin
        if (held_reset) want_error = 1'b1;
        else model.root_access(write, address[11:0], write_data, strobe, want_data, want_error,
                               host.ready_cycle);
      end
      TAN_HOST_REFUSED: want_error = 1'b1;
      TAN_HOST_UNICAST: begin
        int                 leaf = address[19:12];
        hb_tan_apb_transfer transfer = last_transfer(leaf, marks[leaf]);
        model.unicast_result(write, transfer != null && transfer.completed,
                             transfer != null && transfer.pslverr,
                             transfer != null ? transfer.prdata : 32'h0, want_data, want_error);
      end
      default: begin
        bit performed[] = new[LEAVES];
        bit pslverr[] = new[LEAVES];
        for (int leaf = 0; leaf < LEAVES; leaf++) begin
          hb_tan_apb_transfer transfer = last_transfer(leaf, marks[leaf]);
          performed[leaf] = transfer != null && transfer.completed;
          pslverr[leaf]   = transfer != null && transfer.pslverr;
        end
        model.broadcast_result(performed, pslverr, want_data, want_error);
      end
    endcase
    if (held_reset) want_error = 1'b1;

    void'(sb.compare(error, want_error, $sformatf("%s: PSLVERR", what)));
    if (!write && check_data && !held_reset)
      void'(sb.compare(read_data, want_data, $sformatf("%s: PRDATA", what)));
    else if (!write && want_error && !held_reset)
      void'(sb.compare(read_data, 32'h0, $sformatf("%s: PRDATA of a refused read", what)));
  endtask

  function hb_tan_apb_transfer last_transfer(int leaf, int mark);
    if (slaves[leaf].log.size() <= mark) return null;
    return slaves[leaf].log[slaves[leaf].log.size()-1];
  endfunction

  function void check_leaf_transfer(hb_tan_apb_transfer transfer, bit write, bit [19:0] address,
                                    bit [31:0] write_data, bit [3:0] strobe, string what);
    bit [11:0] paddr;
    bit [31:0] pwdata;
    bit [ 3:0] pstrb;
    bit [ 2:0] pprot;
    model.leaf_transfer(write, address, write_data, strobe, paddr, pwdata, pstrb, pprot);
    void'(sb.check(transfer.write == write && transfer.paddr == paddr &&
                   (!write || transfer.pwdata == pwdata) && transfer.pstrb == pstrb &&
                   transfer.pprot == pprot,
                   $sformatf("%s: leaf saw %s", what, transfer.describe())));
  endfunction

  task write(bit [19:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    bit        error;
    host_access(1'b1, address, data, strobe, unused, error);
  endtask

  task read(bit [19:0] address, output bit [31:0] data, input bit check_data = 1);
    bit error;
    host_access(1'b0, address, 32'h0, 4'h0, data, error, 0, check_data);
  endtask

  task root_write(bit [11:0] offset, bit [31:0] data);
    write(tan_address(TAN_ID_ROOT, offset), data);
  endtask

  // ------------------------------------------------------------ fuse side
  function bit requesters_idle();
    for (int leaf = 0; leaf < LEAVES; leaf++) if (requesters[leaf].busy) return 0;
    return 1;
  endfunction

  // Waits until every requester is idle and the network has had time to
  // answer abandoned requests, then settles the model.
  task wait_quiet(string when, int settle_cycles = 400);
    int waited = 0;
    while (!requesters_idle() && waited < 200000) begin
      next_cycle();
      waited++;
    end
    stop_on_hang(requesters_idle(), $sformatf("%s: requesters idle", when));
    cycles(settle_cycles);
    model.settle(when);
    check_models(when);
  endtask

  // Root registers and the irq pin against the model, with the network quiet
  task check_root(string when);
    bit [31:0] data;
    bit        error;
    bit        completed;
    for (int offset = 0; offset <= TAN_REG_READY; offset += 4) begin
      bit [31:0] want;
      bit        want_error;
      host.transfer(1'b0, tan_address(TAN_ID_ROOT, offset), 0, 0, data, error, completed);
      stop_on_hang(completed, $sformatf("%s: root read 0x%03h completed", when, offset));
      model.root_access(1'b0, 12'(offset), 0, 0, want, want_error);
      void'(sb.compare(error, 0, $sformatf("%s: root 0x%03h PSLVERR", when, offset)));
      if (offset == TAN_REG_REFUSED)
        void'(sb.check(model.refused_ok(data), $sformatf(
            "%s: REFUSED %0d, expected %0d to %0d", when, data, model.refused,
            model.refused + model.refused_slack)));
      else if (offset == TAN_REG_REFUSED_ID)
        void'(sb.check(model.refused_id_ok(data), $sformatf(
            "%s: REFUSED_ID %0d, expected one of %p", when, data, model.refused_candidates)));
      else if (offset == TAN_REG_IRQ_STATUS)
        void'(sb.compare(data & model.irq_status_mask(), want & model.irq_status_mask(),
                         $sformatf("%s: IRQ_STATUS", when)));
      else void'(sb.compare(data, want, $sformatf("%s: root register 0x%03h", when, offset)));
    end
    cycles(4);
    if (model.irq_known())
      void'(sb.compare(vhost.irq, model.expected_irq(), $sformatf("%s: irq", when)));
    void'(sb.compare(vhost.ready, model.all_leaf_ready(), $sformatf("%s: ready", when)));
  endtask

  // Fuse box contents against the model's image
  function void check_box_image(string when);
    int mismatches = 0;
    for (int k = 0; k < fuse_box_bits; k++)
      if (fuse_box.fuse[k] != model.fuse[k]) begin
        if (mismatches < 4)
          void'(sb.check(0, $sformatf("%s: fuse box bit %0d is %0d, model %0d", when, k,
                                      fuse_box.fuse[k], model.fuse[k])));
        mismatches++;
      end
    void'(sb.compare(mismatches, 0, $sformatf("%s: fuse box bits differing from the model", when)));
  endfunction

  // random fuse request of a leaf: inside its window for the given share
  function void random_request(int leaf, int inside_percent, output bit pulse,
                               output int address);
    bit in_window = rng.chance(inside_percent) || win_size[leaf] >= (1 << fuse_addr_bits);
    pulse = rng.chance(30);
    if (pulse) begin
      address = in_window ? rng.below(win_size[leaf]) :
          rng.range(win_size[leaf], (1 << fuse_addr_bits) - 1);
    end else begin
      address = in_window ? rng.below(win_size[leaf] / 32) :
          rng.range(win_size[leaf] / 32, (1 << (fuse_addr_bits - 5)) - 1);
    end
  endfunction

  task set_timing(int read_cycles, int pulse_cycles);
    root_write(TAN_REG_FUSE_TIMING, {16'(pulse_cycles), 11'd0, 5'(read_cycles)});
  endtask
endclass

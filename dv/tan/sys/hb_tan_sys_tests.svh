// =============================================================================
// hb_tan_sys_tests.svh : repair sessions through the network
// =============================================================================

// Controller FUSE_TIMING at its minimum, and one that counts longer than the
// network takes to answer
localparam bit [31:0] TIMING_MINIMUM   = 32'h0001_0001;
localparam bit [31:0] TIMING_LONG      = 32'h0064_0010;

// root IRQ_STATUS and IRQ_ENABLE bit of the controllers' interrupts
localparam bit [31:0] IRQ_SUMMARY_LEAF = 32'h2;

virtual class hb_tan_sys_test;
  hb_tan_sys_env env;
  // length of the common reset before a reload
  int            reload_reset = 8;

  function new(hb_tan_sys_env env);
    this.env = env;
  endfunction

  pure virtual task body();

  // Common reset on an empty box, then every controller reloads zeros.
  task bring_up();
    bit empty[4][];
    env.common_reset();
    env.wait_reload(4'hF);
    for (int k = 0; k < 4; k++) begin
      env.units[k].empty_image(empty);
      env.units[k].check_reload(empty, "bring-up");
    end
    env.expect_reg(TAN_ID_ROOT, TAN_REG_LEAVES, 32'd4, 32'hFF);
    env.expect_reg(TAN_ID_ROOT, TAN_REG_FUSE_BITS, 32'd8192);
  endtask

  // Faults on a random choice of memories of every controller, at least one
  // memory each
  task place_faults(int most);
    for (int k = 0; k < 4; k++) begin
      hb_tan_unit unit = env.units[k];
      for (int m = 0; m < 4; m++) if (env.rng.chance(60)) unit.place_repairable(m, most);
      if (unit.faulty == 0) unit.place_repairable(env.rng.below(4), most);
      unit.list_faults();
    end
  endtask

  function void expect_repairable(string what);
    for (int k = 0; k < 4; k++)
      for (int m = 0; m < 4; m++) begin
        hb_tan_unit unit = env.units[k];
        if (unit.faulty[m])
          void'(env.sb.check(unit.state[m] == RES_REPAIRED || unit.state[m] == RES_PASS,
                             $sformatf("leaf %0d memory %0d repairable by construction, %s: model %s",
                                       k, m, what, hb_ref_pkg::state_name(unit.state[m]))));
        else
          void'(env.sb.compare(unit.state[m], RES_PASS, $sformatf(
                               "leaf %0d fault-free memory %0d passes, %s", k, m, what)));
      end
  endfunction

  function void expect_all(int mask, int want, string what);
    for (int k = 0; k < 4; k++) env.units[k].expect_states(mask, want, what);
  endfunction

  // Common reset, reload, and every chain back as it was
  task reload_all(string what);
    bit saved[4][4][];
    for (int k = 0; k < 4; k++) env.units[k].save_chains(saved[k]);
    env.common_reset(reload_reset);
    env.wait_reload(4'hF);
    for (int k = 0; k < 4; k++) env.units[k].check_reload(saved[k], what);
  endtask
endclass

// ------------------------------------------------------------------------
// One broadcast START, sessions on all four controllers, then the rerun
class hb_tan_test_broadcast_start extends hb_tan_sys_test;
  function new(hb_tan_sys_env env);
    super.new(env);
  endfunction

  task body();
    env.options = 3'(env.rng.below(8));
    bring_up();
    place_faults(3);
    env.sb.note($sformatf("options %0d", env.options));

    env.run_sessions(4'hF, 4'hF, 1'b0);
    expect_repairable("first session");

    env.run_sessions(4'hF, 4'hF, 1'b0);
    expect_all(4'hF, RES_PASS, "rerun with the repair applied");
    env.expect_reg(TAN_ID_ROOT, TAN_REG_REFUSED, 32'h0);
  endtask
endclass

// ------------------------------------------------------------------------
// Programming from all four controllers at once into one box, common
// reset and reload, then the rerun
class hb_tan_test_fuse_multi extends hb_tan_sys_test;
  bit [31:0] timing = TIMING_MINIMUM;

  function new(hb_tan_sys_env env);
    super.new(env);
  endfunction

  task body();
    env.options = 3'(env.rng.below(8));
    bring_up();
    place_faults(3);
    env.sb.note($sformatf("options %0d, controller FUSE_TIMING 0x%08h", env.options, timing));

    env.run_sessions(4'hF, 4'hF, 1'b1, timing);
    expect_repairable("session with programming");
    for (int k = 0; k < 4; k++) env.units[k].check_programming(env.units[k].unfused_total() > 0);
    env.check_box_bounds("programming");
    env.check_traffic("programming");
    env.sb.measure("programming_fuse_wait_worst", env.worst_wait());

    reload_all("after programming");
    env.check_box_bounds("reload");
    env.check_traffic("reload");

    env.run_sessions(4'hF, 4'hF, 1'b0);
    expect_all(4'hF, RES_PASS, "rerun after reload");
  endtask
endclass

// The controllers count pulses and reads longer than the network answers.
class hb_tan_test_fuse_long extends hb_tan_test_fuse_multi;
  function new(hb_tan_sys_env env);
    super.new(env);
    timing = TIMING_LONG;
  endfunction
endclass

// ------------------------------------------------------------------------
// Two insertions, each with new faults, a session with programming, a rerun
// that programs nothing, and a common reload
class hb_tan_test_incremental extends hb_tan_sys_test;
  bit [31:0] timing = TIMING_MINIMUM;

  function new(hb_tan_sys_env env);
    super.new(env);
  endfunction

  task body();
    int mask = 4'h7;
    env.options = 3'(env.rng.below(8));
    bring_up();

    for (int insertion = 1; insertion <= 2; insertion++) begin
      env.sb.note($sformatf("insertion %0d", insertion));
      for (int k = 0; k < 4; k++) begin
        hb_tan_unit unit = env.units[k];
        for (int m = 0; m < 3; m++) begin
          int count = unit.build.entries(m) / 3;
          repeat (count < 1 ? 1 : count) begin
            int row = unit.fresh_row(m);
            int col = unit.fresh_col(m);
            if (env.rng.next() [0]) unit.sram[m].stuck_at(AREA_MAIN, row, col, env.rng.next() [0]);
            else unit.sram[m].transition_at(AREA_MAIN, row, col, env.rng.next() [0]);
          end
        end
        unit.list_faults();
      end

      env.run_sessions(4'hF, mask, 1'b1, timing);
      expect_all(mask, RES_REPAIRED, $sformatf("insertion %0d", insertion));
      for (int k = 0; k < 4; k++) begin
        env.units[k].check_programming(1'b1);
        void'(env.sb.check(env.units[k].word(insertion - 1) [31], $sformatf(
                           "leaf %0d insertion %0d committed under header %0d", k, insertion,
                           insertion - 1)));
      end
      env.check_box_bounds($sformatf("insertion %0d", insertion));
      env.check_traffic($sformatf("insertion %0d", insertion));

      // The commit set the fused bits, so the rerun programs nothing.
      env.run_sessions(4'hF, mask, 1'b1, timing);
      expect_all(mask, RES_PASS, $sformatf("rerun of insertion %0d", insertion));
      for (int k = 0; k < 4; k++) env.units[k].check_programming(1'b0);

      reload_all($sformatf("after insertion %0d", insertion));
    end

    env.run_sessions(4'hF, mask, 1'b0);
    expect_all(mask, RES_PASS, "after the last reload");
    for (int k = 0; k < 4; k++)
      void'(env.sb.compare(env.units[k].headers_in_use(), 2, $sformatf("leaf %0d headers in use",
                                                                      k)));
    env.check_box_bounds("end");
  endtask
endclass

class hb_tan_test_incremental_long extends hb_tan_test_incremental;
  function new(hb_tan_sys_env env);
    super.new(env);
    timing = TIMING_LONG;
  endfunction
endclass

// ------------------------------------------------------------------------
// A network reset while the controllers program. Cut pulses are issued again
// in full at the reset timing, so every block verifies, commits and reloads.
class hb_tan_test_net_reset_prog extends hb_tan_sys_test;
  bit one_cycle;

  function new(hb_tan_sys_env env);
    super.new(env);
  endfunction

  // Called in the first cycle after a network reset. The root has its reset
  // timing again, and a controller is read normally while its session runs.
  task first_cycle_reads();
    bit [31:0] status;
    env.expect_reg(TAN_ID_ROOT, TAN_REG_FUSE_TIMING, {16'(env.box_pulse), 11'd0, 5'(env.box_read)},
                   '1, 1'b1);
    env.read_reg(env.rng.below(4), REG_STATUS, status);
  endtask

  task body();
    bit [31:0] status[4];
    int        target = 1 + env.rng.below(12);
    int        skew = env.rng.below(8);
    int        length = 1 + env.rng.below(6);
    int        waited = 0;
    int        pulses;

    if (one_cycle) length = 1;
    env.options = 3'(env.rng.below(8));
    bring_up();
    place_faults(3);
    env.start_sessions(4'hF, 4'hF, 1'b1, TIMING_MINIMUM);

    do begin
      env.cycles(1);
      waited++;
      pulses = 0;
      for (int k = 0; k < 4; k++) pulses += hb_tan_probe_pkg::pulses[k];
    end while (pulses < target && waited < env.wait_limit);
    env.stop_on_hang(pulses >= target, $sformatf("%0d pulses requested", target));

    // The reset lands inside a pulse at the box, skew cycles after its start.
    waited = 0;
    while (hb_tan_probe_pkg::box_prog && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
    end
    while (!hb_tan_probe_pkg::box_prog && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
    end
    env.stop_on_hang(hb_tan_probe_pkg::box_prog, "a pulse at the box to cut");
    env.cycles(skew);
    env.sb.note($sformatf("network reset of %0d cycles after %0d pulse requests, %0d cycles %s",
                          length, pulses, skew, "into a pulse"));
    env.network_reset(length);

    // More one-cycle resets at random points of the programming, each with
    // accesses from the first cycle after it
    if (one_cycle) begin
      first_cycle_reads();
      for (int extra = 0; extra < 3; extra++) begin
        int delay = env.rng.range(1, 400);
        env.cycles(delay);
        env.sb.note($sformatf("one-cycle network reset %0d cycles later", delay));
        env.network_reset(1);
        first_cycle_reads();
      end
    end

    env.wait_sessions(4'hF, status);
    for (int k = 0; k < 4; k++) env.units[k].check_session(4'hF, status[k]);
    expect_repairable("session cut by a network reset");
    for (int k = 0; k < 4; k++) env.units[k].check_programming(env.units[k].unfused_total() > 0);
    env.check_box_bounds("after the network reset", 1'b1);
    env.check_traffic("after the network reset", 1'b0);
    env.sb.note($sformatf("%0d box accesses cut by the reset, %0d bits pulsed twice",
                          fuse_box.cut_accesses, fuse_box.reprogrammed));
    void'(env.sb.check(fuse_box.cut_accesses > 0, "the network reset cut a pulse at the box"));

    reload_all("after the network reset");
    env.run_sessions(4'hF, 4'hF, 1'b0);
    expect_all(4'hF, RES_PASS, "rerun after reload");
  endtask
endclass

// ------------------------------------------------------------------------
// One controller is reset alone while it programs and the others go on. Its
// reload takes only the committed blocks of its window, and a later session
// programs the lost entries again.
class hb_tan_test_ctrl_reset_prog extends hb_tan_sys_test;
  bit one_cycle;

  function new(hb_tan_sys_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] status[4];
    bit        image[4][];
    int        victim = env.rng.below(4);
    bit [3:0]  others = 4'hF & ~(4'h1 << victim);
    int        target = 1 + env.rng.below(8);
    int        skew = env.rng.below(12);
    int        waited = 0;

    env.options = 3'(env.rng.below(8));
    bring_up();
    place_faults(3);
    env.start_sessions(4'hF, 4'hF, 1'b1, TIMING_MINIMUM);

    while (hb_tan_probe_pkg::pulses[victim] < target && waited < 2000000) begin
      env.cycles(1);
      waited++;
    end
    env.stop_on_hang(hb_tan_probe_pkg::pulses[victim] >= target, $sformatf(
                     "leaf %0d requested %0d pulses", victim, target));
    env.cycles(skew);
    env.sb.note($sformatf("leaf %0d reset after %0d pulse requests and %0d cycles", victim,
                          hb_tan_probe_pkg::pulses[victim], skew));
    if (one_cycle) begin
      // Every STATUS field is at its reset value while the reload runs.
      env.controller_reset(victim, 1);
      env.expect_reg(victim, REG_STATUS, 32'h0, '1, 1'b1);
    end else begin
      env.controller_reset(victim);
    end
    env.wait_reload(4'(1 << victim), 1'b0);
    env.units[victim].decode(image);
    env.units[victim].check_reload(image, "reload in the middle of programming");

    env.wait_sessions(others, status);
    for (int k = 0; k < 4; k++)
      if (others[k]) begin
        env.units[k].check_session(4'hF, status[k]);
        env.units[k].check_programming(env.units[k].unfused_total() > 0);
      end
    env.check_box_bounds("after the controller reset");
    env.check_traffic("after the controller reset");

    // The victim repairs and programs again on its own.
    env.run_sessions(4'(1 << victim), 4'hF, 1'b1, TIMING_MINIMUM);
    env.units[victim].check_programming(env.units[victim].unfused_total() > 0);
    env.check_box_bounds("after the second programming");

    reload_all("after the controller reset");
    env.run_sessions(4'hF, 4'hF, 1'b0);
    expect_all(4'hF, RES_PASS, "rerun after reload");
  endtask
endclass

// The same with every reset after the bring-up, the common ones before the
// reloads included, of exactly one cycle
class hb_tan_test_net_reset_prog_one_cycle extends hb_tan_test_net_reset_prog;
  function new(hb_tan_sys_env env);
    super.new(env);
    one_cycle    = 1'b1;
    reload_reset = 1;
  endfunction
endclass

class hb_tan_test_ctrl_reset_prog_one_cycle extends hb_tan_test_ctrl_reset_prog;
  function new(hb_tan_sys_env env);
    super.new(env);
    one_cycle    = 1'b1;
    reload_reset = 1;
  endfunction
endclass

// ------------------------------------------------------------------------
// Ready summary through a common and a single reload, irq summary from a
// session end and from refused STARTs
class hb_tan_test_ready_irq extends hb_tan_sys_test;
  function new(hb_tan_sys_env env);
    super.new(env);
  endfunction

  // Waits up to the hop allowance for the irq output to reach want.
  task expect_irq(bit want, string what);
    int waited = 0;
    while (env.vif.irq !== want && waited < env.summary_cycles) begin
      env.cycles(1);
      waited++;
    end
    void'(env.sb.check(env.vif.irq === want, $sformatf("irq output %0d %s", want, what)));
  endtask

  task body();
    bit        image[4][];
    bit [31:0] value;
    bit [31:0] status;
    int        single = 1 + env.rng.below(3);
    int        waited;

    // READY during the common reload
    env.common_reset();
    env.cycles(64);
    env.expect_reg(TAN_ID_ROOT, TAN_REG_READY, 32'h0);
    void'(env.sb.check(env.vif.ready === 1'b0, "ready output low during the common reload"));
    env.wait_reload(4'hF);
    for (int k = 0; k < 4; k++) begin
      env.units[k].empty_image(image);
      env.units[k].check_reload(image, "bring-up");
    end
    env.expect_reg(TAN_ID_ROOT, TAN_REG_IRQ_STATUS, 32'h0);
    void'(env.sb.check(env.vif.irq === 1'b0, "irq output low after reset"));

    // One controller reloads alone a block placed in its window.
    env.units[single].empty_image(image);
    env.units[single].full_segment(1, image[1]);
    void'(env.units[single].preload_block(0, 128, image, 1'b1));
    env.controller_reset(single);
    env.cycles(env.summary_cycles);
    void'(env.sb.check(env.vif.ready === 1'b0, $sformatf(
                       "ready output low while leaf %0d reloads alone", single)));
    env.expect_reg(TAN_ID_ROOT, TAN_REG_READY, 32'h0);
    for (int k = 0; k < 4; k++)
      if (k != single) env.expect_reg(k, REG_STATUS, STATUS_READY, STATUS_READY);
    env.wait_reload(4'(1 << single));
    env.units[single].check_reload(image, "single reload");
    env.sb.note($sformatf("leaf %0d reloaded alone in %0d cycles", single,
                          env.reload_cycles[single]));

    // Session end of one controller through the LEAF interrupt
    env.write_reg(TAN_ID_ROOT, TAN_REG_IRQ_ENABLE, IRQ_SUMMARY_LEAF);
    env.use_irq = 1'b1;
    env.start_sessions(4'(1 << single), 4'h8, 1'b0);
    waited = 0;
    while (env.vif.irq !== 1'b1 && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
    end
    env.stop_on_hang(env.vif.irq === 1'b1, "irq output raised by the session end");
    env.read_reg(single, REG_STATUS, status);
    void'(env.sb.check(status[1], $sformatf("leaf %0d DONE when irq rises", single)));
    env.units[single].check_session(4'h8, status);
    env.expect_reg(TAN_ID_ROOT, TAN_REG_IRQ_STATUS, IRQ_SUMMARY_LEAF);
    for (int k = 0; k < 4; k++)
      void'(env.sb.compare(hb_tan_probe_pkg::irq[k], k == single, $sformatf(
                           "irq of leaf %0d after the session of leaf %0d", k, single)));

    env.write_reg(TAN_ID_ROOT, TAN_REG_IRQ_ENABLE, 32'h0);
    expect_irq(1'b0, "with the LEAF enable cleared");
    env.expect_reg(TAN_ID_ROOT, TAN_REG_IRQ_STATUS, IRQ_SUMMARY_LEAF);
    env.write_reg(TAN_ID_ROOT, TAN_REG_IRQ_ENABLE, IRQ_SUMMARY_LEAF);
    expect_irq(1'b1, "with the LEAF enable set again");
    env.write_reg(single, REG_IRQ_STATUS, IRQ_DONE);
    expect_irq(1'b0, "after the controller's DONE is cleared");
    env.expect_reg(TAN_ID_ROOT, TAN_REG_IRQ_STATUS, 32'h0);

    // A second broadcast START while every controller is busy is refused by
    // each, and the REFUSED events of two of them raise the summary.
    env.use_irq = 1'b0;
    env.start_sessions(4'hF, 4'h8, 1'b0);
    env.write_reg(0, REG_IRQ_ENABLE, IRQ_REFUSED);
    env.write_reg(3, REG_IRQ_ENABLE, IRQ_REFUSED);
    void'(env.sb.check(env.vif.irq === 1'b0, "irq output low before the refused START"));
    env.write_reg(TAN_ID_BROADCAST, REG_CTRL, CTRL_START);
    expect_irq(1'b1, "after a broadcast START refused by busy controllers");
    for (int k = 0; k < 4; k++) begin
      env.read_reg(k, REG_IRQ_STATUS, value);
      void'(env.sb.check((value & IRQ_REFUSED) != 0, $sformatf("leaf %0d IRQ_STATUS.REFUSED", k)));
    end
    env.write_reg(0, REG_IRQ_STATUS, IRQ_REFUSED);
    env.cycles(env.summary_cycles);
    void'(env.sb.check(env.vif.irq === 1'b1, "irq output high while leaf 3 holds REFUSED"));
    env.write_reg(3, REG_IRQ_STATUS, IRQ_REFUSED);
    expect_irq(1'b0, "after both REFUSED events are cleared");
    begin
      bit [31:0] statuses[4];
      env.wait_sessions(4'hF, statuses);
      for (int k = 0; k < 4; k++) env.units[k].check_session(4'h8, statuses[k]);
    end
    expect_all(4'h8, RES_PASS, "sessions kept running through the refused START");
    env.expect_reg(TAN_ID_ROOT, TAN_REG_READY, 32'h1);
    void'(env.sb.check(env.vif.ready === 1'b1, "ready output high at the end"));
  endtask
endclass

// ------------------------------------------------------------------------
// Every controller reloads its own window at once: chains, reload lengths
// and the worst fuse wait
class hb_tan_test_reload_wait extends hb_tan_sys_test;
  function new(hb_tan_sys_env env);
    super.new(env);
  endfunction

  // Committed blocks under the first headers of the window, entries of full
  // segments dealt over them. One header in three is left uncommitted and
  // must not load.
  function void preload(hb_tan_unit unit, output bit want[4][]);
    bit blocks[4][4][];
    int count = 1 + env.rng.below(4);
    int next = 32 * unit.build.fuse_blocks;
    unit.empty_image(want);
    for (int b = 0; b < 4; b++) unit.empty_image(blocks[b]);
    for (int m = 0; m < 4; m++) begin
      bit full[] = new[unit.build.segment_bits(m)];
      if (!env.rng.chance(75)) continue;
      unit.full_segment(m, full);
      for (int e = 0; e < unit.build.entries(m); e++) begin
        int b = env.rng.below(count);
        int first = unit.entry_offset(m, e);
        int last = e + 1 < unit.build.entries(m) ? unit.entry_offset(m, e + 1) :
            unit.build.segment_bits(m);
        for (int i = first; i < last; i++) blocks[b][m][i] = full[i];
      end
    end
    for (int b = 0; b < count; b++) begin
      bit commit = b == 0 || env.rng.below(3) != 0;
      next = unit.preload_block(b, next, blocks[b], commit);
      if (commit) for (int m = 0; m < 4; m++) foreach (want[m][i]) want[m][i] |= blocks[b][m][i];
    end
    env.sb.note($sformatf("leaf %0d: %0d blocks preloaded, data ends at %0d", unit.leaf, count,
                          next));
  endfunction

  task body();
    bit     want[4][4][];
    longint worst;
    longint alone;

    bring_up();
    for (int k = 0; k < 4; k++) preload(env.units[k], want[k]);

    env.common_reset();
    env.wait_reload(4'hF);
    worst = env.worst_wait();
    for (int k = 0; k < 4; k++) env.units[k].check_reload(want[k], "common reload");
    env.check_box_bounds("common reload");
    env.check_traffic("common reload");

    env.sb.measure("reload_fuse_wait_worst", worst);
    for (int k = 0; k < 4; k++)
      env.sb.measure($sformatf("reload_box_wait_leaf%0d", k), env.box_wait_worst[k]);
    for (int k = 0; k < 4; k++) begin
      env.sb.measure($sformatf("reload_cycles_leaf%0d", k), env.reload_cycles[k]);
      env.sb.note($sformatf("leaf %0d: %0d fuse reads, worst wait %0d, mean wait %0d", k,
                            hb_tan_probe_pkg::waits[k], hb_tan_probe_pkg::wait_worst[k],
                            hb_tan_probe_pkg::waits[k] == 0 ? 0 :
                            hb_tan_probe_pkg::wait_total[k] / hb_tan_probe_pkg::waits[k]));
      void'(env.sb.check(hb_tan_probe_pkg::waits[k] > 0, $sformatf(
                         "leaf %0d fuse reads seen at reload", k)));
      // A read never ends before the controller's own 16-cycle count, and
      // each longer read adds at most its excess over 14 cycles.
      void'(env.sb.check(env.reload_cycles[k] >= 1088 &&
                         env.reload_cycles[k] <= 1088 + hb_tan_probe_pkg::excess[k], $sformatf(
                         "leaf %0d reload of %0d cycles within 1,088 and 1,088 + %0d", k,
                         env.reload_cycles[k], hb_tan_probe_pkg::excess[k])));
    end

    // The same window reloaded with the other controllers idle
    env.clear_probes();
    env.controller_reset(0);
    env.wait_reload(4'h1);
    alone = env.reload_cycles[0];
    env.units[0].check_reload(want[0], "reload alone");
    void'(env.sb.check(alone >= 1088 && alone <= 1088 + hb_tan_probe_pkg::excess[0], $sformatf(
                       "leaf 0 reload alone of %0d cycles within 1,088 and 1,088 + %0d", alone,
                       hb_tan_probe_pkg::excess[0])));
    env.sb.measure("reload_cycles_leaf0_alone", alone);
    env.sb.measure("reload_fuse_wait_leaf0_alone", hb_tan_probe_pkg::wait_worst[0]);
  endtask
endclass

// --------------------------------------------------------------- selector
function automatic hb_tan_sys_test create(string name, hb_tan_sys_env env);
  case (name)
    "broadcast_start": begin
      hb_tan_test_broadcast_start test = new(env);
      return test;
    end
    "fuse_multi": begin
      hb_tan_test_fuse_multi test = new(env);
      return test;
    end
    "fuse_long": begin
      hb_tan_test_fuse_long test = new(env);
      return test;
    end
    "incremental": begin
      hb_tan_test_incremental test = new(env);
      return test;
    end
    "incremental_long": begin
      hb_tan_test_incremental_long test = new(env);
      return test;
    end
    "net_reset_prog": begin
      hb_tan_test_net_reset_prog test = new(env);
      return test;
    end
    "ctrl_reset_prog": begin
      hb_tan_test_ctrl_reset_prog test = new(env);
      return test;
    end
    "net_reset_prog_one_cycle": begin
      hb_tan_test_net_reset_prog_one_cycle test = new(env);
      return test;
    end
    "ctrl_reset_prog_one_cycle": begin
      hb_tan_test_ctrl_reset_prog_one_cycle test = new(env);
      return test;
    end
    "ready_irq": begin
      hb_tan_test_ready_irq test = new(env);
      return test;
    end
    "reload_wait": begin
      hb_tan_test_reload_wait test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

task automatic run(virtual hb_tan_host_if vif, virtual hb_tan_sys_if cif, output bit passed);
  string          name = "broadcast_start";
  int             seed = 1;
  hb_tan_sys_env  env;
  hb_tan_sys_test test;
  void'($value$plusargs("TEST=%s", name));
  void'($value$plusargs("SEED=%d", seed));
  passed = 1'b0;
  env  = new(vif, cif, name, seed);
  test = create(name, env);
  env.host.idle();
  fork
    env.monitor();
    env.watch_pready();
  join_none
  if (test == null) begin
    $display("FAIL tan_test/%s seed=%0d: no such test", name, seed);
    return;
  end
  test.body();
  env.check_models("end of test");
  env.check_network("end of test", 1'b0);
  env.sb.note($sformatf("longest host access %0d cycles", env.longest_access));
  env.sb.report();
  passed = env.sb.passed();
endtask

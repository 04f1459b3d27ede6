// =============================================================================
// hb_test_meetings.sv : outcomes where two requests meet
// =============================================================================

class hb_test_meetings extends hb_test_periphery;
  int     quick;

  localparam int SCENE_SESSION = 0;
  localparam int SCENE_RELOAD  = 1;

  function new(hb_env env);
    super.new(env);
  endfunction

  // ------------------------------------------------------------ scenarios
  // A session of the fault-free memory, or a reset and reload. Both repeat
  // cycle for cycle, so an access at an offset from START or from the end
  // of reset meets the same internal event every time.
  task begin_scene(int scene, output longint origin);
    if (scene == SCENE_SESSION) begin
      start_timed(1 << quick, 32'h0);
      origin = start_cycle;
    end else begin
      @(posedge env.vif.clk);
      reset_now(6, 1'b0);
      origin = release_cycle;
    end
  endtask

  task end_scene(int scene, output bit [31:0] status);
    if (scene == SCENE_SESSION) begin
      wait_idle(status);
      expect_result(quick, RES_PASS, "fault-free session");
    end else begin
      wait_reload("scene");
      env.read_reg(REG_STATUS, status);
    end
  endtask

  // Repeats the scene with one access whose access phase is at origin plus
  // offset. Returns the read data or, for a write, nothing.
  task probe(int scene, longint offset, bit write, bit [11:0] address, bit [31:0] data,
             output bit [31:0] read_data, output bit [31:0] status);
    longint origin;
    bit     error;
    begin_scene(scene, origin);
    access_at(origin + offset, write, address, data, read_data, error);
    void'(env.sb.compare(error, 0, $sformatf("PSLVERR of the access at offset %0d", offset)));
    end_scene(scene, status);
  endtask

  // First offset at which a read of address shows (data & mask) != 0 equal
  // to want. A coarse poll finds the window and probes narrow it.
  task find_edge(int scene, bit [11:0] address, bit [31:0] mask, bit want,
                 output longint edge_offset);
    longint    origin;
    longint    found = -1;
    longint    previous = 0;
    bit [31:0] data;
    bit [31:0] status;
    bit        error;
    begin_scene(scene, origin);
    for (int k = 0; k < env.wait_limit / 4 && found < 0; k++) begin
      longint when = env.vif.cycle + 1;
      access_now(1'b0, address, 32'h0, data, error);
      if (((data & mask) != 0) == want) found = when - origin;
      else previous = when - origin;
    end
    end_scene(scene, status);
    env.stop_on_hang(found >= 0, $sformatf("register 0x%03h reached %0d", address, want));
    edge_offset = found;
    for (longint offset = previous + 1; offset < found; offset++) begin
      probe(scene, offset, 1'b0, address, 32'h0, data, status);
      if (((data & mask) != 0) == want) begin
        edge_offset = offset;
        break;
      end
    end
    sb_note($sformatf("register 0x%03h mask 0x%0h reaches %0d at offset %0d", address, mask, want,
                      edge_offset));
  endtask

  // ---------------------------------------------------------------- body
  task body();
    int        m = default_memory();
    int        row[];
    int        col[];
    int        state;
    bit [31:0] data;
    bit [31:0] status;
    bit [31:0] status_before;
    bit [31:0] result_before;
    bit [31:0] irq_before;
    bit        error;
    bit        found;
    longint    ready_edge;
    longint    idle_edge;
    longint    done_edge;
    bit        image[16][];
    bit        saved[16][];

    quick = env.build.is_large ? 4 : 2;
    @(posedge env.vif.clk);
    reset_now(8);
    wait_reload("first reload");
    fused_image(image);
    pick_free_cells(m, 3, row, col);
    srams[m].stuck_at(AREA_MAIN, row[0], col[0], 1'b1);
    srams[m].stuck_at(AREA_MAIN, row[1], col[1], 1'b0);
    srams[m].transition_at(AREA_MAIN, row[2], col[2], 1'b1);

    // ------------------------------------------------ read path latency
    find_edge(SCENE_RELOAD, REG_STATUS, STATUS_READY, 1'b1, ready_edge);
    sb_note($sformatf("ready port at offset %0d, STATUS.READY read at %0d",
                      ready_rise - release_cycle, ready_edge));
    void'(env.sb.check(ready_edge > ready_rise - release_cycle - 1, $sformatf(
                       "STATUS.READY read at offset %0d, not before the ready port at %0d",
                       ready_edge, ready_rise - release_cycle)));

    // write to read turnaround, back to back and one cycle apart
    env.write_reg(REG_OPTIONS, 32'h0);
    access_now(1'b1, REG_OPTIONS, 32'h5, data, error);
    access_now(1'b0, REG_OPTIONS, 32'h0, data, error);
    void'(env.sb.compare(data, 32'h5, "OPTIONS read back to back after its write"));
    env.write_reg(REG_OPTIONS, 32'h0);

    // ------------------------------------------------ START before READY
    for (int k = 0; k < env.build.memories; k++) begin
      srams[k].reads  = 0;
      srams[k].writes = 0;
    end
    @(posedge env.vif.clk);
    reset_now(5);
    env.cycles(env.rng.range(4, int'(reload_length) / 2));
    #1 access_now(1'b1, REG_CTRL, CTRL_START, data, error);
    void'(env.sb.compare(error, 0, "PSLVERR of START during the reload"));
    env.read_reg(REG_IRQ_STATUS, data);
    void'(env.sb.compare(data, IRQ_REFUSED, "IRQ_STATUS after START during the reload"));
    env.read_reg(REG_STATUS, data);
    void'(env.sb.compare(data, 32'h0, "STATUS after START during the reload"));

    // ABORT during the same reload has no effect either.
    access_now(1'b1, REG_CTRL, CTRL_ABORT, data, error);
    void'(env.sb.compare(error, 0, "PSLVERR of ABORT during the reload"));
    wait_reload("START and ABORT during the reload");
    expect_chains(image, "reload with START and ABORT");
    env.cycles(50);
    env.read_reg(REG_STATUS, data);
    void'(env.sb.compare(data, STATUS_READY, "no session after START during the reload"));
    env.expect_reg(REG_IRQ_STATUS, IRQ_REFUSED | IRQ_READY);
    for (int k = 0; k < env.build.memories; k++)
      void'(env.sb.compare(srams[k].reads + srams[k].writes, 0,
                           $sformatf("memory %0d operations after a refused START", k)));

    // ---------------------------------- START and ABORT in one write, idle
    env.write_reg(REG_IRQ_STATUS, 32'hF);
    start_timed(1 << m, CTRL_ABORT);
    env.read_reg(REG_STATUS, data);
    void'(env.sb.check(data[0], "START with ABORT while idle starts a session"));
    wait_idle(status);
    env.check_memory(m, state, status);
    expect_state(state, RES_REPAIRED, "session started with ABORT in the same write");
    void'(env.sb.check(!status[2], "no ERROR when ABORT came with START"));

    // ------------------------------------------------- ABORT while idle
    env.read_reg(REG_STATUS, status_before);
    env.read_reg(REG_IRQ_STATUS, irq_before);
    env.read_reg(REG_RESULT + 12'(4 * m), result_before);
    save_chains(saved);
    env.write_reg(REG_CTRL, CTRL_ABORT);
    env.cycles(20);
    env.expect_reg(REG_STATUS, status_before);
    env.expect_reg(REG_IRQ_STATUS, irq_before);
    env.expect_reg(REG_RESULT + 12'(4 * m), result_before);
    expect_chains(saved, "ABORT while idle");

    // ------------------------------------------------ requests while busy
    @(posedge env.vif.clk);
    reset_now(8);
    wait_reload("reload before the busy writes");
    env.options = 3'b010;
    env.start_session(1 << m, 1'b0);
    wait_phase(4, m, status, found);
    void'(env.sb.check(found, "array test seen before the busy writes"));
    busy_writes(m);
    wait_idle(status);
    env.check_memory(m, state, status);
    expect_state(state, RES_REPAIRED, "session with refused writes");
    env.expect_reg(REG_IRQ_STATUS, IRQ_DONE, IRQ_DONE | IRQ_ERROR | IRQ_REFUSED);
    env.options = 3'b000;

    // ---------------------------------- ABORT in the last busy cycle
    env.write_reg(REG_IRQ_STATUS, 32'hF);
    find_edge(SCENE_SESSION, REG_STATUS, STATUS_BUSY, 1'b0, idle_edge);
    last_cycle_abort(idle_edge);

    // --------------------------------- W1C and a new event in one cycle
    find_edge(SCENE_SESSION, REG_STATUS, STATUS_DONE, 1'b1, done_edge);
    sweep_clear(SCENE_SESSION, IRQ_DONE, done_edge);
    sweep_clear(SCENE_RELOAD, IRQ_READY, ready_edge);

    // The design still repairs normally afterwards.
    @(posedge env.vif.clk);
    reset_now(8);
    wait_reload("final reload");
    normal_session(m, "after the meetings", state);
    expect_state(state, RES_REPAIRED, "final repair");
  endtask

  // ------------------------------------------------------ busy writes
  task busy_writes(int m);
    bit [31:0] data;
    bit [31:0] mask = (1 << m);
    bit [31:0] status;

    // START while busy: accepted write, START refused and reported
    env.write_reg(REG_IRQ_STATUS, IRQ_REFUSED);
    env.expect_reg(REG_IRQ_STATUS, 32'h0, IRQ_REFUSED);
    env.write_reg(REG_CTRL, CTRL_START);
    env.expect_reg(REG_IRQ_STATUS, IRQ_REFUSED, IRQ_REFUSED);
    env.read_reg(REG_STATUS, status);
    void'(env.sb.compare(status[2:0], 3'b001, "session continues after START while busy"));

    // START and ABORT in one write while busy: both dropped
    env.write_reg(REG_IRQ_STATUS, IRQ_REFUSED);
    env.write_reg(REG_CTRL, CTRL_START | CTRL_ABORT);
    env.expect_reg(REG_IRQ_STATUS, IRQ_REFUSED, IRQ_REFUSED);
    env.read_reg(REG_STATUS, status);
    void'(env.sb.compare(status[2:0], 3'b001, "session continues after START with ABORT"));

    // locked registers
    env.write_reg(REG_MCODE, 32'h0, 1'b1);
    env.write_reg(REG_MCODE + 12'(4 * 7), 32'h0012, 1'b1);
    env.write_reg(REG_OPTIONS, 32'h5, 1'b1);
    env.write_reg(REG_MEM_MASK, mask | 32'h1 | 32'h8, 1'b1);
    env.write_reg(REG_FUSE_TIMING, 32'h0008_0004, 1'b1);
    env.expect_reg(REG_MCODE, 32'h0012);
    env.expect_reg(REG_MCODE + 12'(4 * 7), 32'h0);
    env.expect_reg(REG_OPTIONS, 32'h2);
    env.expect_reg(REG_MEM_MASK, mask);
    env.expect_reg(REG_FUSE_TIMING, env.fuse_timing);

    // CTRL writes that change the mode bits are refused whole.
    env.write_reg(REG_IRQ_STATUS, IRQ_REFUSED);
    env.write_reg(REG_CTRL, CTRL_TEST_ONLY, 1'b1);
    env.write_reg(REG_CTRL, CTRL_FUSE_PROG, 1'b1);
    env.write_reg(REG_CTRL, CTRL_FUSE_PROG | CTRL_ABORT, 1'b1);
    env.write_reg(REG_CTRL, CTRL_TEST_ONLY | CTRL_START, 1'b1);
    env.expect_reg(REG_CTRL, 32'h0);
    env.expect_reg(REG_IRQ_STATUS, 32'h0, IRQ_REFUSED);
    env.read_reg(REG_STATUS, status);
    void'(env.sb.compare(status[2:0], 3'b001, "session continues after refused CTRL writes"));

    // A CTRL write that keeps the mode bits is accepted, and so is
    // IRQ_ENABLE.
    env.write_reg(REG_CTRL, 32'h0);
    env.write_reg(REG_CTRL, 32'hFFFF_FFF0);
    env.write_reg(REG_IRQ_ENABLE, IRQ_READY);
    env.expect_reg(REG_IRQ_ENABLE, IRQ_READY);
    env.write_reg(REG_IRQ_ENABLE, 32'h0);

    // Every register reads while busy.
    for (int word = 0; word <= 10; word++) env.read_reg(12'(4 * word), data);
    for (int k = 0; k < env.build.memories; k++) env.read_reg(REG_RESULT + 12'(4 * k), data);
    for (int e = 0; e < 16; e++) env.read_reg(REG_MCODE + 12'(4 * e), data);
    env.read_reg(REG_STATUS, status);
    void'(env.sb.compare(status[2:0], 3'b001, "session still busy after the reads"));
  endtask

  // ---------------------------------------------- ABORT at the last cycle
  // first_idle is the first offset whose read shows BUSY clear. A read
  // returns the values of its setup phase, so the last busy cycle is
  // first_idle - 2. An ABORT whose access phase falls in it or later leaves a
  // normal end, and one a cycle earlier aborts the session.
  task last_cycle_abort(longint first_idle);
    longint last_busy = first_idle - 2;
    for (longint offset = last_busy - 1; offset <= first_idle + 1; offset++) begin
      bit [31:0] data;
      bit [31:0] status;
      bit [31:0] irq;
      bit        aborted = offset < last_busy;
      string     when = $sformatf("ABORT at offset %0d, last busy cycle %0d", offset, last_busy);
      env.write_reg(REG_IRQ_STATUS, 32'hF);
      probe(SCENE_SESSION, offset, 1'b1, REG_CTRL, CTRL_ABORT, data, status);
      env.read_reg(REG_IRQ_STATUS, irq);
      sb_note($sformatf("%s: STATUS 0x%03h IRQ_STATUS 0x%0h", when, status, irq));
      void'(env.sb.compare(status[2], aborted, {"STATUS.ERROR after ", when}));
      void'(env.sb.compare(irq & (IRQ_DONE | IRQ_ERROR),
                           aborted ? IRQ_DONE | IRQ_ERROR : IRQ_DONE, {"IRQ_STATUS after ", when}));
    end
  endtask

  // ------------------------------------------------------ W1C sweep
  // event_read is the first offset whose STATUS read shows the event, so the
  // event is taken to happen in cycle event_read - 1. A W1C at offset
  // event_read has its setup phase in that cycle and must leave the bit set.
  // Earlier clears act before the event, which sets the bit again, and later
  // ones clear it.
  task sweep_clear(int scene, bit [31:0] bit_mask, longint event_read);
    for (longint offset = event_read - 3; offset <= event_read + 2; offset++) begin
      bit [31:0] data;
      bit [31:0] status;
      bit [31:0] irq;
      longint    origin;
      string     when = $sformatf("W1C of 0x%0h at offset %0d, event in cycle %0d", bit_mask,
                                  offset, event_read - 1);

      // the bit is set by a previous scene
      env.read_reg(REG_IRQ_STATUS, irq);
      if ((irq & bit_mask) == 0) begin
        begin_scene(scene, origin);
        end_scene(scene, status);
      end
      env.expect_reg(REG_IRQ_STATUS, bit_mask, bit_mask);

      probe(scene, offset, 1'b1, REG_IRQ_STATUS, bit_mask, data, status);
      env.read_reg(REG_IRQ_STATUS, irq);
      sb_note($sformatf("%s: bit %0d", when, (irq & bit_mask) != 0));
      void'(env.sb.compare(irq & bit_mask, offset <= event_read ? bit_mask : 32'h0,
                           {"IRQ_STATUS after ", when}));
    end
  endtask
endclass

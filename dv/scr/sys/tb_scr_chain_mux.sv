// =============================================================================
// tb_scr_chain_mux.sv : chain multiplexer against a behavioural ring
// =============================================================================

// Class members are read through handles, which the usage check does not follow.
/* verilator lint_off UNUSEDSIGNAL */
module tb_scr_chain_mux;
  localparam int L     = 29;
  localparam int RING  = L + 1;

  logic         clk;
  logic         rst_n;
  logic         ctrl_ready;
  logic         c_shift;
  logic         c_update;
  logic         c_si;
  logic         c_so;
  logic         e_request;
  logic         e_grant;
  logic         e_shift;
  logic         e_update;
  logic         e_si;
  logic         e_so;
  logic         m_chain_shift;
  logic         m_chain_si;
  logic         m_chain_update;
  logic         s_chain_so;
  logic         reload_required;

  // ring of the macros, and the serial output stage of each master
  logic [L-1:0] ring;
  logic [L-1:0] active;
  logic         c_stage;
  logic         e_stage;
  logic         reload_mode;
  logic         reload_bit;

  longint       cycle;
  string        test_name;
  int           seed;
  int           checks;
  int           failures;

  assign s_chain_so = ring[0];
  assign c_si       = reload_mode ? reload_bit : c_stage;
  assign e_si       = e_stage;

  hb_scr_chain_mux #(
      .L(L)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_ready     (ctrl_ready),
      .c_shift        (c_shift),
      .c_si           (c_si),
      .c_update       (c_update),
      .c_so           (c_so),
      .e_request      (e_request),
      .e_grant        (e_grant),
      .e_shift        (e_shift),
      .e_si           (e_si),
      .e_update       (e_update),
      .e_so           (e_so),
      .m_chain_shift  (m_chain_shift),
      .m_chain_si     (m_chain_si),
      .m_chain_update (m_chain_update),
      .s_chain_so     (s_chain_so),
      .reload_required(reload_required)
  );

  // ------------------------------------------------------------------- clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bit started;

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n === 1'b0) started <= 1'b1;
    if (m_chain_shift === 1'b1) ring <= {m_chain_si, ring[L-1:1]};
    if (m_chain_update === 1'b1) active <= ring;
    if (c_shift) c_stage <= c_so;
    if (e_shift) e_stage <= e_so;
  end

  // ---------------------------------------------------------------- checking
  function automatic bit check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 40)
        $display("[mux/%s seed=%0d] ERROR cycle %0d: %s", test_name, seed, cycle, what);
    end
    return ok;
  endfunction

  // ============================================================ reference
  // The specification fixes the grant and flag rules but not their latency
  // in cycles. Every latency combination below runs in parallel, one is
  // dropped at its first mismatch, and a run fails when none is left.
  class mux_reference;
    int    grant_latency;  // 0 combinational, 1 registered
    int    set_latency;    // cycles from the request's fall to the flag
    bit    alive = 1;
    string verdict;

    bit    grant_reg;
    int    count;
    bit    flag;
    bit    previous_request;
    int    set_timer;
    bit    grant_now;

    function new(int grant_latency, int set_latency);
      this.grant_latency = grant_latency;
      this.set_latency   = set_latency;
    endfunction

    function string name();
      return $sformatf("grant %0d, set %0d", grant_latency, set_latency);
    endfunction

    // Outputs of the cycle from its inputs and the state left by the last edge.
    function void predict(bit reset_n, bit request, bit ready);
      if (grant_latency == 0) grant_now = reset_n && request && ready && !flag;
      else grant_now = grant_reg;
    endfunction

    // The grant is not compared in reset, where it falls within a cycle.
    function void compare(longint cycle, bit reset_n, bit grant, bit required);
      if (!alive) return;
      if (reset_n && grant !== grant_now) begin
        alive   = 0;
        verdict = $sformatf("cycle %0d: grant %b, expected %b", cycle, grant, grant_now);
      end else if (required !== flag) begin
        alive   = 0;
        verdict = $sformatf("cycle %0d: reload_required %b, expected %b", cycle, required, flag);
      end
    endfunction

    // State at the edge that ends the cycle. A latency of n makes a change
    // caused by this cycle's inputs visible n cycles later.
    function void advance(bit reset_n, bit request, bit ready, bit shift);
      bit falls = previous_request && !request;

      if (set_timer > 0 && --set_timer == 0) flag = 1;
      if (falls && count != 0) begin
        if (set_latency == 1) flag = 1;
        else set_timer = set_latency - 1;
      end

      // The controller's reset clears the flag, and ready stays low until
      // its reload has ended, so no grant comes early.
      if (!reset_n) begin
        count     = 0;
        flag      = 0;
        set_timer = 0;
      end else if (grant_now && shift) count = (count + 1) % (L + 1);

      grant_reg        = reset_n && request && ready && (grant_reg || !flag);
      previous_request = request;
    endfunction
  endclass

  mux_reference references[$];

  initial begin
    for (int g = 0; g <= 1; g++)
      for (int s = 1; s <= 2; s++) begin
        mux_reference variant;
        variant = new(g, s);
        references.push_back(variant);
      end
  end

  // Inputs change one time unit after the edge, so the middle of the cycle
  // sees the values of the whole cycle.
  always @(negedge clk) if (started) sample();

  function automatic void sample();
    logic g = e_grant;

    // routing by the grant the multiplexer shows
    if (g === 1'b1) begin
      void'(check(m_chain_shift === e_shift, "chain shift follows the engine"));
      void'(check(m_chain_si === e_si, "chain input follows the engine"));
      void'(check(m_chain_update === e_update, "chain update follows the engine"));
      void'(check(e_so === s_chain_so, "engine reads the chain"));
      void'(check(c_so === 1'b0, "controller reads 0 while the engine holds the grant"));
    end else begin
      void'(check(g === 1'b0, $sformatf("grant is %b", g)));
      void'(check(m_chain_shift === c_shift, "chain shift follows the controller"));
      void'(check(m_chain_si === c_si, "chain input follows the controller"));
      void'(check(m_chain_update === c_update, "chain update follows the controller"));
      void'(check(c_so === s_chain_so, "controller reads the chain"));
      void'(check(e_so === 1'b0, "engine reads 0 without the grant"));
    end

    // reference variants
    foreach (references[k]) begin
      references[k].predict(rst_n, e_request, ctrl_ready);
      references[k].compare(cycle, rst_n, g, reload_required);
      references[k].advance(rst_n, e_request, ctrl_ready, e_shift);
    end
  endfunction

  function automatic int survivors();
    int count = 0;
    foreach (references[k]) if (references[k].alive) count++;
    return count;
  endfunction

  // ============================================================ stimulus
  task automatic step(int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic idle_inputs();
    c_shift     = 1'b0;
    c_update    = 1'b0;
    e_request   = 1'b0;
    e_shift     = 1'b0;
    e_update    = 1'b0;
    reload_mode = 1'b0;
    reload_bit  = 1'b0;
  endtask

  logic [L-1:0] pattern;

  // Controller reset, then a reload that writes pattern into the ring and
  // pulses the update. ready rises in the cycle after the update.
  task automatic controller_reset(int length, int reload_gap);
    rst_n      = 1'b0;
    c_shift    = 1'b0;
    c_update   = 1'b0;
    step(1);
    ctrl_ready = 1'b0;
    step(length - 1);
    rst_n = 1'b1;
    step(reload_gap);
    pattern     = {$urandom(), $urandom()};
    reload_mode = 1'b1;
    for (int k = 0; k <= L; k++) begin
      // bit k lands in ring[k - 1] after the rotation, bit 0 in the stage
      reload_bit = k == 0 ? 1'b0 : pattern[k-1];
      c_shift    = 1'b1;
      step();
    end
    c_shift     = 1'b0;
    reload_mode = 1'b0;
    c_update    = 1'b1;
    step();
    c_update   = 1'b0;
    ctrl_ready = 1'b1;
    step();
    void'(check(ring == pattern, $sformatf("ring %h after the reload, written %h", ring, pattern)));
    void'(check(active == pattern, "reload applied by the update"));
  endtask

  // Controller rotation of L + 1 shifts and an update while it may or may
  // not own the chain.
  task automatic controller_rotation(output bit saw_data);
    saw_data = 0;
    for (int k = 0; k <= L; k++) begin
      c_shift = 1'b1;
      if (c_so === 1'b1) saw_data = 1;
      step();
    end
    c_shift  = 1'b0;
    c_update = 1'b1;
    step();
    c_update = 1'b0;
  endtask

  // Waits up to limit cycles for the grant.
  task automatic wait_grant(int limit, output bit granted);
    int waited = 0;
    granted = 0;
    while (waited < limit) begin
      if (e_grant === 1'b1) begin
        granted = 1;
        return;
      end
      step();
      waited++;
    end
  endtask

  // Engine shifts while it holds the grant, with random gaps.
  task automatic engine_shifts(int count, int gap_percent);
    int done = 0;
    while (done < count) begin
      if (e_grant !== 1'b1) begin
        e_shift = 1'b0;
        return;
      end
      e_shift = ($urandom_range(99) >= gap_percent);
      step();
      if (e_shift) done++;
    end
    e_shift = 1'b0;
  endtask

  // Engine session: request, full rotations, optional update, release.
  task automatic engine_session(int rotations, int extra_shifts, bit pulse_update,
                                output bit granted);
    logic [L-1:0] held_ring;
    e_request = 1'b1;
    step();
    wait_grant(200, granted);
    if (!granted) begin
      e_request = 1'b0;
      step();
      return;
    end
    held_ring = ring;
    engine_shifts(rotations * RING + extra_shifts, 20);
    if (extra_shifts == 0 && e_grant === 1'b1)
      void'(check(ring == held_ring, $sformatf("ring %h after %0d full rotations, before %h", ring,
                                            rotations, held_ring)));
    if (pulse_update) begin
      e_update = 1'b1;
      step();
      e_update = 1'b0;
    end
    step($urandom_range(3));
    e_request = 1'b0;
    step(2);
  endtask

  // --------------------------------------------------------------- tests
  // grant rules: readiness, holding, dropped controller traffic
  task automatic test_grant();
    bit granted;
    bit saw_data;
    logic [L-1:0] held_ring;

    // no grant during the reload
    rst_n = 1'b0;
    e_request = 1'b1;
    step(4);
    ctrl_ready = 1'b0;
    rst_n = 1'b1;
    step(20);
    void'(check(e_grant === 1'b0, "no grant while the controller is not ready"));
    e_request = 1'b0;
    controller_reset(4, 3);

    repeat (12) begin
      engine_session($urandom_range(1, 3), 0, $urandom_range(1), granted);
      void'(check(granted, "grant for a request while ready"));
      void'(check(!reload_required, "no flag after whole rotations"));
      step($urandom_range(5));
    end

    // controller traffic while the engine holds the grant is dropped
    repeat (4) begin
      e_request = 1'b1;
      step();
      wait_grant(20, granted);
      void'(check(granted, "grant before the controller rotation"));
      held_ring = ring;
      controller_rotation(saw_data);
      void'(check(!saw_data, "controller read only zeros while the engine held the grant"));
      void'(check(ring == held_ring, "controller shifts dropped"));
      void'(check(e_grant === 1'b1, "grant held while the request is held"));
      e_request = 1'b0;
      step(3);
      void'(check(e_grant === 1'b0, "grant falls with the request"));

      // and the controller owns the chain again
      held_ring = ring;
      controller_rotation(saw_data);
      void'(check(ring == held_ring, "controller rotation restores the ring"));
    end

    // random requests, rotations and controller rotations
    repeat (40) begin
      case ($urandom_range(2))
        0: engine_session($urandom_range(1, 2), 0, $urandom_range(1), granted);
        1: controller_rotation(saw_data);
        default: step($urandom_range(1, 6));
      endcase
    end
  endtask

  // shift count modulo L + 1 and the flag on a release in mid-rotation
  task automatic test_count();
    bit granted;
    int partial;

    rst_n = 1'b0;
    step(3);
    ctrl_ready = 1'b0;
    rst_n = 1'b1;
    controller_reset(3, 2);

    repeat (6) begin
      // whole rotations split over several grants leave no flag
      engine_session(0, 7, 1'b0, granted);
      void'(check(granted, "grant for the first part"));
      void'(check(reload_required === 1'b1, "flag after 7 shifts"));

      // refused while flagged
      e_request = 1'b1;
      step(60);
      void'(check(e_grant === 1'b0, "no grant while reload_required"));
      e_request = 1'b0;
      step(2);

      // The controller's reset clears it, and a request waiting through the
      // reset and reload is granted once ready is back.
      e_request = 1'b1;
      controller_reset($urandom_range(2, 6), $urandom_range(1, 4));
      step(2);
      void'(check(reload_required === 1'b0, "flag cleared by the controller's reset"));
      void'(check(e_grant === 1'b1, "waiting request granted after the reload"));
      e_request = 1'b0;
      step(2);

      engine_session($urandom_range(1, 3), 0, 1'b1, granted);
      void'(check(granted && !reload_required, "grant after the reload, no flag"));

      // shifts without the grant are not counted
      repeat (20) begin
        e_shift = $urandom_range(1);
        step();
      end
      e_shift = 1'b0;
      step();
      engine_session(1, 0, 1'b0, granted);
      void'(check(granted && !reload_required, "no flag after shifts made without the grant"));

      // a rotation with a pause in its middle
      partial = $urandom_range(1, L);
      e_request = 1'b1;
      step();
      wait_grant(20, granted);
      engine_shifts(partial, 30);
      engine_shifts(RING - partial, 30);
      step();
      e_request = 1'b0;
      step(3);
      void'(check(reload_required === 1'b0, $sformatf(
                  "no flag after %0d + %0d shifts", partial, RING - partial)));

      // a release at 2 (L + 1) + k
      partial = $urandom_range(1, L);
      engine_session(2, partial, 1'b0, granted);
      void'(check(reload_required === 1'b1, $sformatf("flag after 2 rotations + %0d", partial)));
      controller_reset(3, 2);
    end
  endtask

  // the grant falls at the controller's reset, with no flag
  task automatic test_ctrl_reset();
    bit granted;
    int shifts;

    rst_n = 1'b0;
    step(3);
    ctrl_ready = 1'b0;
    rst_n = 1'b1;
    controller_reset(3, 2);

    repeat (8) begin
      shifts = $urandom_range(1, 2 * L);
      e_request = 1'b1;
      step();
      wait_grant(20, granted);
      void'(check(granted, "grant before the reset"));
      engine_shifts(shifts, 10);

      // The engine keeps its request and shift for a few cycles, as it
      // does until it sees the grant fall.
      e_shift = 1'b1;
      rst_n   = 1'b0;
      step();
      ctrl_ready = 1'b0;
      step();
      void'(check(e_grant === 1'b0, "grant fallen one cycle into the reset"));
      step($urandom_range(0, 3));
      e_shift   = 1'b0;
      e_request = 1'b0;
      step($urandom_range(1, 3));
      rst_n = 1'b1;
      step(4);
      void'(check(e_grant === 1'b0, "no grant during the reload"));
      void'(check(reload_required === 1'b0, "no flag after a grant lost to the reset"));

      // the reload itself, then the engine can request again
      begin
        logic [L-1:0] held_ring = ring;
        bit saw_data;
        controller_rotation(saw_data);
        void'(check(ring == held_ring, "reload rotation owns the chain"));
      end
      ctrl_ready = 1'b1;
      step();
      engine_session(1, 0, 1'b1, granted);
      void'(check(granted, "grant after the reload"));
      void'(check(reload_required === 1'b0, "no flag after the new grant"));
      controller_reset(3, 2);
    end

    // a request waiting through the whole reset and reload
    e_request = 1'b1;
    rst_n = 1'b0;
    step();
    ctrl_ready = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(30);
    void'(check(e_grant === 1'b0, "waiting request not granted before ready"));
    ctrl_ready = 1'b1;
    step(3);
    void'(check(e_grant === 1'b1, "waiting request granted once ready"));
    e_request = 1'b0;
    step(3);
  endtask

  // ------------------------------------------------------------------ run
  initial begin
    seed      = 1;
    test_name = "mux_grant";
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    ring       = {$urandom(), $urandom()};
    active     = '0;
    c_stage    = 1'b0;
    e_stage    = 1'b0;
    rst_n      = 1'b0;
    ctrl_ready = 1'b0;
    idle_inputs();
    step(2);

    case (test_name)
      "mux_grant":      test_grant();
      "mux_count":      test_count();
      "mux_ctrl_reset": test_ctrl_reset();
      default:          void'(check(0, $sformatf("unknown test %s", test_name)));
    endcase
    step(4);

    begin
      string held = "";
      foreach (references[k])
        if (references[k].alive) held = {held, " (", references[k].name(), ")"};
        else $display("[mux/%s seed=%0d] variant %s dropped at %s", test_name, seed,
                      references[k].name(), references[k].verdict);
      $display("MEASURE latency variants held:%s", held == "" ? " none" : held);
    end
    void'(check(survivors() > 0, "grant and reload_required match one latency variant"));
    $display("%s mux/%s seed=%0d checks=%0d failures=%0d",
             failures == 0 && checks > 0 ? "PASS" : "FAIL", test_name, seed, checks, failures);
    $finish;
  end

  initial begin
    #20_000_000;
    $display("FAIL mux/%s seed=%0d: time limit", test_name, seed);
    $finish;
  end
endmodule
/* verilator lint_on UNUSEDSIGNAL */

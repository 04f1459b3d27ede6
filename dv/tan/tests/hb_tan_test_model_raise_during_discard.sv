// =============================================================================
// hb_tan_test_model_raise_during_discard.sv : new request while a response is owed
// =============================================================================

class hb_tan_test_model_raise_during_discard extends hb_tan_test_model_base;
  int leaf = 0;
  int before_arrival;
  int after_arrival;
  int worst_gap;
  int idle_request;

  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  // One old program cut by a controller reset, and a new request that the
  // requester raises target cycles after the old one.
  task point(int target, bit new_pulse);
    int                length = rng().range(1, 4);
    int                lead;
    int                delay;
    int                old_bit = fresh_bit(leaf);
    int                new_address;
    int                new_box;
    bit [31:0]         want_data;
    longint            old_rise;
    longint            new_rise;
    hb_tan_link_packet ups[$];
    hb_tan_link_packet downs[$];
    string             what;

    // new address away from the old bit
    do new_address = inside_address(leaf, new_pulse);
    while (new_pulse ? new_address == old_bit : new_address == old_bit / 32);
    new_box   = box_address(leaf, new_pulse, new_address);
    want_data = new_pulse ? 32'h0 : env.model.word(new_box);

    // reset start and length that put the new rise at the target
    if (length > target - 1) length = target - 1;
    lead  = length < 2 ? 2 : length;
    delay = target - lead;
    what  = $sformatf("new %s %0d cycles after the old program, controller reset %0d cycles",
                      new_pulse ? "program" : "read", target, length);

    // old program, dropped by the controller reset
    env.next_cycle();
    raise(leaf, 1'b1, old_bit, 1, old_rise);
    repeat (delay) env.next_cycle();
    env.ctrl_reset(leaf, length);

    // new request, held until answered
    raise(leaf, new_pulse, new_address, 1, new_rise);
    void'(env.sb.compare(new_rise - old_rise, target, $sformatf("%s: rise offset", what)));
    finish(leaf, 2000, what);
    env.cycles(12);

    // packets on the leaf link
    fuse_packets(leaf, 1'b1, old_rise, env.now(), ups);
    fuse_packets(leaf, 1'b0, old_rise, env.now(), downs);
    if (!env.sb.compare(ups.size(), 2, $sformatf("%s: FUSE_REQ packets", what)) ||
        !env.sb.compare(downs.size(), 2, $sformatf("%s: FUSE_RSP packets", what))) begin
      foreach (ups[k]) env.sb.note(ups[k].describe());
      foreach (downs[k]) env.sb.note(downs[k].describe());
    end else begin
      void'(env.sb.check(ups[0].flag && ups[0].fuse_address() == old_bit,
                         $sformatf("%s: first FUSE_REQ is the old program (%s)", what,
                                   ups[0].describe())));
      void'(env.sb.check(ups[1].flag == new_pulse && ups[1].fuse_address() == new_address,
                         $sformatf("%s: second FUSE_REQ is the new request (%s)", what,
                                   ups[1].describe())));
      void'(env.sb.check(ups[1].first_cycle > downs[0].last_cycle, $sformatf(
          "%s: new FUSE_REQ at cycle %0d after the old FUSE_RSP whole at cycle %0d", what,
          ups[1].first_cycle, downs[0].last_cycle)));
      void'(env.sb.check(!downs[0].flag && !downs[1].flag,
                         $sformatf("%s: neither response refused", what)));
      void'(env.sb.compare(downs[1].data(), want_data, $sformatf("%s: new FUSE_RSP data", what)));
      void'(env.sb.check(env.requesters[leaf].arrival > downs[1].last_cycle, $sformatf(
          "%s: wait low at cycle %0d after the new FUSE_RSP whole at cycle %0d", what,
          env.requesters[leaf].arrival, downs[1].last_cycle)));
      // The leaf takes the response one cycle after its last flit, as it
      // would drop wait for it.
      if (new_rise <= downs[0].last_cycle + 1) begin
        before_arrival++;
        if (ups[1].first_cycle - downs[0].last_cycle > worst_gap)
          worst_gap = int'(ups[1].first_cycle - downs[0].last_cycle);
      end else begin
        after_arrival++;
        void'(env.sb.compare(ups[1].first_cycle - new_rise, idle_request, $sformatf(
            "%s: request to FUSE_REQ against the idle leaf", what)));
      end
    end

    // requester and fuse box
    void'(env.sb.check(env.requesters[leaf].answered, $sformatf("%s: answered", what)));
    if (!new_pulse)
      void'(env.sb.compare(env.requesters[leaf].data, want_data, $sformatf("%s: read data", what)));
    void'(env.sb.compare(box_accesses(1'b1, env.model.box_bit(leaf, old_bit), old_rise, env.now()),
                         1, $sformatf("%s: pulses of the old program", what)));
    void'(env.sb.compare(box_accesses(new_pulse, new_box, old_rise, env.now()), 1,
                         $sformatf("%s: box accesses of the new request", what)));
    void'(env.sb.compare(box_accesses_any(old_rise, env.now()), 2,
                         $sformatf("%s: box accesses", what)));
    env.wait_quiet(what, 40);
  endtask

  task body();
    int to_request;
    int to_response;

    env.preload_box(50);
    start_links();
    calibrate(leaf, 1'b1, to_request, to_response);
    idle_request = to_request;

    // new read, then new program, raised across the whole flight of the old one
    for (int kind = 0; kind < 2; kind++)
      for (int target = 3; target <= to_response + 3; target++) point(target, kind[0]);

    env.sb.measure("model_raise_during_discard_points_before_response", before_arrival);
    env.sb.measure("model_raise_during_discard_worst_request_after_response", worst_gap);
    void'(env.sb.check(before_arrival >= 2 * (to_response - 4), $sformatf(
        "%0d points raised the new request before the old response arrived", before_arrival)));
    void'(env.sb.compare(framing_errors, 0, "link framing errors"));
    env.check_root("after the sweep");
    env.check_box_image("after the sweep");
  endtask
endclass

// =============================================================================
// hb_tan_test_model_stale_response.sv : old response never reaches a new access
// =============================================================================

class hb_tan_test_model_stale_response extends hb_tan_test_model_base;
  int leaf = 0;
  int before_arrival;

  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  // Leaf 2 is refused first, so REFUSED_ID can only read 0 if the case
  // itself was refused.
  task mark_refused_id(output bit [31:0] refused);
    longint    rise;
    bit [31:0] data;

    env.next_cycle();
    raise(2, 1'b0, outside_address(2, 1'b0), 1, rise);
    finish(2, 2000, "leaf 2 refusal");
    env.wait_quiet("leaf 2 refusal", 20);
    read_root(TAN_REG_REFUSED_ID, data);
    void'(env.sb.compare(data, 2, "REFUSED_ID after the leaf 2 refusal"));
    env.root_write(TAN_REG_IRQ_STATUS, 32'h1);
    read_root(TAN_REG_IRQ_STATUS, data);
    void'(env.sb.compare(data[TAN_IRQ_REFUSED], 0, "IRQ_STATUS.REFUSED cleared"));
    read_root(TAN_REG_REFUSED, refused);
  endtask

  // An old program inside the window, cut by a controller reset after
  // delay cycles, then a request outside the window.
  task point(int delay, bit new_pulse);
    int                length = rng().range(1, 4);
    int                old_bit = fresh_bit(leaf);
    int                new_address = outside_address(leaf, new_pulse);
    longint            old_rise;
    longint            new_rise;
    longint            from;
    bit [31:0]         refused;
    bit [31:0]         data;
    int                pulses;
    hb_tan_link_packet ups[$];
    hb_tan_link_packet downs[$];
    string             what = $sformatf(
        "%s outside the window after a program cut %0d cycles in, controller reset %0d cycles",
        new_pulse ? "program" : "read", delay, length);

    mark_refused_id(refused);
    pulses = fuse_box.pulses;

    // old program, then the controller reset
    env.next_cycle();
    raise(leaf, 1'b1, old_bit, 1, old_rise);
    repeat (delay) env.next_cycle();
    env.ctrl_reset(leaf, length);

    // request outside the window, held until answered
    raise(leaf, new_pulse, new_address, 1, new_rise);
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
      void'(env.sb.check(!downs[0].flag, $sformatf("%s: old response not refused", what)));
      void'(env.sb.check(downs[1].flag, $sformatf("%s: new response refused", what)));
      void'(env.sb.compare(downs[1].data(), 0, $sformatf("%s: refused FUSE_RSP data", what)));
      void'(env.sb.check(env.requesters[leaf].arrival > downs[1].last_cycle, $sformatf(
          "%s: wait low at cycle %0d after the refused FUSE_RSP whole at cycle %0d", what,
          env.requesters[leaf].arrival, downs[1].last_cycle)));
      if (new_rise <= downs[0].last_cycle) before_arrival++;
    end

    // requester, fuse box and root registers
    void'(env.sb.check(env.requesters[leaf].answered, $sformatf("%s: answered", what)));
    void'(env.sb.compare(env.requesters[leaf].data, 0, $sformatf("%s: data presented", what)));
    void'(env.sb.compare(box_accesses(1'b1, env.model.box_bit(leaf, old_bit), old_rise, env.now()),
                         1, $sformatf("%s: pulses of the old program", what)));
    void'(env.sb.compare(box_accesses_any(old_rise, env.now()), 1,
                         $sformatf("%s: box accesses", what)));
    void'(env.sb.compare(fuse_box.pulses - pulses, 1, $sformatf("%s: full pulses", what)));
    env.wait_quiet(what, 40);
    read_root(TAN_REG_REFUSED, data);
    void'(env.sb.compare(data, refused + 1, $sformatf("%s: REFUSED", what)));
    read_root(TAN_REG_REFUSED_ID, data);
    void'(env.sb.compare(data, leaf, $sformatf("%s: REFUSED_ID", what)));
    read_root(TAN_REG_IRQ_STATUS, data);
    void'(env.sb.compare(data[TAN_IRQ_REFUSED], 1, $sformatf("%s: IRQ_STATUS.REFUSED", what)));
  endtask

  task body();
    int to_request;
    int to_response;

    env.preload_box(50);
    start_links();
    calibrate(leaf, 1'b1, to_request, to_response);

    // controller reset swept over the whole flight of the old program, with
    // a program and then a read refused after it
    for (int kind = 0; kind < 2; kind++)
      for (int delay = 1; delay <= to_response; delay++) point(delay, !kind[0]);

    env.sb.measure("model_stale_response_points_before_response", before_arrival);
    void'(env.sb.check(before_arrival >= 2 * (to_response - 8), $sformatf(
        "%0d points raised the refused request before the old response arrived",
        before_arrival)));
    void'(env.sb.compare(framing_errors, 0, "link framing errors"));
    env.check_root("after the sweep");
    env.check_box_image("after the sweep");
  endtask
endclass

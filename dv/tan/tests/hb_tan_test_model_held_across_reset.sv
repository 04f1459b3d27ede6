// =============================================================================
// hb_tan_test_model_held_across_reset.sv : request held through a network reset
// =============================================================================

class hb_tan_test_model_held_across_reset extends hb_tan_test_model_base;
  int leaf = 1;

  // where the reset met the old access: before its FUSE_REQ, in transit up,
  // at the box, in transit down, presented
  int phases[5];

  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  // true when a box access was still running at the reset edge
  function bit cut_at(longint rise, longint first);
    foreach (fuse_box.history[k])
      if (fuse_box.history[k].start_cycle >= rise && fuse_box.history[k].start_cycle < first &&
          (fuse_box.history[k].cut || fuse_box.history[k].end_cycle >= first))
        return 1;
    return 0;
  endfunction

  // The network reset is first sampled offset cycles after the request
  // rises, and before the rise for a negative offset.
  task point(bit pulse, int offset, int count);
    int                length = rng().range(1, 4);
    int                address = inside_address(leaf, pulse);
    int                box = box_address(leaf, pulse, address);
    bit [31:0]         want_data = pulse ? 32'h0 : env.model.word(box);
    longint            rise;
    longint            first;
    longint            last;
    int                phase;
    hb_tan_link_packet old_ups[$];
    hb_tan_link_packet old_downs[$];
    hb_tan_link_packet ups[$];
    hb_tan_link_packet downs[$];
    string             what;

    // A request that rises before the reset rises inside it.
    if (offset < 0 && length <= -offset) length = 1 - offset;
    what = $sformatf("%s held, network reset %0d cycles from cycle %0d of it",
                     pulse ? "program" : "read", length, offset);

    env.next_cycle();
    fork
      begin
        repeat (offset < 0 ? -offset : 0) env.next_cycle();
        raise(leaf, pulse, address, count, rise);
      end
      begin
        repeat (offset > 0 ? offset : 0) env.next_cycle();
        env.network_reset(length);
      end
    join
    first = env.reset_first[env.reset_first.size()-1];
    last  = env.reset_last[env.reset_last.size()-1];
    void'(env.sb.compare(first - rise, offset, $sformatf("%s: reset offset", what)));
    finish(leaf, count + 2000, what);
    env.cycles(12);

    // what the reset cut
    fuse_packets(leaf, 1'b1, rise, first - 1, old_ups);
    fuse_packets(leaf, 1'b0, rise, first - 1, old_downs);
    void'(env.sb.check(old_ups.size() <= 1, $sformatf("%s: %0d FUSE_REQ before the reset", what,
                                                      old_ups.size())));
    if (old_downs.size() > 0) phase = 4;
    else if (box_accesses(pulse, box, rise, first - 1) > 0) phase = cut_at(rise, first) ? 2 : 3;
    else if (old_ups.size() > 0) phase = 1;
    else phase = 0;
    phases[phase]++;

    // exactly one new access after the reset
    fuse_packets(leaf, 1'b1, last + 1, env.now(), ups);
    fuse_packets(leaf, 1'b0, last + 1, env.now(), downs);
    if (env.sb.compare(ups.size(), 1, $sformatf("%s: FUSE_REQ after the reset", what)))
      void'(env.sb.check(ups[0].flag == pulse && ups[0].fuse_address() == address,
                         $sformatf("%s: FUSE_REQ fields (%s)", what, ups[0].describe())));
    else foreach (ups[k]) env.sb.note(ups[k].describe());
    if (env.sb.compare(downs.size(), 1, $sformatf("%s: FUSE_RSP after the reset", what))) begin
      void'(env.sb.compare(downs[0].flag, 0, $sformatf("%s: refused flag", what)));
      void'(env.sb.compare(downs[0].data(), want_data, $sformatf("%s: FUSE_RSP data", what)));
      void'(env.sb.check(env.requesters[leaf].arrival > downs[0].last_cycle, $sformatf(
          "%s: wait low at cycle %0d after the new FUSE_RSP whole at cycle %0d", what,
          env.requesters[leaf].arrival, downs[0].last_cycle)));
    end
    void'(env.sb.compare(box_accesses(pulse, box, last + 1, env.now()), 1,
                         $sformatf("%s: box accesses after the reset", what)));
    void'(env.sb.compare(box_accesses_any(last + 1, env.now()), 1,
                         $sformatf("%s: all box accesses after the reset", what)));
    void'(env.sb.check(box_accesses(pulse, box, rise, last) <= 1,
                       $sformatf("%s: box accesses before the reset", what)));

    // requester
    void'(env.sb.check(env.requesters[leaf].answered, $sformatf("%s: answered", what)));
    void'(env.sb.compare(env.requesters[leaf].data, want_data, $sformatf("%s: data", what)));
    if (pulse)
      void'(env.sb.compare(fuse_box.fuse[box], 1, $sformatf("%s: bit programmed", what)));
    env.wait_quiet(what, 30);
  endtask

  task body();
    int to_request;
    int read_response;
    int program_response;
    int response;

    env.preload_box(50);
    start_links();
    calibrate(leaf, 1'b0, to_request, read_response);
    calibrate(leaf, 1'b1, to_request, program_response);

    // Offsets run from inside a reset that the request rises into to well
    // after the response is presented. The count outlasts the latest reset.
    for (int kind = 0; kind < 2; kind++) begin
      response = kind ? program_response : read_response;
      for (int offset = -3; offset <= response + 8; offset++)
        point(kind[0], offset, response + 40);
    end

    env.sb.note($sformatf("resets before the FUSE_REQ %0d, in transit up %0d, at the box %0d, in transit down %0d, while presented %0d",
                          phases[0], phases[1], phases[2], phases[3], phases[4]));
    foreach (phases[k])
      void'(env.sb.check(phases[k] > 0, $sformatf("phase %0d of the access met by a reset", k)));
    void'(env.sb.compare(framing_errors, 0, "link framing errors"));
    env.check_root("after the sweep");
    env.check_box_image("after the sweep");
  endtask
endclass

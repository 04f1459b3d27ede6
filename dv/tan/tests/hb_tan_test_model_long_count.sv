// =============================================================================
// hb_tan_test_model_long_count.sv : requester count longer than the answer
// =============================================================================

class hb_tan_test_model_long_count extends hb_tan_test_model_base;
  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  task one(int leaf, bit pulse, bit in_window, int count);
    int                address = in_window ? inside_address(leaf, pulse) : outside_address(leaf, pulse);
    int                box = box_address(leaf, pulse, address);
    bit [31:0]         want_data = in_window && !pulse ? env.model.word(box) : 32'h0;
    bit [31:0]         refused;
    bit [31:0]         pulses;
    bit [31:0]         reads;
    bit [31:0]         data;
    int                full_pulses = fuse_box.pulses;
    longint            rise;
    hb_tan_link_packet ups[$];
    hb_tan_link_packet downs[$];
    string             what = $sformatf("leaf %0d %s %0d %s the window, count %0d", leaf,
                                        pulse ? "program" : "read", address,
                                        in_window ? "inside" : "outside", count);

    read_root(TAN_REG_REFUSED, refused);
    read_root(TAN_REG_FUSE_PULSES, pulses);
    read_root(TAN_REG_FUSE_READS, reads);

    env.next_cycle();
    raise(leaf, pulse, address, count, rise);
    finish(leaf, count + 2000, what);

    // Wait is high again in the cycle after the drop, and no second request
    // may follow in the settle time.
    env.next_cycle();
    void'(env.sb.compare(env.vleaf[leaf].fuse_wait, 1, $sformatf("%s: wait after the drop", what)));
    env.cycles(80);

    // one request and one response on the leaf link
    fuse_packets(leaf, 1'b1, rise, env.now(), ups);
    fuse_packets(leaf, 1'b0, rise, env.now(), downs);
    if (env.sb.compare(ups.size(), 1, $sformatf("%s: FUSE_REQ packets", what)))
      void'(env.sb.check(ups[0].flag == pulse && ups[0].fuse_address() == address,
                         $sformatf("%s: FUSE_REQ fields (%s)", what, ups[0].describe())));
    else foreach (ups[k]) env.sb.note(ups[k].describe());
    if (env.sb.compare(downs.size(), 1, $sformatf("%s: FUSE_RSP packets", what))) begin
      void'(env.sb.compare(downs[0].flag, !in_window, $sformatf("%s: refused flag", what)));
      void'(env.sb.compare(downs[0].data(), want_data, $sformatf("%s: FUSE_RSP data", what)));
      void'(env.sb.check(env.requesters[leaf].arrival < rise + count, $sformatf(
          "%s: answer at cycle %0d comes before the count ends at cycle %0d", what,
          env.requesters[leaf].arrival, rise + count)));
    end

    // The requester saw wait low from the answer to the end of its count.
    void'(env.sb.check(env.requesters[leaf].answered, $sformatf("%s: answered", what)));
    void'(env.sb.compare(env.requesters[leaf].held, count, $sformatf("%s: cycles held", what)));
    void'(env.sb.compare(env.requesters[leaf].data, want_data, $sformatf("%s: data", what)));

    // box accesses and statistics
    void'(env.sb.compare(box_accesses_any(rise, env.now()), in_window ? 1 : 0,
                         $sformatf("%s: box accesses", what)));
    void'(env.sb.compare(box_accesses(pulse, box, rise, env.now()), in_window ? 1 : 0,
                         $sformatf("%s: box accesses at its address", what)));
    void'(env.sb.compare(fuse_box.pulses - full_pulses, in_window && pulse ? 1 : 0,
                         $sformatf("%s: full pulses", what)));
    env.wait_quiet(what, 20);
    read_root(TAN_REG_REFUSED, data);
    void'(env.sb.compare(data, refused + (in_window ? 0 : 1), $sformatf("%s: REFUSED", what)));
    read_root(TAN_REG_FUSE_PULSES, data);
    void'(env.sb.compare(data, pulses + (in_window && pulse ? 1 : 0),
                         $sformatf("%s: FUSE_PULSES", what)));
    read_root(TAN_REG_FUSE_READS, data);
    void'(env.sb.compare(data, reads + (in_window && !pulse ? 1 : 0),
                         $sformatf("%s: FUSE_READS", what)));
    if (!in_window) begin
      read_root(TAN_REG_REFUSED_ID, data);
      void'(env.sb.compare(data, leaf, $sformatf("%s: REFUSED_ID", what)));
    end
  endtask

  task body();
    int extra[] = '{1, 2, 9, 64, 300};

    env.preload_box(50);
    start_links();
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      int to_request;
      int read_response;
      int program_response;

      calibrate(leaf, 1'b0, to_request, read_response);
      calibrate(leaf, 1'b1, to_request, program_response);

      // Leaf 3's window covers its whole address range, so it is never refused.
      foreach (extra[k])
        for (int kind = 0; kind < 4; kind++) begin
          bit pulse = kind[0];
          bit in_window = !kind[1] || leaf == 3;
          int response = pulse ? program_response : read_response;
          one(leaf, pulse, in_window, response + 2 + extra[k]);
        end
    end

    void'(env.sb.compare(framing_errors, 0, "link framing errors"));
    env.check_root("after the counts");
    env.check_box_image("after the counts");
  endtask
endclass

// =============================================================================
// hb_test_wait_reload.sv : reload under waits against a reload without
// =============================================================================

class hb_test_wait_reload extends hb_test_wait_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int mask = 4'b0111;
    bit plain[16][];
    bit image[16][];
    int headers;
    int blocks;

    require_leaf();
    bring_up();

    // two committed blocks, programmed under waits
    repeat (2) begin
      insert_faults(mask);
      session(mask, 1'b1);
      check_programming(1'b1);
    end
    env.decode_fuses(image, headers, blocks);
    void'(env.sb.compare(blocks, 2, "committed blocks"));

    // Answers within the count leave the reload at its nominal length.
    reload_with(LATENCY_WITHIN, 1, image, "reload with answers within the count");
    void'(env.sb.compare(env.last_reload, env.nominal_reload(), "reload cycles without late answers"));
    chains(plain);

    reload_with(LATENCY_MIXED, 1, plain, "reload under random waits");
    void'(env.sb.check(fuse.latency.late > 0, "late answers in the reload under random waits"));
    reload_with(LATENCY_LATE, 1, plain, "reload with every answer late");
    void'(env.sb.check(env.last_reload >= env.nominal_reload(), "reload with late answers"));

    // Answers far slower than the stream stall the rotations.
    reload_with(LATENCY_FIXED, 200, plain, "reload with 200-cycle answers");
    void'(env.sb.check(env.last_reload > env.nominal_reload(), $sformatf(
                       "reload of %0d cycles with 200-cycle answers stalls past %0d",
                       env.last_reload, env.nominal_reload())));

    session(4'b1111, 1'b0);
    expect_states(mask, RES_PASS, "rerun after the reloads");
  endtask
endclass

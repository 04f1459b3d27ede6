// =============================================================================
// hb_unit_env.svh : unit test selection, seeding and verdict
// =============================================================================

class hb_unit_env;
  virtual hb_unit_if vif;
  hb_ref_cfg         cfg;
  string             build;

  function new(virtual hb_unit_if vif, hb_ref_cfg cfg, string build);
    this.vif   = vif;
    this.cfg   = cfg;
    this.build = build;
  endfunction

  task automatic run();
    string        test = "compare";
    string        spread = "uniform";
    string        order = "march";
    int           seed = 1;
    int           count = 1000;
    int           first = 0;
    string        tag;
    hb_unit_bench bench;
    bit           pass;
    longint       start_cycle;

    void'($value$plusargs("TEST=%s", test));
    void'($value$plusargs("DIST=%s", spread));
    void'($value$plusargs("ORDER=%s", order));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("PATTERNS=%d", count));
    void'($value$plusargs("FIRST=%d", first));
    process::self().srandom(seed);

    tag = test == "rate" ? $sformatf("%s/rate/%s/%s seed=%0d", build, spread, order, seed) :
        $sformatf("%s/%s seed=%0d", build, test, seed);
    bench = new(vif, tag, cfg.Sr, cfg.Sc, cfg.R, cfg.C);
    bench.rerun = test == "rate" ? $sformatf(
        "+TEST=rate +DIST=%s +ORDER=%s +SEED=%0d", spread, order, seed) :
        $sformatf("+TEST=%s +SEED=%0d", test, seed);
    bench.reset();
    start_cycle = vif.cycle;

    case (test)
      "compare": begin
        hb_unit_compare compare = new(bench, cfg);
        compare.run(seed, first, count);
        compare.summary(tag, count);
        pass = bench.failures == 0 && compare.mismatches == 0;
      end
      "rate": begin
        hb_unit_rate measure;
        if (spread != "uniform" && spread != "clustered") begin
          $display("FAIL %s: unknown distribution", tag);
          return;
        end
        if (order != "march" && order != "pass") begin
          $display("FAIL %s: unknown read order", tag);
          return;
        end
        measure = new(bench, cfg, spread == "clustered", order == "march");
        measure.run(seed, first, count);
        measure.summary(tag);
        pass = bench.failures == 0 && measure.mismatches == 0 && measure.unsound == 0 &&
            measure.total == count && measure.rate(measure.total_repaired, measure.total) >= 0.95;
      end
      "shared": begin
        hb_unit_shared shared = new(bench, cfg);
        shared.run();
        pass = bench.failures == 0 && shared.failures == 0 && shared.cases == HB_REF_SHARES;
      end
      default: begin
        $display("FAIL %s: unknown test", tag);
        return;
      end
    endcase

    $display(
        "%s: %0d words and %0d collector states compared, %0d word stall cycles, %0d resets, %0d cycles",
        tag, bench.words_checked, bench.states_checked, bench.stall_cycles, bench.resets,
        vif.cycle - start_cycle);
    $display(
        "%s: %0d analyses timed, latency from the last word to ra_done max %0d (%0d without a solution), budget %0d",
        tag, bench.latency_checked, bench.max_latency, bench.max_latency_infeasible,
        bench.latency_budget);
    if (bench.failures > 0) $display("%s: %0d checks failed", tag, bench.failures);
    $display("%s %s", pass ? "PASS" : "FAIL", tag);
  endtask
endclass

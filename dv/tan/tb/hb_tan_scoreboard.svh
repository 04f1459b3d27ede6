// =============================================================================
// hb_tan_scoreboard.svh : check counting, measurements and the verdict
// =============================================================================

class hb_tan_scoreboard;
  string test;
  string bench;
  int    seed;
  int    checks;
  int    failures;
  int    max_messages = 40;

  function new(string test, string bench, int seed);
    this.test  = test;
    this.bench = bench;
    this.seed  = seed;
  endfunction

  function void note(string text);
    $display("[%s/%s seed=%0d] %s", bench, test, seed, text);
  endfunction

  function bit check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= max_messages) $display("[%s/%s seed=%0d] ERROR %s", bench, test, seed, what);
    end
    return ok;
  endfunction

  function bit compare(longint got, longint expected, string what);
    return check(got == expected, $sformatf("%s: got 0x%0h, expected 0x%0h", what, got, expected));
  endfunction

  // A figure for the integrator, on a line of its own
  function void measure(string name, longint value);
    $display("MEASURE %s %0d", name, value);
  endfunction

  // A test that checked nothing fails.
  function bit passed();
    return checks > 0 && failures == 0;
  endfunction

  function void report();
    $display("%s %s/%s seed=%0d checks=%0d failures=%0d", passed() ? "PASS" : "FAIL", bench, test,
             seed, checks, failures);
  endfunction
endclass

// =============================================================================
// hb_scr_scoreboard.svh : checks, expected log entries and verdict
// =============================================================================

class hb_scr_scoreboard;
  int          errors;
  int          checks;
  int          shown_limit = 20;
  string       first_error;

  // log entries
  bit [31:0]   expected[$];
  bit [31:0]   allowed [$];
  bit [31:0]   observed[$];

  function bit check(bit condition, string text);
    checks++;
    if (!condition) begin
      if (errors == 0) first_error = text;
      if (errors < shown_limit) $display("%0t ERROR %s", $time, text);
      errors++;
    end
    return condition;
  endfunction

  function void error(string text);
    void'(check(1'b0, text));
  endfunction

  function void expect_log(scr_log_t entry);
    expected.push_back(scr_log_pack(entry));
  endfunction

  function void allow_log(scr_log_t entry);
    allowed.push_back(scr_log_pack(entry));
  endfunction

  // Every expected entry must appear exactly once, in any order. An entry
  // that is neither expected nor allowed is an error.
  function void compare_logs();
    bit [31:0] waiting[$] = expected;
    foreach (observed[k]) begin
      int found[$] = waiting.find_first_index(x) with (x == observed[k]);
      if (found.size() > 0) begin
        waiting.delete(found[0]);
        checks++;
        continue;
      end
      found = allowed.find_first_index(x) with (x == observed[k]);
      if (found.size() > 0) begin
        checks++;
        continue;
      end
      error($sformatf("unexpected log entry %h (%s)", observed[k], scr_log_text(observed[k])));
    end
    foreach (waiting[k])
      error($sformatf("missing log entry %h (%s)", waiting[k], scr_log_text(waiting[k])));
  endfunction

  function bit has_log(int kind);
    foreach (observed[k]) if (observed[k][31:28] == kind) return 1;
    return 0;
  endfunction
endclass

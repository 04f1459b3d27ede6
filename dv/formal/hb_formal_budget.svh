// =============================================================================
// hb_formal_budget.svh : analysis latency split of the formal build
// =============================================================================

// formal build
localparam int F_SPARE_ROWS = 2;
localparam int F_SPARE_COLS = 2;
localparam int F_MEMORIES = 2;
localparam int F_ROW_BITS = 3;
localparam int F_COL_BITS = 3;
localparam int F_WORD_BITS = 4;
localparam int F_SLOTS = F_SPARE_ROWS + F_SPARE_COLS;
localparam int F_SLOT_BITS = $clog2(F_SLOTS);

function automatic int f_choose(input int n, input int k);
  int result = 1;
  for (int i = 1; i <= k; i++) result = result * (n - k + i) / i;
  return result;
endfunction

// Each unit proof bounds one span of the analysis latency. The spans meet
// end to end, so their sum bounds the latency from the last array operation
// to ra_done.
localparam int BUDGET_TOTAL = f_choose(F_SLOTS, F_SPARE_ROWS) + 32;
localparam int SPAN_BIST = 1;  // last transfer to bist_done
localparam int SPAN_CMP = 8;  // last transfer to the last fault word taken
localparam int SPAN_FC = 1;  // last fault word taken to fc_collect_done
localparam int SPAN_CSR = 1;  // both done pulses seen to ra_start
localparam int SPAN_RA = f_choose(F_SLOTS, F_SPARE_ROWS) + 3 + F_SLOTS + 1;  // ra_start to ra_done
localparam int SPAN_SUM = ((SPAN_CMP + SPAN_FC > SPAN_BIST) ? SPAN_CMP + SPAN_FC : SPAN_BIST) +
    SPAN_CSR + SPAN_RA;

if (SPAN_SUM > BUDGET_TOTAL) begin : g_budget_over
  $error("latency spans add up to %0d cycles, over the budget of %0d", SPAN_SUM, BUDGET_TOTAL);
end

// =============================================================================
// hb_tan_range_check.v : elaboration check of one hub's port ranges
// =============================================================================

module hb_tan_range_check #(
    parameter integer               PORTS       = 2,
    parameter         [PORTS*8-1:0] PORT_LOW    = 16'h0100,
    parameter         [PORTS*8-1:0] PORT_HIGH   = 16'h0100,
    parameter integer               PARENT_LOW  = 0,
    parameter integer               PARENT_HIGH = 1
);

  // ---------------------------------------------------------------- rules
  // The ranges tile the parent range when each lies inside it, no two
  // overlap, and their sizes add up to the parent's size.
  function integer tiling_errors;
    input integer ports;
    integer p;
    integer q;
    integer low;
    integer high;
    integer covered;
    begin
      tiling_errors = 0;
      covered = 0;
      for (p = 0; p < ports; p = p + 1) begin
        low  = {24'd0, PORT_LOW[p*8+:8]};
        high = {24'd0, PORT_HIGH[p*8+:8]};
        if ((low > high) || (low < PARENT_LOW) || (high > PARENT_HIGH)) begin
          tiling_errors = tiling_errors + 1;
        end else begin
          covered = covered + high - low + 1;
        end
        for (q = p + 1; q < ports; q = q + 1) begin
          if ((PORT_LOW[p*8+:8] <= PORT_HIGH[q*8+:8]) && (PORT_LOW[q*8+:8] <= PORT_HIGH[p*8+:8])) begin
            tiling_errors = tiling_errors + 1;
          end
        end
      end
      if (covered != PARENT_HIGH - PARENT_LOW + 1) begin
        tiling_errors = tiling_errors + 1;
      end
    end
  endfunction

  localparam integer ERRORS = tiling_errors(PORTS);

  // ---------------------------------------------------------------- failure
  generate
    if (ERRORS != 0) begin : g_gap
      hb_tan_hub_ranges_do_not_tile u_ranges_do_not_tile ();
    end
  endgenerate

endmodule

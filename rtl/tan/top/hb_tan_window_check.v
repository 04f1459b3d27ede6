// =============================================================================
// hb_tan_window_check.v : elaboration check of the fuse window table
// =============================================================================

module hb_tan_window_check #(
    parameter integer                 LEAVES        = 4,
    parameter integer                 FUSE_BOX_BITS = 8192,
    parameter integer                 MIN_BITS      = 1024,
    parameter         [LEAVES*32-1:0] WIN_BASE      = {32'd3072, 32'd2048, 32'd1024, 32'd0},
    parameter         [LEAVES*32-1:0] WIN_SIZE      = {32'd1024, 32'd1024, 32'd1024, 32'd1024}
);

  localparam integer WORD_BITS = 32;

  // ---------------------------------------------------------------- rules
  function integer short_windows;
    input integer leaves;
    integer i;
    begin
      short_windows = 0;
      for (i = 0; i < leaves; i = i + 1) begin
        if (WIN_SIZE[i*32+:32] < MIN_BITS) begin
          short_windows = short_windows + 1;
        end
      end
    end
  endfunction

  function integer outside_windows;
    input integer leaves;
    integer i;
    begin
      outside_windows = 0;
      for (i = 0; i < leaves; i = i + 1) begin
        if ((WIN_SIZE[i*32+:32] == 0) || (WIN_BASE[i*32+:32] % WORD_BITS != 0) ||
            (WIN_SIZE[i*32+:32] % WORD_BITS != 0) ||
            (WIN_BASE[i*32+:32] + WIN_SIZE[i*32+:32] > FUSE_BOX_BITS)) begin
          outside_windows = outside_windows + 1;
        end
      end
    end
  endfunction

  function integer overlapping_windows;
    input integer leaves;
    integer i;
    integer j;
    begin
      overlapping_windows = 0;
      for (i = 0; i < leaves; i = i + 1) begin
        for (j = i + 1; j < leaves; j = j + 1) begin
          if ((WIN_BASE[i*32+:32] < WIN_BASE[j*32+:32] + WIN_SIZE[j*32+:32]) &&
              (WIN_BASE[j*32+:32] < WIN_BASE[i*32+:32] + WIN_SIZE[i*32+:32])) begin
            overlapping_windows = overlapping_windows + 1;
          end
        end
      end
    end
  endfunction

  localparam integer SHORT = short_windows(LEAVES);
  localparam integer OUTSIDE = outside_windows(LEAVES);
  localparam integer OVERLAPPING = overlapping_windows(LEAVES);

  // ---------------------------------------------------------------- failures
  // A broken rule instantiates a module that does not exist, so every
  // elaborating tool stops with that module's name in its message.
  generate
    if (SHORT != 0) begin : g_short
      hb_tan_window_too_small u_window_too_small ();
    end
    if (OUTSIDE != 0) begin : g_outside
      hb_tan_window_outside_box u_window_outside_box ();
    end
    if (OVERLAPPING != 0) begin : g_overlapping
      hb_tan_windows_overlap u_windows_overlap ();
    end
  endgenerate

endmodule

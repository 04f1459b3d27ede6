// =============================================================================
// hb_csr_checker.sv : APB, handshake and result storage assertions
// =============================================================================

module hb_csr_checker #(
    parameter int MEMORIES = 16
) (
    input logic clk,
    input logic rst_n,

    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,

    input logic bist_start,
    input logic bist_abort,
    input logic bist_done,
    input logic cmp_log_clear,
    input logic cmp_flush,
    input logic fc_seed_start,
    input logic fc_seed_done,
    input logic ra_start,
    input logic ra_abort,
    input logic ra_done,
    input logic rep_start,
    input logic rep_done,
    input logic fuse_prog_start,
    input logic fuse_abort,
    input logic fuse_prog_done,
    input logic fuse_ready,

    // result storage and session counters inside hb_csr
    input logic                   cmp_fail_word,
    input logic [            3:0] rep_rows_used,
    input logic [            3:0] rep_cols_used,
    input logic                   busy,
    input logic                   test_only,
    input logic                   session_start,
    input logic [           23:0] fails,
    input logic [MEMORIES*14-1:0] results
);

  localparam int CODE_BITS = 4;
  localparam int ENTRY_BITS = 14;
  localparam logic [23:0] FAILS_FULL = 24'hFF_FFFF;

  // ------------------------------------------------------------ unit activity
  logic bist_busy;
  logic seed_busy;
  logic ra_busy;
  logic rep_busy;
  logic fuse_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bist_busy <= 1'b0;
      seed_busy <= 1'b0;
      ra_busy   <= 1'b0;
      rep_busy  <= 1'b0;
      fuse_busy <= 1'b0;
    end else begin
      if (bist_start) bist_busy <= 1'b1;
      else if (bist_done) bist_busy <= 1'b0;
      if (fc_seed_start) seed_busy <= 1'b1;
      else if (fc_seed_done) seed_busy <= 1'b0;
      if (ra_start) ra_busy <= 1'b1;
      else if (ra_done) ra_busy <= 1'b0;
      if (rep_start) rep_busy <= 1'b1;
      else if (rep_done) rep_busy <= 1'b0;
      if (fuse_prog_start) fuse_busy <= 1'b1;
      else if (fuse_prog_done) fuse_busy <= 1'b0;
    end
  end

  wire any_start = bist_start | fc_seed_start | ra_start | rep_start | fuse_prog_start;
  wire any_busy = bist_busy | seed_busy | ra_busy | rep_busy | fuse_busy;
  wire access = s_apb_psel & s_apb_penable & s_apb_pready;
  wire [5:0] block = s_apb_paddr[11:6];
  wire [4:0] index = {1'b0, s_apb_paddr[5:2]};
  wire unmapped = ((block == 6'h00) && (s_apb_paddr[5:2] > 4'hA)) ||
      ((block == 6'h01) && (index >= MEMORIES)) || (block == 6'h02) || (block == 6'h03) ||
      (block > 6'h04);
  wire read_ok = access && !s_apb_pwrite && !s_apb_pslverr;
  wire [2:0] state_field = s_apb_prdata[2:0];
  wire [2:0] reason_field = s_apb_prdata[6:4];

  // ------------------------------------------------------------ APB
  // Ready is low in every reset cycle and in the first cycle after reset,
  // and high from the second, so every access outside reset has no wait.
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  a_pready_low :
  assert property (@(posedge clk) !rst_n |=> !s_apb_pready);

  a_pready_high :
  assert property (@(posedge clk) rst_n |=> s_apb_pready || !rst_n);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_penable |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ));

  a_strobe_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && s_apb_pwrite && (s_apb_pstrb != 4'hF) |-> s_apb_pslverr);

  a_refused_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !s_apb_pwrite && s_apb_pslverr |-> s_apb_prdata == 32'd0);

  a_unmapped_error :
  assert property (@(posedge clk) disable iff (!rst_n) access && unmapped |-> s_apb_pslverr);

  // ------------------------------------------------------------ register view
  // RESULT is decoded from a packed code, so every read must look like a
  // documented combination.
  a_result_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_ok && (block == 6'h01) |-> (s_apb_prdata & ~32'h000F_7777) == 32'd0);

  a_result_state_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_ok && (block == 6'h01) |-> state_field <= 3'd5);

  a_result_reason_unrepairable :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_ok && (block == 6'h01) && (state_field == 3'd3) |->
      (reason_field >= 3'd1) && (reason_field <= 3'd5));

  a_result_reason_only_unrepairable :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_ok && (block == 6'h01) && (state_field != 3'd3) |-> reason_field == 3'd0);

  a_result_not_run_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_ok && (block == 6'h01) && (state_field == 3'd0) |-> s_apb_prdata == 32'd0);

  a_fails_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_ok && (block == 6'h00) && (s_apb_paddr[5:2] == 4'hA) |->
      s_apb_prdata[31:24] == 8'd0);

  // ------------------------------------------------------------ result storage
  // Counts are stored in three bits, which holds up to five entries a kind.
  a_rows_fit :
  assert property (@(posedge clk) disable iff (!rst_n) rep_done |-> !rep_rows_used[3]);

  a_cols_fit :
  assert property (@(posedge clk) disable iff (!rst_n) rep_done |-> !rep_cols_used[3]);

  for (genvar m = 0; m < MEMORIES; m++) begin : g_code
    wire [CODE_BITS-1:0] code = results[m*ENTRY_BITS+:CODE_BITS];

    a_code_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        code inside {4'd0, 4'd1, 4'd2, 4'd4, 4'd5, [4'd9 : 4'd13]});

    a_code_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) session_start |=> code == 4'd0);
  end

  // ------------------------------------------------------------ FAILS
  a_fails_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) session_start |=> fails == 24'd0);

  wire        fail_counted = busy && test_only && cmp_fail_word && (fails != FAILS_FULL);
  wire [23:0] fails_next = fails + 24'(fail_counted);

  a_fails_step :
  assert property (@(posedge clk) disable iff (!rst_n) !session_start |=> fails == $past(
      fails_next
  ));

  // ------------------------------------------------------------ unit handshakes
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) any_start |=> !any_start);

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {bist_start, fc_seed_start, ra_start, rep_start, fuse_prog_start}
  ));

  a_start_after_reload :
  assert property (@(posedge clk) disable iff (!rst_n) any_start |-> fuse_ready);

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) any_start |-> !any_busy);

  a_log_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_log_clear |-> !any_busy);

  a_flush_not_during_spare_log :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_flush |-> !cmp_log_clear);

  a_bist_abort_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bist_abort |-> bist_busy);

  a_ra_abort_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ra_abort |-> ra_busy);

  a_fuse_abort_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_abort |-> fuse_busy);

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      bist_abort || ra_abort || fuse_abort |=> !bist_abort && !ra_abort && !fuse_abort);

  a_bist_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bist_done |-> bist_busy);

  a_seed_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fc_seed_done |-> seed_busy);

  a_ra_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ra_done |-> ra_busy);

  a_rep_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rep_done |-> rep_busy);

  a_fuse_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_prog_done |-> fuse_busy);

endmodule

bind hb_csr hb_csr_checker #(
    .MEMORIES(MEMORIES)
) u_hb_csr_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_apb_psel     (s_apb_psel),
    .s_apb_penable  (s_apb_penable),
    .s_apb_pwrite   (s_apb_pwrite),
    .s_apb_paddr    (s_apb_paddr),
    .s_apb_pwdata   (s_apb_pwdata),
    .s_apb_pstrb    (s_apb_pstrb),
    .s_apb_prdata   (s_apb_prdata),
    .s_apb_pready   (s_apb_pready),
    .s_apb_pslverr  (s_apb_pslverr),
    .bist_start     (bist_start),
    .bist_abort     (bist_abort),
    .bist_done      (bist_done),
    .cmp_log_clear  (cmp_log_clear),
    .cmp_flush      (cmp_flush),
    .fc_seed_start  (fc_seed_start),
    .fc_seed_done   (fc_seed_done),
    .ra_start       (ra_start),
    .ra_abort       (ra_abort),
    .ra_done        (ra_done),
    .rep_start      (rep_start),
    .rep_done       (rep_done),
    .fuse_prog_start(fuse_prog_start),
    .fuse_abort     (fuse_abort),
    .fuse_prog_done (fuse_prog_done),
    .fuse_ready     (fuse_ready),
    .cmp_fail_word  (cmp_fail_word),
    .rep_rows_used  (rep_rows_used),
    .rep_cols_used  (rep_cols_used),
    .busy           (busy),
    .test_only      (test_only),
    .session_start  (session_start),
    .fails          (fails),
    .results        (results)
);

// =============================================================================
// hb_cmp_checker.sv : assertions on the compare stage ports
// =============================================================================

module hb_cmp_checker #(
    parameter int                    SPARE_ROWS     = 5,
    parameter int                    SPARE_COLS     = 5,
    parameter int                    MEMORIES       = 16,
    parameter int                    MEM_BITS       = 4,
    parameter int                    ROW_BITS       = 10,
    parameter int                    COL_BITS       = 10,
    parameter int                    SKID_DEPTH     = 5,
    parameter int                    ENTRY_BITS     = 76,
    parameter int                    WORD_BITS      = 128,
    parameter int                    KEEP           = 5,
    parameter int                    INDEX_BITS     = 4,
    parameter logic [MEMORIES*8-1:0] MEM_WIDTH      = '0,
    parameter logic [MEMORIES*4-1:0] MEM_SPARE_COLS = '0
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s_op_valid,
    input logic                            s_op_stall,
    input logic                            s_op_write,
    input logic                            s_op_spare_row,
    input logic                            s_op_spare_col,
    input logic [                     1:0] s_op_phase,
    input logic [            MEM_BITS-1:0] s_op_memory,
    input logic                            s_op_last,
    input logic [            MEMORIES-1:0] m_mem_ce,
    input logic                            m_fw_valid,
    input logic                            m_fw_ready,
    input logic [            ROW_BITS-1:0] m_fw_row,
    input logic [$clog2(SPARE_COLS+2)-1:0] m_fw_count,
    input logic [ SPARE_COLS*COL_BITS-1:0] m_fw_cols,
    input logic                            m_fw_last,
    input logic                            cmp_test_only,
    input logic                            cmp_flush,
    input logic                            cmp_idle,
    input logic                            cmp_stall_cycle,
    input logic [$clog2(SKID_DEPTH+1)-1:0] skid_count,
    input logic [$clog2(SKID_DEPTH+1)-1:0] skid_reserved,
    input logic                            skid_push,
    input logic [          ENTRY_BITS-1:0] skid_in,
    input logic                            skid_valid,
    input logic                            skid_ready,
    input logic [          ENTRY_BITS-1:0] skid_out,
    input logic [          SKID_DEPTH-1:0] skid_enable,
    input logic [          SKID_DEPTH-1:0] skid_hold,
    input logic [          SPARE_ROWS-1:0] log_row_fail,
    input logic [          SPARE_ROWS-1:0] log_row_open,
    input logic [          SPARE_COLS-1:0] log_col_fail,
    input logic [          SPARE_COLS-1:0] log_col_open,
    input logic                            read_valid,
    input logic [           WORD_BITS-1:0] read_data,
    input logic                            read_read,
    input logic                            read_spare_col,
    input logic [            MEMORIES-1:0] read_select,
    input logic                            read_expect_even,
    input logic                            read_expect_odd,
    input logic                            word_fail,
    input logic [          SPARE_COLS-1:0] spare_fail,
    input logic [              KEEP*8-1:0] pack_bytes,
    input logic [     KEEP*INDEX_BITS-1:0] pack_groups,
    input logic                            pack_over
);

  localparam logic [1:0] PHASE_ARRAY = 2'd2;
  localparam int CLAIM_STAGES = 4;

  // ------------------------------------------------------------- claim model
  // Claims made at transfer, followed through the port, two macro and read
  // stages. Together with the buffer they are the words that may still need
  // a slot.
  logic                    transfer;
  logic                    claim;
  logic [CLAIM_STAGES-1:0] claims;
  int                      claims_upstream;

  assign transfer = s_op_valid && !s_op_stall && !cmp_flush;
  assign claim = (s_op_phase == PHASE_ARRAY) ? (!cmp_test_only && (!s_op_write || s_op_last))
                                             : (!s_op_write && s_op_spare_row && !s_op_spare_col);

  always_ff @(posedge clk) begin
    if (!rst_n || cmp_flush) begin
      claims <= '0;
    end else begin
      claims <= {claims[CLAIM_STAGES-2:0], transfer && claim};
    end
  end

  assign claims_upstream = $countones(claims);

  // ------------------------------------------------------------- skid buffer
  skid_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(skid_count) <= SKID_DEPTH);

  skid_claims_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(skid_reserved) == claims_upstream + int'(skid_count));

  // ------------------------------------------------------------- skid order
  // Reference queue of the stored words. A word pushed while the buffer is
  // empty and extraction is ready passes through in the same cycle.
  logic [ENTRY_BITS-1:0] stored       [$];
  logic [ENTRY_BITS-1:0] stored_head;
  int                    stored_count;
  logic                  pass_through;
  logic                  taken;

  assign pass_through = skid_push && skid_ready && stored.size() == 0;
  assign taken = skid_valid && skid_ready;
  assign stored_count = stored.size();
  assign stored_head = (stored.size() != 0) ? stored[0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || cmp_flush) begin
      stored.delete();
    end else begin
      if (taken && stored.size() != 0) begin
        void'(stored.pop_front());
      end
      if (skid_push && !pass_through) begin
        stored.push_back(skid_in);
      end
    end
  end

  // Each entry is written through an enable and a hold kept in two flops,
  // which must stay complementary.
  skid_hold_complement :
  assert property (@(posedge clk) disable iff (!rst_n) skid_hold == ~skid_enable);

  skid_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) skid_push |-> int'(skid_count) < SKID_DEPTH);

  skid_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) (taken && skid_count == 0) |-> skid_push);

  skid_count_kept :
  assert property (@(posedge clk) disable iff (!rst_n) int'(skid_count) == stored_count);

  skid_order_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (skid_valid && stored_count != 0) |-> skid_out == stored_head);

  skid_passes_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      (skid_valid && stored_count == 0) |-> (skid_push && skid_out == skid_in));

  stall_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_op_stall |-> (claims_upstream + int'(skid_count) >= SKID_DEPTH));

  no_stall_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (claims_upstream + int'(skid_count) < SKID_DEPTH) |-> !s_op_stall);

  // A reset clears the flag, so a stall seen in the last reset cycle is not
  // counted. After a one-cycle reset the held operation is still offered then.
  stall_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_stall_cycle == $past(
      rst_n && s_op_valid && s_op_stall
  ));

  // ------------------------------------------------------------- phase tags
  // The buffer keeps no memory or phase, so a transfer for another memory,
  // or between the spare and array phases, must find the unit idle.
  logic [MEM_BITS-1:0] last_memory;
  logic                last_array;
  logic                seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else if (transfer) begin
      seen        <= 1'b1;
      last_memory <= s_op_memory;
      last_array  <= (s_op_phase == PHASE_ARRAY);
    end
  end

  phase_change_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (transfer && seen && (s_op_memory != last_memory ||
      (s_op_phase == PHASE_ARRAY) != last_array)) |-> cmp_idle);

  // ------------------------------------------------------------- packing
  // The difference is rebuilt from the read register, and the kept bytes
  // must be its first KEEP failing bytes in ascending order.
  localparam int BYTES = (WORD_BITS + 7) / 8;

  logic [        BYTES*8-1:0] model_diff;
  logic [         KEEP*8-1:0] model_bytes;
  logic [KEEP*INDEX_BITS-1:0] model_groups;
  logic                       model_over;
  int                         failing_bytes;

  always_comb begin
    model_diff = '0;
    for (int i = 0; i < WORD_BITS; i++) begin
      int limit = 0;
      for (int m = 0; m < MEMORIES; m++) begin
        if (read_select[m]) begin
          limit = read_spare_col ? int'(MEM_SPARE_COLS[4*m+:4]) : int'(MEM_WIDTH[8*m+:8]);
        end
      end
      model_diff[i] = read_read && i < limit &&
          (read_data[i] != ((i % 2 == 1) ? read_expect_odd : read_expect_even));
    end
    model_bytes   = '0;
    model_groups  = '0;
    failing_bytes = 0;
    for (int g = 0; g < BYTES; g++) begin
      if (model_diff[g*8+:8] != 8'd0) begin
        if (failing_bytes < KEEP) begin
          model_bytes[failing_bytes*8+:8] = model_diff[g*8+:8];
          model_groups[failing_bytes*INDEX_BITS+:INDEX_BITS] = INDEX_BITS'(g);
        end
        failing_bytes++;
      end
    end
    model_over = failing_bytes > KEEP;
  end

  read_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> $onehot(read_select));

  pack_matches_difference :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> (pack_bytes == model_bytes && pack_groups == model_groups &&
      pack_over == model_over && word_fail == (failing_bytes != 0) &&
      spare_fail == model_diff[SPARE_COLS-1:0]));

  // ------------------------------------------------------------- spare log
  // A line follows its input while its open bit is set, which must be the
  // inverse of its fail bit.
  log_row_open_complement :
  assert property (@(posedge clk) disable iff (!rst_n) log_row_open == ~log_row_fail);

  log_col_open_complement :
  assert property (@(posedge clk) disable iff (!rst_n) log_col_open == ~log_col_fail);

  // ------------------------------------------------------------- macro port
  one_memory_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_mem_ce));

  // ------------------------------------------------------------- fault words
  fw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_fw_valid && !m_fw_ready && !cmp_flush) |=>
      (m_fw_valid && $stable(
      m_fw_row
  ) && $stable(
      m_fw_count
  ) && $stable(
      m_fw_cols
  ) && $stable(
      m_fw_last
  )));

  fw_count_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fw_valid |-> (int'(m_fw_count) <= SPARE_COLS + 1));

  fw_marker_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_fw_valid && m_fw_count == 0) |-> m_fw_last);

  fw_not_in_test_only :
  assert property (@(posedge clk) disable iff (!rst_n) m_fw_valid |-> !cmp_test_only);

  fw_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_idle |-> !m_fw_valid);

  for (genvar k = 0; k < SPARE_COLS; k++) begin : g_column
    if (k + 1 < SPARE_COLS) begin : g_order
      fw_columns_ascending :
      assert property (@(posedge clk) disable iff (!rst_n)
          (m_fw_valid && int'(m_fw_count) <= SPARE_COLS && int'(m_fw_count) > k + 1) |->
          (m_fw_cols[k*COL_BITS+:COL_BITS] < m_fw_cols[(k+1)*COL_BITS+:COL_BITS]));
    end

    fw_unused_column_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        (m_fw_valid && (int'(m_fw_count) <= k || int'(m_fw_count) > SPARE_COLS)) |->
        (m_fw_cols[k*COL_BITS+:COL_BITS] == '0));
  end

endmodule

bind hb_cmp hb_cmp_checker #(
    .SPARE_ROWS    (SPARE_ROWS),
    .SPARE_COLS    (SPARE_COLS),
    .MEMORIES      (MEMORIES),
    .MEM_BITS      (MEM_BITS),
    .ROW_BITS      (ROW_BITS),
    .COL_BITS      (COL_BITS),
    .SKID_DEPTH    (SKID_DEPTH),
    .ENTRY_BITS    (ENTRY_BITS),
    .WORD_BITS     (WORD_BITS),
    .KEEP          (KEEP),
    .INDEX_BITS    (INDEX_BITS),
    .MEM_WIDTH     (MEM_WIDTH),
    .MEM_SPARE_COLS(MEM_SPARE_COLS)
) u_hb_cmp_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_op_valid      (s_op_valid),
    .s_op_stall      (s_op_stall),
    .s_op_write      (s_op_write),
    .s_op_spare_row  (s_op_spare_row),
    .s_op_spare_col  (s_op_spare_col),
    .s_op_phase      (s_op_phase),
    .s_op_memory     (s_op_memory),
    .s_op_last       (s_op_last),
    .m_mem_ce        (m_mem_ce),
    .m_fw_valid      (m_fw_valid),
    .m_fw_ready      (m_fw_ready),
    .m_fw_row        (m_fw_row),
    .m_fw_count      (m_fw_count),
    .m_fw_cols       (m_fw_cols),
    .m_fw_last       (m_fw_last),
    .cmp_test_only   (cmp_test_only),
    .cmp_flush       (cmp_flush),
    .cmp_idle        (cmp_idle),
    .cmp_stall_cycle (cmp_stall_cycle),
    .skid_count      (skid_count),
    .skid_reserved   (skid_reserved),
    .skid_push       (word_push),
    .skid_in         (entry_in),
    .skid_valid      (entry_valid),
    .skid_ready      (entry_ready),
    .skid_out        (entry_out),
    .skid_enable     (u_skid.write_enable_reg),
    .skid_hold       (u_skid.write_hold_reg),
    .log_row_fail    (log_row_fail),
    .log_row_open    (u_log.row_open_reg),
    .log_col_fail    (log_col_fail),
    .log_col_open    (u_log.col_open_reg),
    .read_valid      (read_valid),
    .read_data       (read_data),
    .read_read       (read_read),
    .read_spare_col  (read_spare_col),
    .read_select     (read_select),
    .read_expect_even(read_expect_even),
    .read_expect_odd (read_expect_odd),
    .word_fail       (word_fail),
    .spare_fail      (spare_fail),
    .pack_bytes      (pack_bytes),
    .pack_groups     (pack_groups),
    .pack_over       (pack_over)
);

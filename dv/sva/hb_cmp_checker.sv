// =============================================================================
// hb_cmp_checker.sv : assertions on the compare stage ports
// =============================================================================

module hb_cmp_checker #(
    parameter int SPARE_COLS = 5,
    parameter int MEMORIES   = 16,
    parameter int MEM_BITS   = 4,
    parameter int ROW_BITS   = 10,
    parameter int COL_BITS   = 10,
    parameter int SKID_DEPTH = 5,
    parameter int ENTRY_BITS = 76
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
    input logic [          ENTRY_BITS-1:0] skid_out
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
  logic [ENTRY_BITS-1:0] stored         [$];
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

  skid_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) skid_push |-> int'(skid_count) < SKID_DEPTH);

  skid_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (taken && skid_count == 0) |-> skid_push);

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

  stall_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_stall_cycle == $past(
      s_op_valid && s_op_stall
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
    .SPARE_COLS(SPARE_COLS),
    .MEMORIES  (MEMORIES),
    .MEM_BITS  (MEM_BITS),
    .ROW_BITS  (ROW_BITS),
    .COL_BITS  (COL_BITS),
    .SKID_DEPTH(SKID_DEPTH),
    .ENTRY_BITS(ENTRY_BITS)
) u_hb_cmp_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_op_valid     (s_op_valid),
    .s_op_stall     (s_op_stall),
    .s_op_write     (s_op_write),
    .s_op_spare_row (s_op_spare_row),
    .s_op_spare_col (s_op_spare_col),
    .s_op_phase     (s_op_phase),
    .s_op_memory    (s_op_memory),
    .s_op_last      (s_op_last),
    .m_mem_ce       (m_mem_ce),
    .m_fw_valid     (m_fw_valid),
    .m_fw_ready     (m_fw_ready),
    .m_fw_row       (m_fw_row),
    .m_fw_count     (m_fw_count),
    .m_fw_cols      (m_fw_cols),
    .m_fw_last      (m_fw_last),
    .cmp_test_only  (cmp_test_only),
    .cmp_flush      (cmp_flush),
    .cmp_idle       (cmp_idle),
    .cmp_stall_cycle(cmp_stall_cycle),
    .skid_count     (skid_count),
    .skid_reserved  (skid_reserved),
    .skid_push      (word_push),
    .skid_in        (entry_in),
    .skid_valid     (entry_valid),
    .skid_ready     (entry_ready),
    .skid_out       (entry_out)
);

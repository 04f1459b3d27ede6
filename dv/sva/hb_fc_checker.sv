// =============================================================================
// hb_fc_checker.sv : fault collector assertions
// =============================================================================

module hb_fc_checker #(
    parameter int SPARE_ROWS = 5,
    parameter int SPARE_COLS = 5,
    parameter int ROW_BITS   = 10,
    parameter int COL_BITS   = 10,
    parameter int SLOTS      = SPARE_ROWS + SPARE_COLS,
    parameter int SLOT_BITS  = $clog2(SLOTS),
    parameter int COUNT_BITS = $clog2(SPARE_COLS + 2)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           fc_seed_start,
    input logic                           fc_seed_done,
    input logic                           fc_collect_done,
    input logic                           fc_aborted,
    input logic                           s_fw_valid,
    input logic                           s_fw_ready,
    input logic [           ROW_BITS-1:0] s_fw_row,
    input logic [         COUNT_BITS-1:0] s_fw_count,
    input logic [SPARE_COLS*COL_BITS-1:0] s_fw_cols,
    input logic                           s_fw_last,
    input logic [     SLOTS*ROW_BITS-1:0] cov_row,
    input logic [              SLOTS-1:0] cov_valid,
    input logic [            SLOTS*4-1:0] slot_kind,
    input logic [     SLOTS*ROW_BITS-1:0] slot_row,
    input logic [     SLOTS*COL_BITS-1:0] slot_col,
    input logic [              SLOTS-1:0] rspill_valid,
    input logic [     SLOTS*COL_BITS-1:0] rspill_col,
    input logic [              SLOTS-1:0] rspill_ptr_valid,
    input logic [    SLOTS*SLOT_BITS-1:0] rspill_ptr,
    input logic [              SLOTS-1:0] cspill_valid,
    input logic [     SLOTS*ROW_BITS-1:0] cspill_row,
    input logic [              SLOTS-1:0] cspill_ptr_valid,
    input logic [    SLOTS*SLOT_BITS-1:0] cspill_ptr
);

  // shared codes of every unit, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int FAULTS = 3 * SLOTS;

  // ------------------------------------------------------------- slot views
  logic [3:0] kind[SLOTS];
  logic [ROW_BITS-1:0] row[SLOTS];
  logic [COL_BITS-1:0] col[SLOTS];
  logic [COL_BITS-1:0] rcol[SLOTS];
  logic [ROW_BITS-1:0] crow[SLOTS];
  logic [SLOT_BITS-1:0] rptr[SLOTS];
  logic [SLOT_BITS-1:0] cptr[SLOTS];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      kind[s] = slot_kind[s*4+:4];
      row[s]  = slot_row[s*ROW_BITS+:ROW_BITS];
      col[s]  = slot_col[s*COL_BITS+:COL_BITS];
      rcol[s] = rspill_col[s*COL_BITS+:COL_BITS];
      crow[s] = cspill_row[s*ROW_BITS+:ROW_BITS];
      rptr[s] = rspill_ptr[s*SLOT_BITS+:SLOT_BITS];
      cptr[s] = cspill_ptr[s*SLOT_BITS+:SLOT_BITS];
    end
  end

  function automatic logic row_pivot_kind(logic [3:0] k);
    return k == KIND_PIVOT || k == KIND_PIVOT_C || k == KIND_WEAK_C;
  endfunction

  function automatic logic col_pivot_kind(logic [3:0] k);
    return k == KIND_PIVOT || k == KIND_PIVOT_R || k == KIND_WEAK_R;
  endfunction

  // ------------------------------------------------- no fault stored twice
  // Faults are the cells of PIVOT slots and of valid row and column spills.
  logic                fault_on [FAULTS];
  logic [ROW_BITS-1:0] fault_row[FAULTS];
  logic [COL_BITS-1:0] fault_col[FAULTS];
  logic                twice;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      fault_on[3*s]    = kind[s] == KIND_PIVOT;
      fault_row[3*s]   = row[s];
      fault_col[3*s]   = col[s];
      fault_on[3*s+1]  = rspill_valid[s];
      fault_row[3*s+1] = row[s];
      fault_col[3*s+1] = rcol[s];
      fault_on[3*s+2]  = cspill_valid[s];
      fault_row[3*s+2] = crow[s];
      fault_col[3*s+2] = col[s];
    end
    twice = 1'b0;
    for (int a = 0; a < FAULTS; a++) begin
      for (int b = a + 1; b < FAULTS; b++) begin
        if (fault_on[a] && fault_on[b] && fault_row[a] == fault_row[b] &&
            fault_col[a] == fault_col[b]) begin
          twice = 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------ slot invariants
  logic spill_kind_bad;
  logic pivot_line_shared;
  logic rows_over;
  logic cols_over;
  logic cov_bad;
  int   rows_fixed;
  int   cols_fixed;

  always_comb begin
    spill_kind_bad    = 1'b0;
    pivot_line_shared = 1'b0;
    cov_bad           = 1'b0;
    rows_fixed        = 0;
    cols_fixed        = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (rspill_valid[s] && !row_pivot_kind(kind[s])) spill_kind_bad = 1'b1;
      if (cspill_valid[s] && !col_pivot_kind(kind[s])) spill_kind_bad = 1'b1;
      for (int t = s + 1; t < SLOTS; t++) begin
        if (row_pivot_kind(kind[s]) && row_pivot_kind(kind[t]) && row[s] == row[t]) begin
          pivot_line_shared = 1'b1;
        end
        if (col_pivot_kind(kind[s]) && col_pivot_kind(kind[t]) && col[s] == col[t]) begin
          pivot_line_shared = 1'b1;
        end
      end
      if (kind[s] == KIND_PIVOT_R || kind[s] == KIND_LINE_R || kind[s] == KIND_FUSED_R ||
          kind[s] == KIND_NONE_R) begin
        rows_fixed++;
      end
      if (kind[s] == KIND_PIVOT_C || kind[s] == KIND_LINE_C || kind[s] == KIND_FUSED_C ||
          kind[s] == KIND_NONE_C) begin
        cols_fixed++;
      end
      if (cov_valid[s] != (kind[s] == KIND_PIVOT_R || kind[s] == KIND_LINE_R)) cov_bad = 1'b1;
      if (cov_row[s*ROW_BITS+:ROW_BITS] != row[s]) cov_bad = 1'b1;
    end
    rows_over = rows_fixed > SPARE_ROWS;
    cols_over = cols_fixed > SPARE_COLS;
  end

  // ------------------------------------------------------- spill pointers
  // A row spill points at the column-pivot slot of its column whenever there
  // is one, so the pointer is the only crossing of a spill with a pivot line.
  // Column spills are symmetric.
  logic [SLOTS-1:0] rptr_wrong;
  logic [SLOTS-1:0] cptr_wrong;
  logic [SLOTS-1:0] rptr_missing;
  logic [SLOTS-1:0] cptr_missing;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      rptr_wrong[s]   = 1'b0;
      cptr_wrong[s]   = 1'b0;
      rptr_missing[s] = 1'b0;
      cptr_missing[s] = 1'b0;
      if (rspill_valid[s] && rspill_ptr_valid[s]) begin
        rptr_wrong[s] = int'(rptr[s]) >= SLOTS || col[rptr[s]] != rcol[s] ||
            !col_pivot_kind(kind[rptr[s]]);
      end
      if (cspill_valid[s] && cspill_ptr_valid[s]) begin
        cptr_wrong[s] = int'(cptr[s]) >= SLOTS || row[cptr[s]] != crow[s] ||
            !row_pivot_kind(kind[cptr[s]]);
      end
      for (int t = 0; t < SLOTS; t++) begin
        if (rspill_valid[s] && col_pivot_kind(kind[t]) &&
            col[t] == rcol[s] && !(rspill_ptr_valid[s] && int'(rptr[s]) == t)) begin
          rptr_missing[s] = 1'b1;
        end
        if (cspill_valid[s] && row_pivot_kind(kind[t]) &&
            row[t] == crow[s] && !(cspill_ptr_valid[s] && int'(cptr[s]) == t)) begin
          cptr_missing[s] = 1'b1;
        end
      end
    end
  end

  // spills written in this cycle: the pointer must name a slot of the right
  // kind and address, or be invalid when no such slot exists
  logic [SLOTS-1:0] rspill_stored;
  logic [SLOTS-1:0] cspill_stored;
  logic [SLOTS-1:0] rptr_store_bad;
  logic [SLOTS-1:0] cptr_store_bad;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      rptr_store_bad[s] = rspill_ptr_valid[s] ?
          !col_pivot_kind(kind[rptr[s]]) ||
          col[rptr[s]] != rcol[s] : rptr_missing[s];
      cptr_store_bad[s] = cspill_ptr_valid[s] ?
          !row_pivot_kind(kind[cptr[s]]) ||
          row[cptr[s]] != crow[s] : cptr_missing[s];
    end
  end

  logic [SLOTS-1:0] rspill_valid_last;
  logic [SLOTS-1:0] cspill_valid_last;

  always_ff @(posedge clk) begin
    rspill_valid_last <= rst_n ? rspill_valid : '0;
    cspill_valid_last <= rst_n ? cspill_valid : '0;
  end

  assign rspill_stored = rspill_valid & ~rspill_valid_last;
  assign cspill_stored = cspill_valid & ~cspill_valid_last;

  // --------------------------------------------------------- hold after done
  logic held_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || fc_seed_start) held_reg <= 1'b0;
    else if (fc_collect_done) held_reg <= 1'b1;
  end

  // ------------------------------------------------------------ fault words
  logic cols_ascending;

  always_comb begin
    cols_ascending = 1'b1;
    for (int k = 1; k < SPARE_COLS; k++) begin
      if (k < int'(s_fw_count) && int'(s_fw_count) <= SPARE_COLS &&
          s_fw_cols[k*COL_BITS+:COL_BITS] <= s_fw_cols[(k-1)*COL_BITS+:COL_BITS]) begin
        cols_ascending = 1'b0;
      end
    end
  end

  // ============================================================ assertions
  a_no_fault_twice :
  assert property (@(posedge clk) disable iff (!rst_n) !twice);

  a_spill_on_pivot_line :
  assert property (@(posedge clk) disable iff (!rst_n) !spill_kind_bad);

  a_pivot_lines_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !pivot_line_shared);

  a_rows_within_spares :
  assert property (@(posedge clk) disable iff (!rst_n) !rows_over);

  a_cols_within_spares :
  assert property (@(posedge clk) disable iff (!rst_n) !cols_over);

  a_cov_from_slots :
  assert property (@(posedge clk) disable iff (!rst_n) !cov_bad);

  a_rspill_ptr_sound :
  assert property (@(posedge clk) disable iff (!rst_n) rptr_wrong == '0);

  a_cspill_ptr_sound :
  assert property (@(posedge clk) disable iff (!rst_n) cptr_wrong == '0);

  a_rspill_ptr_complete :
  assert property (@(posedge clk) disable iff (!rst_n) rptr_missing == '0);

  a_cspill_ptr_complete :
  assert property (@(posedge clk) disable iff (!rst_n) cptr_missing == '0);

  a_rspill_ptr_at_store :
  assert property (@(posedge clk) disable iff (!rst_n) (rspill_stored & rptr_store_bad) == '0);

  a_cspill_ptr_at_store :
  assert property (@(posedge clk) disable iff (!rst_n) (cspill_stored & cptr_store_bad) == '0);

  a_ready_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) fc_aborted |-> s_fw_ready);

  a_state_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_reg && !fc_seed_start |=> $stable(
      slot_kind
  ) && $stable(
      slot_row
  ) && $stable(
      slot_col
  ) && $stable(
      rspill_valid
  ) && $stable(
      rspill_col
  ) && $stable(
      rspill_ptr_valid
  ) && $stable(
      rspill_ptr
  ) && $stable(
      cspill_valid
  ) && $stable(
      cspill_row
  ) && $stable(
      cspill_ptr_valid
  ) && $stable(
      cspill_ptr
  ));

  a_seed_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fc_seed_done |=> !fc_seed_done);

  a_collect_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) held_reg |-> !fc_collect_done);

  a_fw_cols_ascending :
  assert property (@(posedge clk) disable iff (!rst_n) s_fw_valid |-> cols_ascending);

  a_fw_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fw_valid && !s_fw_ready |=> s_fw_valid && $stable(
      s_fw_row
  ) && $stable(
      s_fw_count
  ) && $stable(
      s_fw_cols
  ) && $stable(
      s_fw_last
  ));

endmodule

bind hb_fc hb_fc_checker #(
    .SPARE_ROWS(SPARE_ROWS),
    .SPARE_COLS(SPARE_COLS),
    .ROW_BITS  (ROW_BITS),
    .COL_BITS  (COL_BITS)
) u_hb_fc_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .fc_seed_start   (fc_seed_start),
    .fc_seed_done    (fc_seed_done),
    .fc_collect_done (fc_collect_done),
    .fc_aborted      (fc_aborted),
    .s_fw_valid      (s_fw_valid),
    .s_fw_ready      (s_fw_ready),
    .s_fw_row        (s_fw_row),
    .s_fw_count      (s_fw_count),
    .s_fw_cols       (s_fw_cols),
    .s_fw_last       (s_fw_last),
    .cov_row         (cov_row),
    .cov_valid       (cov_valid),
    .slot_kind       (slot_kind),
    .slot_row        (slot_row),
    .slot_col        (slot_col),
    .rspill_valid    (rspill_valid),
    .rspill_col      (rspill_col),
    .rspill_ptr_valid(rspill_ptr_valid),
    .rspill_ptr      (rspill_ptr),
    .cspill_valid    (cspill_valid),
    .cspill_row      (cspill_row),
    .cspill_ptr_valid(cspill_ptr_valid),
    .cspill_ptr      (cspill_ptr)
);

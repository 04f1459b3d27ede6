// =============================================================================
// hb_fc_formal.sv : formal harness of the fault collector
// =============================================================================

module hb_fc_formal (
    input wire clk,
    input wire rst_n,
    input wire fc_seed_start,
    input wire fc_memory,
    input wire [1:0] inuse_row_en,
    input wire [5:0] inuse_row_addr,
    input wire [1:0] inuse_col_en,
    input wire [5:0] inuse_col_addr,
    input wire [1:0] log_row_fail,
    input wire [1:0] log_row_multi,
    input wire [5:0] log_row_line,
    input wire [1:0] log_col_fail,
    input wire [1:0] log_col_multi,
    input wire [5:0] log_col_line,
    input wire [3:0] log_cross,
    input wire s_fw_valid_in,
    input wire [2:0] s_fw_row_in,
    input wire [1:0] s_fw_count_in,
    input wire [5:0] s_fw_cols_in,
    input wire s_fw_last_in
);

  `include "hb_defs.vh"
  `include "hb_formal_budget.svh"

  localparam int SLOTS = F_SLOTS;
  localparam int RB = F_ROW_BITS;
  localparam int CB = F_COL_BITS;

  // ---------------------------------------------------------------- unit
  wire                    s_fw_valid;
  wire [             2:0] s_fw_row;
  wire [             1:0] s_fw_count;
  wire [             5:0] s_fw_cols;
  wire                    s_fw_last;
  wire                    fc_seed_done;
  wire                    fc_collect_done;
  wire                    fc_aborted;
  wire [             2:0] fc_reason;
  wire                    s_fw_ready;
  wire [    SLOTS*RB-1:0] cov_row;
  wire [       SLOTS-1:0] cov_valid;
  wire [     SLOTS*4-1:0] slot_kind;
  wire [    SLOTS*RB-1:0] slot_row;
  wire [    SLOTS*CB-1:0] slot_col;
  wire [       SLOTS-1:0] rspill_valid;
  wire [    SLOTS*CB-1:0] rspill_col;
  wire [       SLOTS-1:0] rspill_ptr_valid;
  wire [SLOTS*F_SLOT_BITS-1:0] rspill_ptr;
  wire [       SLOTS-1:0] cspill_valid;
  wire [    SLOTS*RB-1:0] cspill_row;
  wire [       SLOTS-1:0] cspill_ptr_valid;
  wire [SLOTS*F_SLOT_BITS-1:0] cspill_ptr;

  hb_fc #(
      .SPARE_ROWS    (F_SPARE_ROWS),
      .SPARE_COLS    (F_SPARE_COLS),
      .MEMORIES      (F_MEMORIES),
      .ROW_BITS      (RB),
      .COL_BITS      (CB),
      .MEM_SPARE_ROWS(8'h22),
      .MEM_SPARE_COLS(8'h22)
  ) u_fc (
      .clk             (clk),
      .rst_n           (rst_n),
      .fc_seed_start   (fc_seed_start),
      .fc_memory       (fc_memory),
      .fc_seed_done    (fc_seed_done),
      .fc_collect_done (fc_collect_done),
      .fc_aborted      (fc_aborted),
      .fc_reason       (fc_reason),
      .inuse_row_en    (inuse_row_en),
      .inuse_row_addr  (inuse_row_addr),
      .inuse_col_en    (inuse_col_en),
      .inuse_col_addr  (inuse_col_addr),
      .log_row_fail    (log_row_fail),
      .log_row_multi   (log_row_multi),
      .log_row_line    (log_row_line),
      .log_col_fail    (log_col_fail),
      .log_col_multi   (log_col_multi),
      .log_col_line    (log_col_line),
      .log_cross       (log_cross),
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

  // ================================================================ environment
  // reset in the first cycle, free afterwards
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @* begin
    if (first_reg) assume (!rst_n);
  end

  // A beat offered and not taken stays offered and unchanged, so the free
  // beat is only taken up when the previous one has gone.
  reg       held_reg;
  reg [2:0] held_row_reg;
  reg [1:0] held_count_reg;
  reg [5:0] held_cols_reg;
  reg       held_last_reg;

  assign s_fw_valid = held_reg || s_fw_valid_in;
  assign s_fw_row = held_reg ? held_row_reg : s_fw_row_in;
  assign s_fw_count = held_reg ? held_count_reg : s_fw_count_in;
  assign s_fw_cols = held_reg ? held_cols_reg : s_fw_cols_in;
  assign s_fw_last = held_reg ? held_last_reg : s_fw_last_in;

  always @(posedge clk) begin
    held_reg       <= rst_n && s_fw_valid && !s_fw_ready;
    held_row_reg   <= s_fw_row;
    held_count_reg <= s_fw_count;
    held_cols_reg  <= s_fw_cols;
    held_last_reg  <= s_fw_last;
  end

  // failing columns of a word are listed once each, in ascending order
  always @* begin
    if (s_fw_valid && s_fw_count == 2'd2) assume (s_fw_cols[CB+:CB] > s_fw_cols[0+:CB]);
  end

  // ================================================================ cells held
  // Cells of the pivot slots (PIVOT, PIVOT_R, PIVOT_C), of the valid row
  // spills and of the valid column spills, three per slot.
  localparam int CELLS = 3 * SLOTS;

  reg          cell_on [CELLS];
  reg [RB-1:0] cell_row[CELLS];
  reg [CB-1:0] cell_col[CELLS];
  reg          cell_twice;

  always @* begin
    for (int s = 0; s < SLOTS; s++) begin
      cell_on[3*s] = slot_kind[s*4+:4] == KIND_PIVOT || slot_kind[s*4+:4] == KIND_PIVOT_R ||
          slot_kind[s*4+:4] == KIND_PIVOT_C;
      cell_row[3*s] = slot_row[s*RB+:RB];
      cell_col[3*s] = slot_col[s*CB+:CB];
      cell_on[3*s+1] = rspill_valid[s];
      cell_row[3*s+1] = slot_row[s*RB+:RB];
      cell_col[3*s+1] = rspill_col[s*CB+:CB];
      cell_on[3*s+2] = cspill_valid[s];
      cell_row[3*s+2] = cspill_row[s*RB+:RB];
      cell_col[3*s+2] = slot_col[s*CB+:CB];
    end
    cell_twice = 1'b0;
    for (int a = 0; a < CELLS; a++) begin
      for (int b = a + 1; b < CELLS; b++) begin
        if (cell_on[a] && cell_on[b] && cell_row[a] == cell_row[b] && cell_col[a] == cell_col[b])
          cell_twice = 1'b1;
      end
    end
  end

  // ================================================================ collection
  // From the end of a seeding that did not abort to fc_collect_done.
  reg collecting_reg;
  reg last_taken_reg;

  always @(posedge clk) begin
    if (!rst_n || fc_seed_start) begin
      collecting_reg <= 1'b0;
      last_taken_reg <= 1'b0;
    end else begin
      if (fc_seed_done && !fc_aborted) collecting_reg <= 1'b1;
      else if (fc_collect_done) collecting_reg <= 1'b0;
      last_taken_reg <= collecting_reg && s_fw_valid && s_fw_ready && s_fw_last &&
          !fc_collect_done;
    end
  end

`ifdef HB_PROVE_UNIQUE
  a_cell_once : assert property (@(posedge clk) !rst_n || !cell_twice);
`endif

`ifdef HB_PROVE_LATENCY
  // Every word is taken on offer while the collection runs, and the done
  // pulse follows the last one within SPAN_FC cycles (one at this size).
  a_ready_collecting : assert property (@(posedge clk) !rst_n || !collecting_reg || s_fw_ready);
  a_done_after_last : assert property (@(posedge clk) !rst_n || !last_taken_reg || fc_collect_done);
`endif

  // the property above checks the next cycle only
  if (SPAN_FC != 1) begin : g_span_fixed
    $error("SPAN_FC must be 1 for this harness");
  end

endmodule

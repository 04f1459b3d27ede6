// =============================================================================
// hb_ra_formal.sv : formal harness of the analyzer latency
// =============================================================================

module hb_ra_formal (
    input wire clk,
    input wire rst_n,
    input wire ra_start,
    input wire ra_abort,
    input wire [15:0] slot_kind_in,
    input wire [11:0] slot_row_in,
    input wire [11:0] slot_col_in,
    input wire [3:0] rspill_valid_in,
    input wire [11:0] rspill_col_in,
    input wire [3:0] rspill_ptr_valid_in,
    input wire [7:0] rspill_ptr_in,
    input wire [3:0] cspill_valid_in,
    input wire [11:0] cspill_row_in,
    input wire [3:0] cspill_ptr_valid_in,
    input wire [7:0] cspill_ptr_in,
    input wire m_res_ready
);

  `include "hb_formal_budget.svh"

  // ---------------------------------------------------------------- unit
  wire [15:0] slot_kind;
  wire [11:0] slot_row;
  wire [11:0] slot_col;
  wire [ 3:0] rspill_valid;
  wire [11:0] rspill_col;
  wire [ 3:0] rspill_ptr_valid;
  wire [ 7:0] rspill_ptr;
  wire [ 3:0] cspill_valid;
  wire [11:0] cspill_row;
  wire [ 3:0] cspill_ptr_valid;
  wire [ 7:0] cspill_ptr;
  wire       ra_done;
  wire       ra_repairable;
  wire       ra_has_new;
  wire [1:0] ra_unusable_row;
  wire [1:0] ra_unusable_col;
  wire       m_res_valid;
  wire       m_res_row;
  wire [2:0] m_res_addr;
  wire       m_res_last;

  hb_ra #(
      .SPARE_ROWS(F_SPARE_ROWS),
      .SPARE_COLS(F_SPARE_COLS),
      .MEMORIES  (F_MEMORIES),
      .ROW_BITS  (F_ROW_BITS),
      .COL_BITS  (F_COL_BITS)
  ) u_ra (
      .clk             (clk),
      .rst_n           (rst_n),
      .ra_start        (ra_start),
      .ra_abort        (ra_abort),
      .ra_done         (ra_done),
      .ra_repairable   (ra_repairable),
      .ra_has_new      (ra_has_new),
      .ra_unusable_row (ra_unusable_row),
      .ra_unusable_col (ra_unusable_col),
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
      .cspill_ptr      (cspill_ptr),
      .m_res_valid     (m_res_valid),
      .m_res_ready     (m_res_ready),
      .m_res_row       (m_res_row),
      .m_res_addr      (m_res_addr),
      .m_res_last      (m_res_last)
  );

  // ================================================================ environment
  // reset in the first cycle, free afterwards
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @* begin
    if (first_reg) assume (!rst_n);
  end

  // A search runs from ra_start to ra_done, and the next start comes no
  // earlier than that done pulse.
  reg       running_reg;
  reg [5:0] elapsed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      elapsed_reg <= 6'd0;
    end else if (ra_start) begin
      running_reg <= 1'b1;
      elapsed_reg <= 6'd1;
    end else if (ra_done) begin
      running_reg <= 1'b0;
    end else if (running_reg && elapsed_reg != 6'h3f) begin
      elapsed_reg <= elapsed_reg + 6'd1;
    end
  end

  always @* begin
    if (rst_n && ra_start) assume (!running_reg || ra_done);
  end

  // hb_fc holds its state from fc_collect_done to the next seed start, and
  // no seed start comes before ra_done. The free state is therefore taken in
  // the start cycle and held while the search runs.
  localparam int STATE_BITS = 16 + 12 + 12 + 4 + 12 + 4 + 8 + 4 + 12 + 4 + 8;

  wire [STATE_BITS-1:0] state_in = {
    slot_kind_in,
    slot_row_in,
    slot_col_in,
    rspill_valid_in,
    rspill_col_in,
    rspill_ptr_valid_in,
    rspill_ptr_in,
    cspill_valid_in,
    cspill_row_in,
    cspill_ptr_valid_in,
    cspill_ptr_in
  };

  reg  [STATE_BITS-1:0] state_reg;
  wire [STATE_BITS-1:0] state = (running_reg && !ra_start) ? state_reg : state_in;

  always @(posedge clk) state_reg <= state;

  assign {slot_kind, slot_row, slot_col, rspill_valid, rspill_col, rspill_ptr_valid, rspill_ptr,
          cspill_valid, cspill_row, cspill_ptr_valid, cspill_ptr} = state;

  // ================================================================ latency
  a_done_in_budget : assert property (@(posedge clk) !rst_n || !running_reg ||
      elapsed_reg <= SPAN_RA);

endmodule

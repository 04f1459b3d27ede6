// =============================================================================
// hb_ra_formal.sv : formal harness of the analyzer latency
// =============================================================================

module hb_ra_formal (
    input wire clk,
    input wire rst_n,
    input wire ra_start,
    input wire ra_abort,
    input wire [15:0] slot_kind,
    input wire [11:0] slot_row,
    input wire [11:0] slot_col,
    input wire [3:0] rspill_valid,
    input wire [11:0] rspill_col,
    input wire [3:0] rspill_ptr_valid,
    input wire [7:0] rspill_ptr,
    input wire [3:0] cspill_valid,
    input wire [11:0] cspill_row,
    input wire [3:0] cspill_ptr_valid,
    input wire [7:0] cspill_ptr,
    input wire m_res_ready
);

  `include "hb_formal_budget.svh"

  localparam int STATE_BITS = 16 + 12 + 12 + 4 + 12 + 4 + 8 + 4 + 12 + 4 + 8;

  // ---------------------------------------------------------------- unit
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
  reg                  running_reg;
  reg [           5:0] elapsed_reg;
  reg [STATE_BITS-1:0] state_reg;

  wire [STATE_BITS-1:0] state = {
    slot_kind,
    slot_row,
    slot_col,
    rspill_valid,
    rspill_col,
    rspill_ptr_valid,
    rspill_ptr,
    cspill_valid,
    cspill_row,
    cspill_ptr_valid,
    cspill_ptr
  };

  always @(posedge clk) begin
    state_reg <= state;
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
  // no seed start comes before ra_done.
  always @* begin
    if (rst_n && running_reg && !ra_start) assume (state == state_reg);
  end

  // ================================================================ latency
  a_done_in_budget : assert property (@(posedge clk) !rst_n || !running_reg ||
      elapsed_reg <= SPAN_RA);

endmodule

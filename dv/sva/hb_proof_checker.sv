// =============================================================================
// hb_proof_checker.sv : formally proved properties, checked in simulation
// =============================================================================

module hb_proof_checker #(
    parameter int SPARE_ROWS  = 5,
    parameter int SPARE_COLS  = 5,
    parameter int ROW_BITS    = 10,
    parameter int COL_BITS    = 10,
    parameter int FUSE_BITS   = 4096,
    parameter int FUSE_BLOCKS = 4,
    parameter int SLOTS       = SPARE_ROWS + SPARE_COLS,
    parameter int ADDR_BITS   = $clog2(FUSE_BITS),
    parameter int HEADER_BITS = (FUSE_BLOCKS > 1) ? $clog2(FUSE_BLOCKS) : 1
) (
    input logic                      clk,
    input logic                      rst_n,
    // last array operation and the end of the analysis
    input logic                      op_valid,
    input logic                      op_stall,
    input logic                      op_last,
    input logic [               1:0] op_phase,
    input logic                      cmp_test_only,
    input logic                      cmp_flush,
    input logic                      fc_collect_done,
    input logic                      fc_aborted,
    input logic                      ra_done,
    // collector state
    input logic [       SLOTS*4-1:0] slot_kind,
    input logic [SLOTS*ROW_BITS-1:0] slot_row,
    input logic [SLOTS*COL_BITS-1:0] slot_col,
    input logic [         SLOTS-1:0] rspill_valid,
    input logic [SLOTS*COL_BITS-1:0] rspill_col,
    input logic [         SLOTS-1:0] cspill_valid,
    input logic [SLOTS*ROW_BITS-1:0] cspill_row,
    // fuse programming and its window
    input logic                      fuse_prog_done,
    input logic                      m_fuse_prog,
    input logic [     ADDR_BITS-1:0] m_fuse_prog_addr,
    input logic                      window_valid,
    input logic [   HEADER_BITS-1:0] window_header,
    input logic [              12:0] window_start,
    input logic [              12:0] block_length
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  function automatic int choose(input int n, input int k);
    int result = 1;
    for (int i = 1; i <= k; i++) result = result * (n - k + i) / i;
    return result;
  endfunction

  localparam int CELLS = 3 * SLOTS;
  localparam int LATENCY_BUDGET = choose(SLOTS, SPARE_ROWS) + 32;
  localparam int DATA_FIRST = 32 * FUSE_BLOCKS;

  // ============================================================ cells held
  // Pivot slots (PIVOT, PIVOT_R, PIVOT_C), valid row spills and valid column
  // spills never name one cell twice.
  logic                cell_on [CELLS];
  logic [ROW_BITS-1:0] cell_row[CELLS];
  logic [COL_BITS-1:0] cell_col[CELLS];
  logic                cell_twice;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      cell_on[3*s] = slot_kind[s*4+:4] inside {KIND_PIVOT, KIND_PIVOT_R, KIND_PIVOT_C};
      cell_row[3*s] = slot_row[s*ROW_BITS+:ROW_BITS];
      cell_col[3*s] = slot_col[s*COL_BITS+:COL_BITS];
      cell_on[3*s+1] = rspill_valid[s];
      cell_row[3*s+1] = slot_row[s*ROW_BITS+:ROW_BITS];
      cell_col[3*s+1] = rspill_col[s*COL_BITS+:COL_BITS];
      cell_on[3*s+2] = cspill_valid[s];
      cell_row[3*s+2] = cspill_row[s*ROW_BITS+:ROW_BITS];
      cell_col[3*s+2] = slot_col[s*COL_BITS+:COL_BITS];
    end
    cell_twice = 1'b0;
    for (int a = 0; a < CELLS; a++) begin
      for (int b = a + 1; b < CELLS; b++) begin
        if (cell_on[a] && cell_on[b] && cell_row[a] == cell_row[b] &&
            cell_col[a] == cell_col[b]) begin
          cell_twice = 1'b1;
        end
      end
    end
  end

  a_cell_once :
  assert property (@(posedge clk) disable iff (!rst_n) !cell_twice);

  // ======================================================= analysis latency
  // From the transfer of the last array operation to ra_done. A flush or an
  // aborted collection ends the memory without an analysis.
  logic        measuring_q;
  int unsigned elapsed_q;

  wire         last_taken = op_valid && !op_stall && op_last && op_phase == PHASE_ARRAY &&
      !cmp_test_only;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      measuring_q <= 1'b0;
      elapsed_q   <= 0;
    end else if (last_taken) begin
      measuring_q <= 1'b1;
      elapsed_q   <= 1;
    end else if (ra_done || cmp_flush || (fc_collect_done && fc_aborted)) begin
      measuring_q <= 1'b0;
    end else if (measuring_q) begin
      elapsed_q <= elapsed_q + 1;
    end
  end

  a_analysis_in_budget :
  assert property (@(posedge clk) disable iff (!rst_n) !measuring_q || elapsed_q <= LATENCY_BUDGET);

  // ========================================================= program window
  // The window is copied when hb_fuse fixes it, before the first pulse, and
  // every pulse until the end of the programming must fall inside the copy:
  // header k's word and the data span from the data start for the block's
  // length.
  logic                   copy_valid_q;
  logic [HEADER_BITS-1:0] copy_header_q;
  logic [           12:0] copy_start_q;
  logic [           13:0] copy_end_q;

  always_ff @(posedge clk) begin
    if (!rst_n || fuse_prog_done) begin
      copy_valid_q <= 1'b0;
    end else if (window_valid && !copy_valid_q) begin
      copy_valid_q  <= 1'b1;
      copy_header_q <= window_header;
      copy_start_q  <= window_start;
      copy_end_q    <= {1'b0, window_start} + {1'b0, block_length};
    end
  end

  wire [13:0] pulse_position = 14'(m_fuse_prog_addr);
  wire pulse_in_header = 32'(m_fuse_prog_addr[ADDR_BITS-1:5]) == 32'(copy_header_q);
  wire pulse_in_data = pulse_position >= 14'(copy_start_q) && pulse_position < copy_end_q;
  wire window_placed = 32'(copy_header_q) < FUSE_BLOCKS && 32'(copy_start_q) >= DATA_FIRST &&
      32'(copy_end_q) <= FUSE_BITS;

  a_pulse_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_fuse_prog || (copy_valid_q && window_placed && (pulse_in_header || pulse_in_data)));

endmodule

bind hb_bisr hb_proof_checker #(
    .SPARE_ROWS (SPARE_ROWS),
    .SPARE_COLS (SPARE_COLS),
    .ROW_BITS   (ROW_BITS),
    .COL_BITS   (COL_BITS),
    .FUSE_BITS  (FUSE_BITS),
    .FUSE_BLOCKS(FUSE_BLOCKS)
) u_hb_proof_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .op_valid        (op_valid),
    .op_stall        (op_stall),
    .op_last         (op_last),
    .op_phase        (op_phase),
    .cmp_test_only   (cmp_test_only),
    .cmp_flush       (cmp_flush),
    .fc_collect_done (fc_collect_done),
    .fc_aborted      (fc_aborted),
    .ra_done         (ra_done),
    .slot_kind       (slot_kind),
    .slot_row        (slot_row),
    .slot_col        (slot_col),
    .rspill_valid    (rspill_valid),
    .rspill_col      (rspill_col),
    .cspill_valid    (cspill_valid),
    .cspill_row      (cspill_row),
    .fuse_prog_done  (fuse_prog_done),
    .m_fuse_prog     (m_fuse_prog),
    .m_fuse_prog_addr(m_fuse_prog_addr),
    .window_valid    (u_fuse.window_valid),
    .window_header   (u_fuse.window_header),
    .window_start    (u_fuse.data_start),
    .block_length    (u_fuse.block_length)
);

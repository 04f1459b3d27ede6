// =============================================================================
// tb_fc_ra.sv : unit testbench top of hb_fc and hb_ra
// =============================================================================

module tb_fc_ra;
  import hb_ref_pkg::*;
  import hb_unit_pkg::*;

  // ---------------------------------------------------------------- build
`ifdef HB_UNIT_SMALL
  localparam bit BUILD_LARGE = 1'b0;
  localparam int SPARE_ROWS = 3;
  localparam int SPARE_COLS = 3;
  localparam int MEMORIES = 4;
  localparam int ROW_BITS = 9;
  localparam int COL_BITS = 9;
  localparam [MEMORIES*4-1:0] MEM_SPARE_ROWS = 16'h0323;
  localparam [MEMORIES*4-1:0] MEM_SPARE_COLS = 16'h3133;
`else
  localparam bit BUILD_LARGE = 1'b1;
  localparam int SPARE_ROWS = 5;
  localparam int SPARE_COLS = 5;
  localparam int MEMORIES = 16;
  localparam int ROW_BITS = 10;
  localparam int COL_BITS = 10;
  localparam [MEMORIES*4-1:0] MEM_SPARE_ROWS = 64'h4545_4545_4545_0455;
  localparam [MEMORIES*4-1:0] MEM_SPARE_COLS = 64'h5345_3453_4534_5355;
`endif

  localparam int SLOTS = SPARE_ROWS + SPARE_COLS;
  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int COUNT_BITS = $clog2(SPARE_COLS + 2);
  localparam int MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam int LINE_BITS = (ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS;
  localparam int IF_SLOTS = 10;

  // ---------------------------------------------------------------- clock
  logic clk = 1'b0;

  always #5 clk = ~clk;

  hb_unit_if unit_if ();

  assign unit_if.clk = clk;

  // ---------------------------------------------------------------- packing
  wire [  SPARE_ROWS*ROW_BITS-1:0] inuse_row_addr;
  wire [  SPARE_COLS*COL_BITS-1:0] inuse_col_addr;
  wire [  SPARE_ROWS*COL_BITS-1:0] log_row_line;
  wire [  SPARE_COLS*ROW_BITS-1:0] log_col_line;
  wire [SPARE_ROWS*SPARE_COLS-1:0] log_cross;
  wire [  SPARE_COLS*COL_BITS-1:0] s_fw_cols;

  wire [              SLOTS*4-1:0] slot_kind;
  wire [       SLOTS*ROW_BITS-1:0] slot_row;
  wire [       SLOTS*COL_BITS-1:0] slot_col;
  wire [                SLOTS-1:0] rspill_valid;
  wire [       SLOTS*COL_BITS-1:0] rspill_col;
  wire [                SLOTS-1:0] rspill_ptr_valid;
  wire [      SLOTS*SLOT_BITS-1:0] rspill_ptr;
  wire [                SLOTS-1:0] cspill_valid;
  wire [       SLOTS*ROW_BITS-1:0] cspill_row;
  wire [                SLOTS-1:0] cspill_ptr_valid;
  wire [      SLOTS*SLOT_BITS-1:0] cspill_ptr;
  // The covered rows feed hb_cmp, which is not here. The bound checker
  // compares them with the slots.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       SLOTS*ROW_BITS-1:0] cov_row;
  wire [                SLOTS-1:0] cov_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                             fc_seed_done;
  wire [           SPARE_ROWS-1:0] ra_unusable_row;
  wire [           SPARE_COLS-1:0] ra_unusable_col;
  wire [            LINE_BITS-1:0] m_res_addr;

  for (genvar i = 0; i < SPARE_ROWS; i++) begin : g_row_entry
    assign inuse_row_addr[i*ROW_BITS+:ROW_BITS] = unit_if.inuse_row_addr[i][ROW_BITS-1:0];
    assign log_row_line[i*COL_BITS+:COL_BITS]   = unit_if.log_row_line[i][COL_BITS-1:0];
    for (genvar j = 0; j < SPARE_COLS; j++) begin : g_cross
      assign log_cross[i*SPARE_COLS+j] = unit_if.log_cross[i][j];
    end
  end

  for (genvar j = 0; j < SPARE_COLS; j++) begin : g_col_entry
    assign inuse_col_addr[j*COL_BITS+:COL_BITS] = unit_if.inuse_col_addr[j][COL_BITS-1:0];
    assign log_col_line[j*ROW_BITS+:ROW_BITS]   = unit_if.log_col_line[j][ROW_BITS-1:0];
    assign s_fw_cols[j*COL_BITS+:COL_BITS]      = unit_if.s_fw_cols[j][COL_BITS-1:0];
  end

  for (genvar k = 0; k < IF_SLOTS; k++) begin : g_slot
    if (k < SLOTS) begin : g_used
      assign unit_if.slot_kind[k]        = slot_kind[k*4+:4];
      assign unit_if.slot_row[k]         = 10'(slot_row[k*ROW_BITS+:ROW_BITS]);
      assign unit_if.slot_col[k]         = 10'(slot_col[k*COL_BITS+:COL_BITS]);
      assign unit_if.rspill_valid[k]     = rspill_valid[k];
      assign unit_if.rspill_col[k]       = 10'(rspill_col[k*COL_BITS+:COL_BITS]);
      assign unit_if.rspill_ptr_valid[k] = rspill_ptr_valid[k];
      assign unit_if.rspill_ptr[k]       = 4'(rspill_ptr[k*SLOT_BITS+:SLOT_BITS]);
      assign unit_if.cspill_valid[k]     = cspill_valid[k];
      assign unit_if.cspill_row[k]       = 10'(cspill_row[k*ROW_BITS+:ROW_BITS]);
      assign unit_if.cspill_ptr_valid[k] = cspill_ptr_valid[k];
      assign unit_if.cspill_ptr[k]       = 4'(cspill_ptr[k*SLOT_BITS+:SLOT_BITS]);
    end else begin : g_unused
      assign unit_if.slot_kind[k]        = '0;
      assign unit_if.slot_row[k]         = '0;
      assign unit_if.slot_col[k]         = '0;
      assign unit_if.rspill_valid[k]     = 1'b0;
      assign unit_if.rspill_col[k]       = '0;
      assign unit_if.rspill_ptr_valid[k] = 1'b0;
      assign unit_if.rspill_ptr[k]       = '0;
      assign unit_if.cspill_valid[k]     = 1'b0;
      assign unit_if.cspill_row[k]       = '0;
      assign unit_if.cspill_ptr_valid[k] = 1'b0;
      assign unit_if.cspill_ptr[k]       = '0;
    end
  end

  assign unit_if.fc_seed_done    = fc_seed_done;
  assign unit_if.ra_unusable_row = 5'(ra_unusable_row);
  assign unit_if.ra_unusable_col = 5'(ra_unusable_col);
  assign unit_if.m_res_addr   = 10'(m_res_addr);

  // ---------------------------------------------------------------- units
  hb_fc #(
      .SPARE_ROWS    (SPARE_ROWS),
      .SPARE_COLS    (SPARE_COLS),
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_fc (
      .clk             (clk),
      .rst_n           (unit_if.rst_n),
      .fc_seed_start   (unit_if.fc_seed_start),
      .fc_memory       (unit_if.fc_memory[MEM_BITS-1:0]),
      .fc_seed_done    (fc_seed_done),
      .fc_collect_done (unit_if.fc_collect_done),
      .fc_aborted      (unit_if.fc_aborted),
      .fc_reason       (unit_if.fc_reason),
      .inuse_row_en    (unit_if.inuse_row_en[SPARE_ROWS-1:0]),
      .inuse_row_addr  (inuse_row_addr),
      .inuse_col_en    (unit_if.inuse_col_en[SPARE_COLS-1:0]),
      .inuse_col_addr  (inuse_col_addr),
      .log_row_fail    (unit_if.log_row_fail[SPARE_ROWS-1:0]),
      .log_row_multi   (unit_if.log_row_multi[SPARE_ROWS-1:0]),
      .log_row_line    (log_row_line),
      .log_col_fail    (unit_if.log_col_fail[SPARE_COLS-1:0]),
      .log_col_multi   (unit_if.log_col_multi[SPARE_COLS-1:0]),
      .log_col_line    (log_col_line),
      .log_cross       (log_cross),
      .s_fw_valid      (unit_if.s_fw_valid),
      .s_fw_ready      (unit_if.s_fw_ready),
      .s_fw_row        (unit_if.s_fw_row[ROW_BITS-1:0]),
      .s_fw_count      (unit_if.s_fw_count[COUNT_BITS-1:0]),
      .s_fw_cols       (s_fw_cols),
      .s_fw_last       (unit_if.s_fw_last),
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

  hb_ra #(
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .MEMORIES  (MEMORIES),
      .ROW_BITS  (ROW_BITS),
      .COL_BITS  (COL_BITS)
  ) u_ra (
      .clk             (clk),
      .rst_n           (unit_if.rst_n),
      .ra_start        (unit_if.ra_start),
      .ra_abort        (unit_if.ra_abort),
      .ra_done         (unit_if.ra_done),
      .ra_repairable   (unit_if.ra_repairable),
      .ra_has_new      (unit_if.ra_has_new),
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
      .m_res_valid     (unit_if.m_res_valid),
      .m_res_ready     (unit_if.m_res_ready),
      .m_res_row       (unit_if.m_res_row),
      .m_res_addr      (m_res_addr),
      .m_res_last      (unit_if.m_res_last)
  );

  // ---------------------------------------------------------------- test
  initial begin
    hb_unit_env env;
    hb_ref_cfg  cfg = BUILD_LARGE ? hb_ref_cfg::large_build() : hb_ref_cfg::small_build();
    int         status;

    // The parameter vectors and the model's group must agree.
    status = 0;
    for (int m = 0; m < MEMORIES; m++) begin
      if (cfg.sr_m[m] != int'(MEM_SPARE_ROWS[m*4+:4]) ||
          cfg.sc_m[m] != int'(MEM_SPARE_COLS[m*4+:4])) begin
        $display("FAIL memory %0d spare counts differ from the model's group", m);
        status = 1;
      end
    end

    env = new(unit_if, cfg, BUILD_LARGE ? "large" : "small");
    if (status == 0) env.run();
    $finish;
  end
endmodule

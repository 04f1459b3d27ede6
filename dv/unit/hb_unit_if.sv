// =============================================================================
// hb_unit_if.sv : hb_fc and hb_ra unit testbench signals
// =============================================================================

// Fields are sized for the largest build (Sr = Sc = 5, R = C = 10) and the
// top maps the build's packed ports onto them.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface hb_unit_if;
  localparam int SPARES = 5;
  localparam int SLOTS = 10;
  localparam int LINE = 10;

  logic                                       clk;
  logic                                       rst_n;
  longint                                     cycle;

  // collector control
  logic                                       fc_seed_start;
  logic   [                  3:0]             fc_memory;
  logic                                       fc_seed_done;
  logic                                       fc_collect_done;
  logic                                       fc_aborted;
  logic   [                  2:0]             fc_reason;

  // captured segment
  logic   [           SPARES-1:0]             inuse_row_en;
  logic   [           SPARES-1:0][  LINE-1:0] inuse_row_addr;
  logic   [           SPARES-1:0]             inuse_col_en;
  logic   [           SPARES-1:0][  LINE-1:0] inuse_col_addr;

  // spare log
  logic   [           SPARES-1:0]             log_row_fail;
  logic   [           SPARES-1:0]             log_row_multi;
  logic   [           SPARES-1:0][  LINE-1:0] log_row_line;
  logic   [           SPARES-1:0]             log_col_fail;
  logic   [           SPARES-1:0]             log_col_multi;
  logic   [           SPARES-1:0][  LINE-1:0] log_col_line;
  logic   [           SPARES-1:0][SPARES-1:0] log_cross;

  // fault words
  logic                                       s_fw_valid;
  logic                                       s_fw_ready;
  logic   [             LINE-1:0]             s_fw_row;
  logic   [                  2:0]             s_fw_count;
  logic   [           SPARES-1:0][  LINE-1:0] s_fw_cols;
  logic                                       s_fw_last;

  // collector state
  logic   [            SLOTS-1:0][       3:0] slot_kind;
  logic   [            SLOTS-1:0][  LINE-1:0] slot_row;
  logic   [            SLOTS-1:0][  LINE-1:0] slot_col;
  logic   [            SLOTS-1:0]             rspill_valid;
  logic   [            SLOTS-1:0][  LINE-1:0] rspill_col;
  logic   [            SLOTS-1:0]             rspill_ptr_valid;
  logic   [            SLOTS-1:0][       3:0] rspill_ptr;
  logic   [            SLOTS-1:0]             cspill_valid;
  logic   [            SLOTS-1:0][  LINE-1:0] cspill_row;
  logic   [            SLOTS-1:0]             cspill_ptr_valid;
  logic   [            SLOTS-1:0][       3:0] cspill_ptr;
  logic   [SLOTS*(4*LINE+16)-1:0]             state_bits;

  // analyzer
  logic                                       ra_start;
  logic                                       ra_abort;
  logic                                       ra_done;
  logic                                       ra_repairable;
  logic                                       ra_has_new;
  logic   [           SPARES-1:0]             ra_unusable_row;
  logic   [           SPARES-1:0]             ra_unusable_col;
  logic                                       m_res_valid;
  logic                                       m_res_ready;
  logic                                       m_res_row;
  logic   [             LINE-1:0]             m_res_addr;
  logic                                       m_res_last;

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Any change of the collector outputs shows here, so the testbench
  // rebuilds its copy of the state only when this word moves.
  assign state_bits = {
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
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */

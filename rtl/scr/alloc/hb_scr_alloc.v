// =============================================================================
// hb_scr_alloc.v : spare allocation and repair sequencer
// =============================================================================

module hb_scr_alloc #(
    parameter integer                   SPARE_ROWS     = 5,
    parameter integer                   SPARE_COLS     = 5,
    parameter integer                   MEMORIES       = 16,
    parameter integer                   ROW_BITS       = 10,
    parameter integer                   COL_BITS       = 10,
    parameter         [MEMORIES*16-1:0] MEM_ROWS       = {MEMORIES{16'd1024}},
    parameter         [ MEMORIES*4-1:0] MEM_MUX_LOG2   = {MEMORIES{4'd3}},
    parameter         [ MEMORIES*8-1:0] MEM_WIDTH      = {MEMORIES{8'd128}},
    parameter         [   MEMORIES-1:0] MEM_INTERLEAVE = {MEMORIES{1'b0}},
    parameter         [ MEMORIES*4-1:0] MEM_SPARE_ROWS = {MEMORIES{4'd5}},
    parameter         [ MEMORIES*4-1:0] MEM_SPARE_COLS = {MEMORIES{4'd5}}
) (
    input wire clk,
    input wire rst_n,

    // control
    input  wire       repair_enable,
    input  wire       init_start,
    input  wire       sw_valid,
    input  wire [3:0] sw_memory,
    input  wire       sw_column,
    input  wire [9:0] sw_line,
    output wire       sw_accept,

    // hard cell report
    input wire                                               hard_valid,
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] hard_memory,
    input wire [                               ROW_BITS-1:0] hard_row,
    input wire [                                        3:0] hard_mux,
    input wire [                                        6:0] hard_bit,
    input wire [                               COL_BITS-1:0] hard_column,
    input wire                                               hard_hist_row,
    input wire                                               hard_hist_col,

    // migration commands
    output wire                                                     mig_test_start,
    output wire                                                     mig_copy_start,
    output wire                                                     mig_window_start,
    output wire                                                     mig_check_start,
    output wire                                                     mig_abort,
    output wire                                                     mig_column,
    output wire [                                              2:0] mig_entry,
    output wire [((ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS)-1:0] mig_line,
    output wire [                                     ROW_BITS+3:0] mig_target_addr,
    output wire [                                              6:0] mig_target_bit,

    // captured segment
    output wire [         SPARE_ROWS-1:0] seg_row_en,
    output wire [SPARE_ROWS*ROW_BITS-1:0] seg_row_addr,
    output wire [         SPARE_COLS-1:0] seg_col_en,
    output wire [SPARE_COLS*COL_BITS-1:0] seg_col_addr,

    // migration status
    input wire                mig_test_done,
    input wire                mig_test_fail,
    input wire                mig_copy_done,
    input wire                mig_copy_abort,
    input wire [ROW_BITS+3:0] mig_copy_abort_addr,
    input wire                mig_window_drained,
    input wire                mig_check_done,
    input wire [         1:0] mig_check_class,

    // repair status
    output wire                                               repair_busy,
    output wire [                                        3:0] repair_phase,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] repair_memory,
    output wire [                                        3:0] result_code,
    output wire [                                        3:0] result_memory,
    output wire                                               result_column,
    output wire [                                        2:0] result_entry,
    output wire [                                        9:0] result_line,
    output wire                                               result_check_fail,
    output wire [       MEMORIES*(SPARE_ROWS+SPARE_COLS)-1:0] bad_spares,
    output wire                                               chain_request,
    output wire                                               chain_grant,
    output wire                                               init_busy,
    output wire                                               irq_init_done,

    // log entries
    output wire        alloc_log_valid,
    output wire [31:0] alloc_log_data,

    // repair chain
    output wire m_chain_shift,
    output wire m_chain_si,
    output wire m_chain_update,
    input  wire s_chain_so,
    output wire m_chain_request,
    input  wire s_chain_grant
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_scr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer LINE_BITS = (ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS;
  localparam integer ADDR_BITS = ROW_BITS + SCR_MUX_BITS;
  localparam integer FIELD = SCR_LINE_FIELD;
  localparam integer TABLE_MEMORIES = 16;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_REQUEST = 4'd1;
  localparam [3:0] ST_CAPTURE = 4'd2;
  localparam [3:0] ST_MATCH = 4'd3;
  localparam [3:0] ST_WEIGH = 4'd4;
  localparam [3:0] ST_DECIDE = 4'd5;
  localparam [3:0] ST_TEST = 4'd6;
  localparam [3:0] ST_COPY = 4'd7;
  localparam [3:0] ST_WINDOW = 4'd8;
  localparam [3:0] ST_CHECK = 4'd9;
  localparam [3:0] ST_FINISH = 4'd10;
  localparam [3:0] ST_RESTORE = 4'd11;
  localparam [3:0] ST_INIT_REQUEST = 4'd12;
  localparam [3:0] ST_INIT = 4'd13;

  // ------------------------------------------------------------ geometry tables
  // Indexed by the 4-bit memory field of a software request. Memories at and
  // above MEMORIES have no lines and are refused.
  function [TABLE_MEMORIES*16-1:0] rows_table;
    input integer unused;
    integer m;
    begin
      rows_table = {(TABLE_MEMORIES * 16) {1'b0}};
      for (m = 0; m < MEMORIES; m = m + 1) begin
        rows_table[m*16+:16] = MEM_ROWS[m*16+:16];
      end
    end
  endfunction

  function [TABLE_MEMORIES*16-1:0] columns_table;
    input integer unused;
    integer m;
    begin
      columns_table = {(TABLE_MEMORIES * 16) {1'b0}};
      for (m = 0; m < MEMORIES; m = m + 1) begin
        columns_table[m*16+:16] = {8'd0, MEM_WIDTH[m*8+:8]} << MEM_MUX_LOG2[m*4+:4];
      end
    end
  endfunction

  function [TABLE_MEMORIES*13-1:0] shape_table;
    input integer unused;
    integer m;
    begin
      shape_table = {(TABLE_MEMORIES * 13) {1'b0}};
      for (m = 0; m < MEMORIES; m = m + 1) begin
        shape_table[m*13+:13] = {MEM_INTERLEAVE[m], MEM_MUX_LOG2[m*4+:4], MEM_WIDTH[m*8+:8]};
      end
    end
  endfunction

  localparam [TABLE_MEMORIES*16-1:0] ROWS_TABLE = rows_table(0);
  localparam [TABLE_MEMORIES*16-1:0] COLUMNS_TABLE = columns_table(0);
  localparam [TABLE_MEMORIES*13-1:0] SHAPE_TABLE = shape_table(0);

  // ------------------------------------------------------------ state
  reg  [             3:0] state_reg;
  reg  [             3:0] state_next;
  reg                     request_reg;
  reg                     init_pending_reg;

  reg  [    MEM_BITS-1:0] memory_reg;
  reg  [             3:0] memory_field_reg;
  reg                     software_reg;
  reg                     kind_reg;
  reg  [             2:0] entry_reg;
  reg                     decided_reg;
  reg  [    ROW_BITS-1:0] row_line_reg;
  reg  [    COL_BITS-1:0] col_line_reg;
  reg  [       FIELD-1:0] request_line_reg;
  reg                     hist_row_reg;
  reg                     hist_col_reg;
  reg  [    ROW_BITS-1:0] target_row_reg;
  reg  [SCR_MUX_BITS-1:0] target_mux_reg;
  reg  [             6:0] target_bit_reg;

  reg                     copy_seen_reg;
  reg                     rotation_seen_reg;
  reg                     off_pending_reg;
  reg  [             2:0] abort_reason_reg;

  // registered command pulses
  reg                     capture_cmd_reg;
  reg                     write_cmd_reg;
  reg                     restore_cmd_reg;
  reg                     init_cmd_reg;
  reg                     test_start_reg;
  reg                     copy_start_reg;
  reg                     window_start_reg;
  reg                     check_start_reg;
  reg                     mig_abort_reg;
  reg                     init_done_reg;

  // results
  reg  [             3:0] result_code_reg;
  reg  [             3:0] result_memory_reg;
  reg                     result_column_reg;
  reg  [             2:0] result_entry_reg;
  reg  [       FIELD-1:0] result_line_reg;
  reg                     result_check_fail_reg;

  // ------------------------------------------------------------ chain master
  wire                    rotation_done;
  wire                    rotation_busy;
  // Read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  wire                    chain_lost;
  // verilator lint_on UNUSEDSIGNAL
  wire                    update_cmd = (state_reg == ST_WINDOW) && mig_window_drained;

  hb_scr_chain #(
      .SPARE_ROWS    (SPARE_ROWS),
      .SPARE_COLS    (SPARE_COLS),
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_chain (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_capture   (capture_cmd_reg),
      .cmd_write     (write_cmd_reg),
      .cmd_restore   (restore_cmd_reg),
      .cmd_init      (init_cmd_reg),
      .cmd_update    (update_cmd),
      .cmd_memory    (memory_reg),
      .cmd_column    (kind_reg),
      .cmd_entry     (entry_reg),
      .cmd_line      (mig_line),
      .rotation_busy (rotation_busy),
      .rotation_done (rotation_done),
      .grant_lost    (chain_lost),
      .seg_row_en    (seg_row_en),
      .seg_row_addr  (seg_row_addr),
      .seg_col_en    (seg_col_en),
      .seg_col_addr  (seg_col_addr),
      .m_chain_shift (m_chain_shift),
      .m_chain_si    (m_chain_si),
      .m_chain_update(m_chain_update),
      .s_chain_so    (s_chain_so),
      .s_chain_grant (s_chain_grant)
  );

  // ------------------------------------------------------------ policy
  reg        mark_bad;
  wire       choice_no_spare;
  wire       choice_refused;
  wire       choice_crossing;
  wire       choice_wanted_column;
  wire       choice_column;
  wire [2:0] choice_entry;

  hb_scr_policy #(
      .SPARE_ROWS    (SPARE_ROWS),
      .SPARE_COLS    (SPARE_COLS),
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_policy (
      .clk                 (clk),
      .rst_n               (rst_n),
      .memory              (memory_reg),
      .mark_bad            (mark_bad),
      .mark_column         (kind_reg),
      .mark_entry          (entry_reg),
      .bad_spares          (bad_spares),
      .software            (software_reg),
      .software_column     (kind_reg),
      .row_line            (row_line_reg),
      .col_line            (col_line_reg),
      .hist_row            (hist_row_reg),
      .hist_col            (hist_col_reg),
      .seg_row_en          (seg_row_en),
      .seg_row_addr        (seg_row_addr),
      .seg_col_en          (seg_col_en),
      .seg_col_addr        (seg_col_addr),
      .choice_no_spare     (choice_no_spare),
      .choice_refused      (choice_refused),
      .choice_crossing     (choice_crossing),
      .choice_wanted_column(choice_wanted_column),
      .choice_column       (choice_column),
      .choice_entry        (choice_entry)
  );

  // ------------------------------------------------------------ software request check
  wire [15:0] sw_rows = ROWS_TABLE[sw_memory*16+:16];
  wire [15:0] sw_columns = COLUMNS_TABLE[sw_memory*16+:16];
  wire [12:0] sw_shape = SHAPE_TABLE[sw_memory*13+:13];
  wire sw_interleave = sw_shape[12];
  wire [3:0] sw_mux_log2 = sw_shape[11:8];
  wire [7:0] sw_width = sw_shape[7:0];
  wire sw_memory_ok = ({28'd0, sw_memory} < MEMORIES);
  wire sw_line_ok = {6'd0, sw_line} < (sw_column ? sw_columns : sw_rows);
  wire sw_range_ok = sw_memory_ok && sw_line_ok;
  wire [SCR_MUX_BITS-1:0] sw_mux_mask = ~({SCR_MUX_BITS{1'b1}} << sw_mux_log2);
  // The top bits are dropped because a word bit index is below 128.
  // verilator lint_off UNUSEDSIGNAL
  wire [FIELD-1:0] sw_bit_field = sw_line >> sw_mux_log2;
  // verilator lint_on UNUSEDSIGNAL

  // ------------------------------------------------------------ column position
  // Without interleave the word holding column c is c / W, found by repeated
  // subtraction while the capture rotation runs.
  reg divide_busy_reg;
  reg [FIELD-1:0] remainder_reg;
  reg [7:0] divisor_reg;
  wire divide_step = divide_busy_reg && ({2'd0, divisor_reg} <= remainder_reg);

  // ------------------------------------------------------------ sequencer
  wire idle = (state_reg == ST_IDLE);
  wire take_init = idle && init_pending_reg;
  wire take_software = idle && !init_pending_reg && sw_valid;
  wire take_hard = idle && !init_pending_reg && !sw_valid && hard_valid && repair_enable;
  wire refuse_now = take_software && !(repair_enable && sw_range_ok);
  wire grant_lost = !s_chain_grant;
  wire strobe_lost = check_start_reg && !s_chain_grant;
  wire copy_ok = copy_seen_reg || mig_copy_done;
  wire rotation_ok = rotation_seen_reg || rotation_done;

  reg finish;
  reg [3:0] finish_code;
  reg push_first;
  reg [31:0] first_entry;
  reg push_second;
  reg abort_now;
  reg restore_now;
  reg [2:0] abort_reason;

  // ------------------------------------------------------------ log entries
  wire [FIELD-1:0] row_field = {{(FIELD - ROW_BITS) {1'b0}}, row_line_reg};
  wire [FIELD-1:0] col_field = {{(FIELD - COL_BITS) {1'b0}}, col_line_reg};
  wire [FIELD-1:0] line_field = software_reg ? request_line_reg : (kind_reg ? col_field : row_field);
  wire [FIELD-1:0] line_row = kind_reg ? {FIELD{1'b0}} : line_field;
  wire [FIELD-1:0] line_col = kind_reg ? line_field : {FIELD{1'b0}};
  wire [FIELD-1:0] sw_row = sw_column ? {FIELD{1'b0}} : sw_line;
  wire [FIELD-1:0] sw_col = sw_column ? sw_line : {FIELD{1'b0}};
  wire [FIELD-1:0] target_row_field = {{(FIELD - ROW_BITS) {1'b0}}, target_row_reg};
  wire [FIELD-1:0] target_mux_field = {{(FIELD - SCR_MUX_BITS) {1'b0}}, target_mux_reg};
  wire [FIELD-1:0] copy_row_field = {
    {(FIELD - ROW_BITS) {1'b0}}, mig_copy_abort_addr[ADDR_BITS-1:SCR_MUX_BITS]
  };
  wire [FIELD-1:0] copy_mux_field = {
    {(FIELD - SCR_MUX_BITS) {1'b0}}, mig_copy_abort_addr[SCR_MUX_BITS-1:0]
  };

  // An abort before the kind is chosen logs the hard cell itself.
  wire cell_known = !software_reg && !decided_reg;
  wire [FIELD-1:0] abort_row = cell_known ? row_field : line_row;
  wire [FIELD-1:0] abort_col = cell_known ? col_field : line_col;

  wire [2:0] sw_why = repair_enable ? WHY_OUT_OF_RANGE : WHY_REPAIR_OFF;
  // NO_SPARE flags: column wanted, crossing cell, software request
  wire [3:0] no_spare_detail = {choice_wanted_column, choice_crossing, software_reg, 1'b0};
  wire [FIELD-1:0] no_spare_row = software_reg ? line_row : row_field;
  wire [FIELD-1:0] no_spare_col = software_reg ? line_col : col_field;

  wire [31:0] refused_entry = {LOG_REFUSED, sw_memory, sw_row, sw_col, sw_column, sw_why};
  wire [31:0] exists_entry = {
    LOG_REFUSED, memory_field_reg, line_row, line_col, kind_reg, WHY_ENTRY_EXISTS
  };
  wire [31:0] no_spare_entry = {
    LOG_NO_SPARE, memory_field_reg, no_spare_row, no_spare_col, no_spare_detail
  };
  wire [31:0] spare_bad_entry = {
    LOG_SPARE_BAD, memory_field_reg, line_row, line_col, kind_reg, entry_reg
  };
  wire [31:0] uncorr_entry = {
    LOG_UNCORR, memory_field_reg, copy_row_field, copy_mux_field, 4'b0010
  };
  wire [31:0] repair_entry = {
    LOG_REPAIR, memory_field_reg, line_row, line_col, kind_reg, entry_reg
  };
  wire [31:0] check_fail_entry = {
    LOG_CHECK_FAIL, memory_field_reg, target_row_field, target_mux_field, 2'b00, mig_check_class
  };
  wire [31:0] abort_entry = {
    LOG_ABORT, memory_field_reg, abort_row, abort_col, kind_reg && !cell_known, abort_reason
  };

  // ------------------------------------------------------------ next state
  always @* begin
    state_next   = state_reg;
    finish       = 1'b0;
    finish_code  = RESULT_NONE;
    push_first   = 1'b0;
    first_entry  = 32'd0;
    push_second  = 1'b0;
    abort_now    = 1'b0;
    restore_now  = 1'b0;
    abort_reason = 3'd0;
    mark_bad     = 1'b0;

    case (state_reg)
      ST_IDLE: begin
        if (take_init) begin
          state_next = ST_INIT_REQUEST;
        end else if (refuse_now) begin
          push_first  = 1'b1;
          first_entry = refused_entry;
        end else if (take_software || take_hard) begin
          state_next = ST_REQUEST;
        end
      end

      ST_REQUEST: begin
        if (!repair_enable) begin
          abort_now    = 1'b1;
          abort_reason = WHY_REPAIR_OFF;
        end else if (s_chain_grant) begin
          state_next = ST_CAPTURE;
        end
      end

      // Repair off waits for the end of the capture rotation to avoid
      // releasing the ring out of step.
      ST_CAPTURE: begin
        if (grant_lost) begin
          abort_now    = 1'b1;
          abort_reason = WHY_GRANT_LOST;
        end else if (rotation_done && (off_pending_reg || !repair_enable)) begin
          abort_now    = 1'b1;
          abort_reason = WHY_REPAIR_OFF;
        end else if (rotation_done) begin
          state_next = ST_MATCH;
        end
      end

      ST_MATCH: begin
        if (grant_lost) begin
          abort_now    = 1'b1;
          abort_reason = WHY_GRANT_LOST;
        end else if (!repair_enable) begin
          abort_now    = 1'b1;
          abort_reason = WHY_REPAIR_OFF;
        end else if (!divide_busy_reg) begin
          state_next = ST_WEIGH;
        end
      end

      ST_WEIGH: begin
        if (grant_lost) begin
          abort_now    = 1'b1;
          abort_reason = WHY_GRANT_LOST;
        end else if (!repair_enable) begin
          abort_now    = 1'b1;
          abort_reason = WHY_REPAIR_OFF;
        end else begin
          state_next = ST_DECIDE;
        end
      end

      ST_DECIDE: begin
        if (grant_lost) begin
          abort_now    = 1'b1;
          abort_reason = WHY_GRANT_LOST;
        end else if (!repair_enable) begin
          abort_now    = 1'b1;
          abort_reason = WHY_REPAIR_OFF;
        end else if (choice_refused) begin
          finish      = 1'b1;
          finish_code = RESULT_REFUSED;
          push_first  = 1'b1;
          first_entry = exists_entry;
        end else if (choice_no_spare) begin
          finish      = 1'b1;
          finish_code = RESULT_NO_SPARE;
          push_first  = 1'b1;
          first_entry = no_spare_entry;
        end else begin
          state_next = ST_TEST;
        end
      end

      ST_TEST: begin
        if (grant_lost) begin
          abort_now    = 1'b1;
          abort_reason = WHY_GRANT_LOST;
        end else if (!repair_enable) begin
          abort_now    = 1'b1;
          abort_reason = WHY_REPAIR_OFF;
        end else if (mig_test_done && mig_test_fail) begin
          state_next  = ST_MATCH;
          mark_bad    = 1'b1;
          push_first  = 1'b1;
          first_entry = spare_bad_entry;
        end else if (mig_test_done) begin
          state_next = ST_COPY;
        end
      end

      ST_COPY: begin
        if (grant_lost) begin
          abort_now    = 1'b1;
          abort_reason = WHY_GRANT_LOST;
        end else if (mig_copy_abort) begin
          restore_now  = 1'b1;
          abort_reason = WHY_COPY_UNCORR;
          push_first   = 1'b1;
          first_entry  = uncorr_entry;
        end else if (!repair_enable) begin
          restore_now  = 1'b1;
          abort_reason = WHY_REPAIR_OFF;
        end else if (copy_ok && rotation_ok) begin
          state_next = ST_WINDOW;
        end
      end

      // An abort is ignored once the queue has drained, because the strobe
      // follows in the next cycle.
      ST_WINDOW: begin
        if (mig_window_drained) begin
          state_next = ST_CHECK;
        end else if (grant_lost) begin
          abort_now    = 1'b1;
          abort_reason = WHY_GRANT_LOST;
        end else if (!repair_enable) begin
          restore_now  = 1'b1;
          abort_reason = WHY_REPAIR_OFF;
        end
      end

      ST_CHECK: begin
        if (strobe_lost) begin
          abort_now    = 1'b1;
          abort_reason = WHY_GRANT_LOST;
        end else if (mig_check_done) begin
          finish      = 1'b1;
          finish_code = RESULT_REPAIRED;
          push_first  = 1'b1;
          first_entry = repair_entry;
          push_second = (mig_check_class != CLS_CLEAN);
        end
      end

      ST_FINISH: begin
        if (grant_lost) begin
          abort_now    = 1'b1;
          abort_reason = WHY_GRANT_LOST;
        end else if (rotation_done) begin
          state_next = ST_RESTORE;
        end
      end

      ST_RESTORE: begin
        if (grant_lost) begin
          abort_now    = 1'b1;
          abort_reason = WHY_GRANT_LOST;
        end else if (rotation_done) begin
          abort_now    = 1'b1;
          abort_reason = abort_reason_reg;
        end
      end

      ST_INIT_REQUEST: begin
        if (s_chain_grant) begin
          state_next = ST_INIT;
        end
      end

      ST_INIT: begin
        if (grant_lost || rotation_done) begin
          state_next = ST_IDLE;
        end
      end

      default: state_next = ST_IDLE;
    endcase

    // A write rotation in flight is finished before the restore.
    if (restore_now) begin
      state_next = (write_cmd_reg || rotation_busy) ? ST_FINISH : ST_RESTORE;
    end

    if (abort_now) begin
      finish      = 1'b1;
      finish_code = RESULT_ABORTED;
      push_first  = 1'b1;
      first_entry = abort_entry;
    end

    if (finish) begin
      state_next = ST_IDLE;
    end
  end

  wire stop_migration = (abort_now || restore_now) && (state_reg != ST_REQUEST)
                      && (state_reg != ST_CAPTURE) && (state_reg != ST_FINISH)
                      && (state_reg != ST_RESTORE);

  // ------------------------------------------------------------ control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= ST_IDLE;
      request_reg       <= 1'b0;
      init_pending_reg  <= 1'b0;
      capture_cmd_reg   <= 1'b0;
      write_cmd_reg     <= 1'b0;
      restore_cmd_reg   <= 1'b0;
      init_cmd_reg      <= 1'b0;
      test_start_reg    <= 1'b0;
      copy_start_reg    <= 1'b0;
      window_start_reg  <= 1'b0;
      check_start_reg   <= 1'b0;
      mig_abort_reg     <= 1'b0;
      init_done_reg     <= 1'b0;
      divide_busy_reg   <= 1'b0;
      copy_seen_reg     <= 1'b0;
      rotation_seen_reg <= 1'b0;
      off_pending_reg   <= 1'b0;
      abort_reason_reg  <= 3'd0;
    end else begin
      state_reg   <= state_next;
      request_reg <= (state_next != ST_IDLE);

      if (init_start) begin
        init_pending_reg <= 1'b1;
      end else if (take_init) begin
        init_pending_reg <= 1'b0;
      end

      capture_cmd_reg  <= (state_reg == ST_REQUEST) && (state_next == ST_CAPTURE);
      write_cmd_reg    <= (state_reg == ST_TEST) && (state_next == ST_COPY);
      restore_cmd_reg  <= (state_next == ST_RESTORE) && (state_reg != ST_RESTORE);
      init_cmd_reg     <= (state_reg == ST_INIT_REQUEST) && (state_next == ST_INIT);
      test_start_reg   <= (state_reg == ST_DECIDE) && (state_next == ST_TEST);
      copy_start_reg   <= (state_reg == ST_TEST) && (state_next == ST_COPY);
      window_start_reg <= (state_reg == ST_COPY) && (state_next == ST_WINDOW);
      check_start_reg  <= (state_reg == ST_WINDOW) && (state_next == ST_CHECK);
      mig_abort_reg    <= stop_migration;
      init_done_reg    <= (state_reg == ST_INIT) && !grant_lost && rotation_done;

      if (state_reg != ST_COPY) begin
        copy_seen_reg     <= 1'b0;
        rotation_seen_reg <= 1'b0;
      end else begin
        copy_seen_reg     <= copy_ok;
        rotation_seen_reg <= rotation_ok;
      end

      if (state_reg == ST_IDLE) begin
        off_pending_reg <= 1'b0;
      end else if (state_reg == ST_CAPTURE && !repair_enable) begin
        off_pending_reg <= 1'b1;
      end

      if (state_reg == ST_IDLE) begin
        abort_reason_reg <= 3'd0;
      end else if (restore_now) begin
        abort_reason_reg <= abort_reason;
      end

      if (take_software || take_hard) begin
        divide_busy_reg <= take_software && !refuse_now && sw_column && !sw_interleave;
      end else if (!divide_step) begin
        divide_busy_reg <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------ repair identity
  always @(posedge clk) begin
    if (!rst_n) begin
      memory_reg       <= {MEM_BITS{1'b0}};
      memory_field_reg <= 4'd0;
      software_reg     <= 1'b0;
      kind_reg         <= 1'b0;
      entry_reg        <= 3'd0;
      decided_reg      <= 1'b0;
    end else if (take_software) begin
      memory_reg       <= sw_memory[MEM_BITS-1:0];
      memory_field_reg <= sw_memory;
      software_reg     <= 1'b1;
      kind_reg         <= sw_column;
      entry_reg        <= 3'd0;
      decided_reg      <= 1'b0;
    end else if (take_hard) begin
      memory_reg       <= hard_memory;
      memory_field_reg <= {{(4 - MEM_BITS) {1'b0}}, hard_memory};
      software_reg     <= 1'b0;
      kind_reg         <= 1'b0;
      entry_reg        <= 3'd0;
      decided_reg      <= 1'b0;
    end else if (state_reg == ST_DECIDE && state_next == ST_TEST) begin
      kind_reg    <= choice_column;
      entry_reg   <= choice_entry;
      decided_reg <= 1'b1;
    end
  end

  // ------------------------------------------------------------ request record
  always @(posedge clk) begin
    if (take_software) begin
      row_line_reg <= sw_line[ROW_BITS-1:0];
      col_line_reg <= sw_line[COL_BITS-1:0];
      request_line_reg <= sw_line;
      hist_row_reg <= 1'b0;
      hist_col_reg <= 1'b0;
      target_row_reg <= sw_column ? {ROW_BITS{1'b0}} : sw_line[ROW_BITS-1:0];
      target_mux_reg   <= (sw_column && sw_interleave) ? sw_line[SCR_MUX_BITS-1:0] & sw_mux_mask
                                                       : {SCR_MUX_BITS{1'b0}};
      target_bit_reg <= sw_bit_field[6:0];
      remainder_reg <= sw_line;
      divisor_reg <= sw_width;
    end else if (take_hard) begin
      row_line_reg     <= hard_row;
      col_line_reg     <= hard_column;
      request_line_reg <= {FIELD{1'b0}};
      hist_row_reg     <= hard_hist_row;
      hist_col_reg     <= hard_hist_col;
      target_row_reg   <= hard_row;
      target_mux_reg   <= hard_mux;
      target_bit_reg   <= hard_bit;
    end else if (divide_step) begin
      remainder_reg  <= remainder_reg - {2'd0, divisor_reg};
      target_mux_reg <= target_mux_reg + 1'b1;
    end else if (divide_busy_reg) begin
      target_bit_reg <= remainder_reg[6:0];
    end
  end

  // ------------------------------------------------------------ results
  // A hard cell without a spare reports the kind it wanted.
  wire             result_column_next = (finish_code == RESULT_NO_SPARE && !software_reg)
                                      ? choice_wanted_column : kind_reg;
  wire [FIELD-1:0] result_line_next = software_reg ? request_line_reg
                                    : (result_column_next ? col_field : row_field);

  always @(posedge clk) begin
    if (!rst_n) begin
      result_code_reg       <= RESULT_NONE;
      result_memory_reg     <= 4'd0;
      result_column_reg     <= 1'b0;
      result_entry_reg      <= 3'd0;
      result_line_reg       <= {FIELD{1'b0}};
      result_check_fail_reg <= 1'b0;
    end else if (refuse_now) begin
      result_code_reg       <= RESULT_REFUSED;
      result_memory_reg     <= sw_memory;
      result_column_reg     <= sw_column;
      result_entry_reg      <= 3'd0;
      result_line_reg       <= sw_line;
      result_check_fail_reg <= 1'b0;
    end else if (finish) begin
      result_code_reg       <= finish_code;
      result_memory_reg     <= memory_field_reg;
      result_column_reg     <= result_column_next;
      result_entry_reg      <= decided_reg ? entry_reg : 3'd0;
      result_line_reg       <= result_line_next;
      result_check_fail_reg <= (finish_code == RESULT_REPAIRED) && (mig_check_class != CLS_CLEAN);
    end
  end

  // ------------------------------------------------------------ log queue
  localparam integer LOG_QUEUE_DEPTH = 2;

  reg  [LOG_QUEUE_DEPTH*32-1:0] log_queue_reg;
  reg  [                   1:0] log_count_reg;
  reg                           log_valid_reg;
  reg  [                  31:0] log_data_reg;

  // Entries leave at most every other cycle, because the log unit buffers
  // only one entry of this unit behind a write of the fix unit.
  wire                          log_pop = (log_count_reg != 2'd0) && !log_valid_reg;

  reg  [LOG_QUEUE_DEPTH*32-1:0] log_queue_next;
  reg  [                   1:0] log_count_next;

  always @* begin
    log_queue_next = log_queue_reg;
    log_count_next = log_count_reg;

    if (log_pop) begin
      log_queue_next = {32'd0, log_queue_reg[LOG_QUEUE_DEPTH*32-1:32]};
      log_count_next = log_count_reg - 2'd1;
    end

    if (push_first) begin
      log_queue_next[log_count_next[0]*32+:32] = first_entry;
      log_count_next                           = log_count_next + 2'd1;
    end

    if (push_second) begin
      log_queue_next[log_count_next[0]*32+:32] = check_fail_entry;
      log_count_next                           = log_count_next + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      log_count_reg <= 2'd0;
      log_valid_reg <= 1'b0;
    end else begin
      log_count_reg <= log_count_next;
      log_valid_reg <= log_pop;
    end
  end

  always @(posedge clk) begin
    log_queue_reg <= log_queue_next;
    if (log_pop) begin
      log_data_reg <= log_queue_reg[31:0];
    end
  end

  // ------------------------------------------------------------ outputs
  wire [LINE_BITS-1:0] row_line_wide = {{(LINE_BITS - ROW_BITS) {1'b0}}, row_line_reg};
  wire [LINE_BITS-1:0] col_line_wide = {{(LINE_BITS - COL_BITS) {1'b0}}, col_line_reg};
  wire                 init_phase = (state_reg == ST_INIT_REQUEST) || (state_reg == ST_INIT);

  assign sw_accept         = take_software && rst_n;

  assign mig_test_start    = test_start_reg;
  assign mig_copy_start    = copy_start_reg;
  assign mig_window_start  = window_start_reg;
  assign mig_check_start   = check_start_reg;
  assign mig_abort         = mig_abort_reg;
  assign mig_column        = kind_reg;
  assign mig_entry         = entry_reg;
  assign mig_line          = kind_reg ? col_line_wide : row_line_wide;
  assign mig_target_addr   = {target_row_reg, target_mux_reg};
  assign mig_target_bit    = target_bit_reg;

  assign repair_busy       = !idle && !init_phase;
  assign repair_memory     = memory_reg;
  assign result_code       = result_code_reg;
  assign result_memory     = result_memory_reg;
  assign result_column     = result_column_reg;
  assign result_entry      = result_entry_reg;
  assign result_line       = result_line_reg;
  assign result_check_fail = result_check_fail_reg;
  assign chain_request     = request_reg;
  assign chain_grant       = s_chain_grant;
  assign init_busy         = init_pending_reg || init_phase;
  assign irq_init_done     = init_done_reg;

  assign alloc_log_valid   = log_valid_reg;
  assign alloc_log_data    = log_data_reg;
  assign m_chain_request   = request_reg && rst_n;

  reg [3:0] phase;

  always @* begin
    case (state_reg)
      ST_REQUEST:                    phase = PHASE_REQUEST;
      ST_CAPTURE:                    phase = PHASE_CAPTURE;
      ST_MATCH, ST_WEIGH, ST_DECIDE: phase = PHASE_DECIDE;
      ST_TEST:                       phase = PHASE_TEST;
      ST_COPY:                       phase = PHASE_COPY;
      ST_WINDOW:                     phase = PHASE_WINDOW;
      ST_CHECK:                      phase = PHASE_CHECK;
      ST_FINISH, ST_RESTORE:         phase = PHASE_RESTORE;
      ST_INIT_REQUEST, ST_INIT:      phase = PHASE_INIT;
      default:                       phase = PHASE_IDLE;
    endcase
  end

  assign repair_phase = phase;

endmodule

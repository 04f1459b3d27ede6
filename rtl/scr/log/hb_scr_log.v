// =============================================================================
// hb_scr_log.v : corrected-error log FIFO and event counters
// =============================================================================

module hb_scr_log #(
    parameter integer LOG_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // entries
    input wire        fix_log_valid,
    input wire [31:0] fix_log_data,
    input wire        alloc_log_valid,
    input wire [31:0] alloc_log_data,

    // register side
    input  wire        log_pop,
    input  wire        clear,
    output wire [ 7:0] log_count,
    output wire [31:0] log_head,

    // events counted without an entry
    input wire [1:0] fix_cancel,
    input wire       fix_drop,
    input wire       event_drop,
    input wire       pass_done,

    // counters
    output wire [15:0] soft_count,
    output wire [15:0] hard_count,
    output wire [15:0] uncorr_count,
    output wire [15:0] repair_count,
    output wire [15:0] cancel_count,
    output wire [15:0] fix_drop_count,
    output wire [15:0] event_drop_count,
    output wire [15:0] log_drop_count,
    output wire [15:0] pass_count,

    // interrupt events
    output wire irq_uncorr,
    output wire irq_hard,
    output wire irq_repaired,
    output wire irq_repair_fail,
    output wire irq_drop,
    output wire irq_spare_bad
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_scr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer POINTER_BITS = $clog2(LOG_DEPTH);
  localparam integer FILL_BITS = $clog2(LOG_DEPTH + 1);
  localparam integer COUNTERS = 9;
  localparam integer STEP_BITS = 2;
  localparam [FILL_BITS-1:0] DEPTH_CODE = LOG_DEPTH[FILL_BITS-1:0];
  localparam integer LAST = LOG_DEPTH - 1;
  localparam [POINTER_BITS-1:0] LAST_CODE = LAST[POINTER_BITS-1:0];

  // counter order
  localparam integer C_SOFT = 0;
  localparam integer C_HARD = 1;
  localparam integer C_UNCORR = 2;
  localparam integer C_REPAIR = 3;
  localparam integer C_CANCEL = 4;
  localparam integer C_FIX_DROP = 5;
  localparam integer C_EVENT_DROP = 6;
  localparam integer C_LOG_DROP = 7;
  localparam integer C_PASS = 8;

  function [POINTER_BITS-1:0] advance;
    input [POINTER_BITS-1:0] pointer;
    begin
      advance = (pointer == LAST_CODE) ? {POINTER_BITS{1'b0}} : pointer + 1'b1;
    end
  endfunction

  // ------------------------------------------------------------ alloc buffer
  // An alloc entry that meets a fix entry waits here one cycle and then goes
  // in ahead of that cycle's own entries, which keeps arrival order.
  reg        buffer_valid_reg;
  reg [31:0] buffer_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_valid_reg <= 1'b0;
    end else begin
      buffer_valid_reg <= alloc_log_valid && fix_log_valid;
    end
  end

  always @(posedge clk) begin
    if (alloc_log_valid && fix_log_valid) begin
      buffer_data_reg <= alloc_log_data;
    end
  end

  // ------------------------------------------------------------ write order
  wire alloc_direct = alloc_log_valid && !fix_log_valid;
  wire first_valid = buffer_valid_reg || fix_log_valid || alloc_direct;
  wire [31:0] first_data = buffer_valid_reg ? buffer_data_reg :
      (fix_log_valid ? fix_log_data : alloc_log_data);
  wire second_valid = buffer_valid_reg && (fix_log_valid || alloc_direct);
  wire [31:0] second_data = fix_log_valid ? fix_log_data : alloc_log_data;

  // ------------------------------------------------------------ FIFO state
  reg [FILL_BITS-1:0] fill_reg;
  reg [POINTER_BITS-1:0] write_reg;
  reg [POINTER_BITS-1:0] read_reg;

  // A pop in the same cycle does not make room, so the full test depends on
  // fill_reg alone.
  wire [FILL_BITS-1:0] space = DEPTH_CODE - fill_reg;
  wire take_first = first_valid && (space != {FILL_BITS{1'b0}});
  wire take_second = second_valid && (space > {{(FILL_BITS - 1) {1'b0}}, 1'b1});
  wire drop_first = first_valid && !take_first;
  wire drop_second = second_valid && !take_second;
  wire empty = (fill_reg == {FILL_BITS{1'b0}});
  wire pop = log_pop && !empty;

  wire [POINTER_BITS-1:0] write_next1 = advance(write_reg);
  wire [POINTER_BITS-1:0] write_next2 = advance(write_next1);

  wire [FILL_BITS-1:0] added = {{(FILL_BITS - 1) {1'b0}}, take_first} +
      {{(FILL_BITS - 1) {1'b0}}, take_second};
  wire [FILL_BITS-1:0] fill_added = fill_reg + added;

  // The pop comes from the APB setup decode, so it only selects.
  wire [FILL_BITS-1:0] fill_next = pop ? fill_added - 1'b1 : fill_added;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg  <= {FILL_BITS{1'b0}};
      write_reg <= {POINTER_BITS{1'b0}};
      read_reg  <= {POINTER_BITS{1'b0}};
    end else begin
      fill_reg <= fill_next;
      if (take_second) begin
        write_reg <= write_next2;
      end else if (take_first) begin
        write_reg <= write_next1;
      end
      if (pop) begin
        read_reg <= advance(read_reg);
      end
    end
  end

  // ------------------------------------------------------------ storage
  wire [31:0] head_data;

  hb_scr_log_ram #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(32)
  ) u_ram (
      .clk        (clk),
      .write0     (take_first),
      .write0_addr(write_reg),
      .write0_data(first_data),
      .write1     (take_second),
      .write1_addr(write_next1),
      .write1_data(second_data),
      .read_addr  (read_reg),
      .read_data  (head_data)
  );

  assign log_head  = empty ? 32'd0 : head_data;
  assign log_count = {{(8 - FILL_BITS) {1'b0}}, fill_reg};

  // ------------------------------------------------------------ entry types
  // Findings are counted as they arrive, so an entry dropped for a full FIFO
  // is still counted.
  wire [3:0] fix_type = fix_log_data[LOG_TYPE_LSB+:4];
  wire [3:0] alloc_type = alloc_log_data[LOG_TYPE_LSB+:4];

  function [STEP_BITS-1:0] arrivals;
    input [3:0] kind;
    begin
      arrivals = {1'b0, fix_log_valid && (fix_type == kind)} +
          {1'b0, alloc_log_valid && (alloc_type == kind)};
    end
  endfunction

  wire [STEP_BITS-1:0] soft_step = arrivals(LOG_SOFT);
  wire [STEP_BITS-1:0] hard_step = arrivals(LOG_HARD);
  wire [STEP_BITS-1:0] uncorr_step = arrivals(LOG_UNCORR);
  wire [STEP_BITS-1:0] repair_step = arrivals(LOG_REPAIR);
  wire [STEP_BITS-1:0] log_drop_step = {1'b0, drop_first} + {1'b0, drop_second};
  wire repair_fail = (arrivals(
      LOG_NO_SPARE
  ) != 2'd0) || (arrivals(
      LOG_REFUSED
  ) != 2'd0) || (arrivals(
      LOG_ABORT
  ) != 2'd0);
  wire spare_bad = (arrivals(LOG_SPARE_BAD) != 2'd0);

  // ------------------------------------------------------------ counters
  wire [COUNTERS*STEP_BITS-1:0] steps;
  wire [COUNTERS*16-1:0] values;

  assign steps[C_SOFT*STEP_BITS+:STEP_BITS]       = soft_step;
  assign steps[C_HARD*STEP_BITS+:STEP_BITS]       = hard_step;
  assign steps[C_UNCORR*STEP_BITS+:STEP_BITS]     = uncorr_step;
  assign steps[C_REPAIR*STEP_BITS+:STEP_BITS]     = repair_step;
  assign steps[C_CANCEL*STEP_BITS+:STEP_BITS]     = fix_cancel;
  assign steps[C_FIX_DROP*STEP_BITS+:STEP_BITS]   = {1'b0, fix_drop};
  assign steps[C_EVENT_DROP*STEP_BITS+:STEP_BITS] = {1'b0, event_drop};
  assign steps[C_LOG_DROP*STEP_BITS+:STEP_BITS]   = log_drop_step;
  assign steps[C_PASS*STEP_BITS+:STEP_BITS]       = {1'b0, pass_done};

  hb_scr_counters #(
      .COUNTERS  (COUNTERS),
      .STEP_BITS (STEP_BITS),
      .COUNT_BITS(SCR_COUNT_BITS)
  ) u_counters (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .steps (steps),
      .values(values)
  );

  assign soft_count       = values[C_SOFT*16+:16];
  assign hard_count       = values[C_HARD*16+:16];
  assign uncorr_count     = values[C_UNCORR*16+:16];
  assign repair_count     = values[C_REPAIR*16+:16];
  assign cancel_count     = values[C_CANCEL*16+:16];
  assign fix_drop_count   = values[C_FIX_DROP*16+:16];
  assign event_drop_count = values[C_EVENT_DROP*16+:16];
  assign log_drop_count   = values[C_LOG_DROP*16+:16];
  assign pass_count       = values[C_PASS*16+:16];

  // ------------------------------------------------------------ interrupt events
  reg uncorr_reg;
  reg hard_reg;
  reg repaired_reg;
  reg repair_fail_reg;
  reg drop_reg;
  reg spare_bad_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      uncorr_reg      <= 1'b0;
      hard_reg        <= 1'b0;
      repaired_reg    <= 1'b0;
      repair_fail_reg <= 1'b0;
      drop_reg        <= 1'b0;
      spare_bad_reg   <= 1'b0;
    end else begin
      uncorr_reg      <= (uncorr_step != 2'd0);
      hard_reg        <= (hard_step != 2'd0);
      repaired_reg    <= (repair_step != 2'd0);
      repair_fail_reg <= repair_fail;
      drop_reg        <= drop_first || drop_second || event_drop;
      spare_bad_reg   <= spare_bad;
    end
  end

  assign irq_uncorr      = uncorr_reg;
  assign irq_hard        = hard_reg;
  assign irq_repaired    = repaired_reg;
  assign irq_repair_fail = repair_fail_reg;
  assign irq_drop        = drop_reg;
  assign irq_spare_bad   = spare_bad_reg;

endmodule

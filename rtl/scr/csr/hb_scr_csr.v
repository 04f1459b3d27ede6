// =============================================================================
// hb_scr_csr.v : scrub engine APB4 registers and interrupt
// =============================================================================

module hb_scr_csr #(
    parameter integer MEMORIES   = 16,
    parameter integer SPARE_ROWS = 5,
    parameter integer SPARE_COLS = 5,
    parameter integer ROW_BITS   = 10
) (
    input wire clk,
    input wire rst_n,

    // APB slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [31:0] s_apb_pwdata,
    // The byte lanes, PPROT and the byte offset are ignored by definition.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [11:0] s_apb_paddr,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    // engine control
    output wire                scrub_enable,
    output wire                repair_enable,
    output wire                init_start,
    output wire                clear,
    output wire [        15:0] rate,
    output wire [        15:0] steal,
    output wire [MEMORIES-1:0] mem_enable,
    output wire                log_pop,

    // software repair request
    output wire       sw_valid,
    output wire [3:0] sw_memory,
    output wire       sw_column,
    output wire [9:0] sw_line,
    input  wire       sw_accept,

    // walk status
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] walk_memory,
    input wire [                             ROW_BITS+4-1:0] walk_addr,

    // repair status
    input wire                                               repair_busy,
    input wire [                                        3:0] repair_phase,
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] repair_memory,
    input wire [                                        3:0] result_code,
    input wire [                                        3:0] result_memory,
    input wire                                               result_column,
    input wire [                                        2:0] result_entry,
    input wire [                                        9:0] result_line,
    input wire                                               result_check_fail,
    input wire [       MEMORIES*(SPARE_ROWS+SPARE_COLS)-1:0] bad_spares,

    // chain status
    input wire chain_request,
    input wire chain_grant,
    input wire init_busy,

    // log and counters
    input wire [ 7:0] log_count,
    input wire [31:0] log_head,
    input wire [15:0] soft_count,
    input wire [15:0] hard_count,
    input wire [15:0] uncorr_count,
    input wire [15:0] repair_count,
    input wire [15:0] cancel_count,
    input wire [15:0] fix_drop_count,
    input wire [15:0] event_drop_count,
    input wire [15:0] log_drop_count,
    input wire [15:0] pass_count,

    // interrupt events
    input wire irq_uncorr,
    input wire irq_hard,
    input wire irq_repaired,
    input wire irq_repair_fail,
    input wire irq_drop,
    input wire irq_pass,
    input wire irq_init_done,
    input wire irq_spare_bad
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_scr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer ADDR_BITS = ROW_BITS + SCR_MUX_BITS;
  localparam integer SPARES = SPARE_ROWS + SPARE_COLS;
  localparam integer INDEX_BITS = 10;
  localparam [INDEX_BITS-1:0] BAD_FIRST = SCR_REG_BAD_SPARES[11:2];
  localparam integer BAD_LAST = {22'd0, BAD_FIRST} + MEMORIES - 1;
  localparam [INDEX_BITS-1:0] BAD_LAST_CODE = BAD_LAST[INDEX_BITS-1:0];

  // ------------------------------------------------------------ fields
  localparam integer STATUS_WALK_ACTIVE = 0;
  localparam integer STATUS_REPAIR_BUSY = 1;
  localparam integer STATUS_CHAIN_REQUEST = 2;
  localparam integer STATUS_CHAIN_GRANT = 3;
  localparam integer STATUS_INIT_BUSY = 4;
  localparam integer STATUS_SW_PENDING = 5;
  localparam integer STATUS_LOG_NONEMPTY = 6;
  localparam integer STATUS_PHASE_LSB = 8;
  localparam integer STATUS_MEMORY_LSB = 12;
  localparam integer REQ_MEMORY_LSB = 0;
  localparam integer REQ_COLUMN = 4;
  localparam integer REQ_LINE_LSB = 16;
  localparam integer REQ_GO = 31;
  localparam integer RESULT_CODE_LSB = 0;
  localparam integer RESULT_MEMORY_LSB = 4;
  localparam integer RESULT_COLUMN = 8;
  localparam integer RESULT_ENTRY_LSB = 9;
  localparam integer RESULT_LINE_LSB = 16;
  localparam integer RESULT_CHECK_FAIL = 31;
  localparam integer POSITION_ADDR_LSB = 16;
  localparam integer BAD_COLS_LSB = 8;

  // ------------------------------------------------------------ registers
  reg                   pready_reg;
  reg                   pslverr_reg;
  reg  [          31:0] prdata_reg;
  reg                   scrub_enable_reg;
  reg                   repair_enable_reg;
  reg  [          15:0] rate_reg;
  reg  [          15:0] steal_reg;
  reg  [  MEMORIES-1:0] mem_enable_reg;
  reg  [  IRQ_BITS-1:0] irq_status_reg;
  reg  [  IRQ_BITS-1:0] irq_enable_reg;
  reg                   irq_reg;
  reg                   sw_pending_reg;
  reg                   sw_running_reg;
  reg  [           3:0] sw_memory_reg;
  reg                   sw_column_reg;
  reg  [           9:0] sw_line_reg;

  // ------------------------------------------------------------ decode
  // The response is set up in the setup phase so that PRDATA and PSLVERR
  // leave flops. An access phase met with PREADY low (reset released under
  // it) is set up in that cycle instead.
  wire                  setup = s_apb_psel && (!s_apb_penable || !pready_reg);
  wire                  access_end = s_apb_psel && s_apb_penable && pready_reg;

  wire [INDEX_BITS-1:0] index = s_apb_paddr[11:2];
  wire                  hit_ctrl = (index == SCR_REG_CTRL[11:2]);
  wire                  hit_rate = (index == SCR_REG_RATE[11:2]);
  wire                  hit_steal = (index == SCR_REG_STEAL[11:2]);
  wire                  hit_mem_enable = (index == SCR_REG_MEM_ENABLE[11:2]);
  wire                  hit_irq_status = (index == SCR_REG_IRQ_STATUS[11:2]);
  wire                  hit_irq_enable = (index == SCR_REG_IRQ_ENABLE[11:2]);
  wire                  hit_log_data = (index == SCR_REG_LOG_DATA[11:2]);
  wire                  hit_repair_req = (index == SCR_REG_REPAIR_REQ[11:2]);
  wire                  hit_bad_spares = (index >= BAD_FIRST) && (index <= BAD_LAST_CODE);
  wire                  hit_any = (index <= SCR_REG_WALK_POSITION[11:2]) || hit_bad_spares;

  wire                  write = setup && s_apb_pwrite && hit_any;
  wire                  read = setup && !s_apb_pwrite && hit_any;

  // ------------------------------------------------------------ read mux
  wire                  go_busy = sw_pending_reg || sw_running_reg;
  // BAD_SPARES starts on a 32-word boundary, so the low index bits give the
  // memory.
  wire [  MEM_BITS-1:0] bad_memory = index[MEM_BITS-1:0];
  wire [    SPARES-1:0] bad_bits = bad_spares[bad_memory*SPARES+:SPARES];
  reg  [          31:0] read_data;

  always @* begin
    read_data = 32'd0;
    case ({
      index[INDEX_BITS-1:0], 2'b00
    })
      SCR_REG_ID:           read_data = SCR_ID_VALUE;
      SCR_REG_CTRL: begin
        read_data[CTRL_SCRUB_EN]  = scrub_enable_reg;
        read_data[CTRL_REPAIR_EN] = repair_enable_reg;
      end
      SCR_REG_STATUS: begin
        read_data[STATUS_WALK_ACTIVE]          = scrub_enable_reg && (|mem_enable_reg);
        read_data[STATUS_REPAIR_BUSY]          = repair_busy;
        read_data[STATUS_CHAIN_REQUEST]        = chain_request;
        read_data[STATUS_CHAIN_GRANT]          = chain_grant;
        read_data[STATUS_INIT_BUSY]            = init_busy;
        read_data[STATUS_SW_PENDING]           = go_busy;
        read_data[STATUS_LOG_NONEMPTY]         = (log_count != 8'd0);
        read_data[STATUS_PHASE_LSB+:4]         = repair_phase;
        read_data[STATUS_MEMORY_LSB+:MEM_BITS] = repair_memory;
      end
      SCR_REG_RATE:         read_data[15:0] = rate_reg;
      SCR_REG_STEAL:        read_data[15:0] = steal_reg;
      SCR_REG_MEM_ENABLE:   read_data[MEMORIES-1:0] = mem_enable_reg;
      SCR_REG_IRQ_STATUS:   read_data[IRQ_BITS-1:0] = irq_status_reg;
      SCR_REG_IRQ_ENABLE:   read_data[IRQ_BITS-1:0] = irq_enable_reg;
      SCR_REG_LOG_DATA:     read_data = log_head;
      SCR_REG_LOG_COUNT:    read_data[7:0] = log_count;
      SCR_REG_REPAIR_REQ: begin
        read_data[REQ_MEMORY_LSB+:4] = sw_memory_reg;
        read_data[REQ_COLUMN]        = sw_column_reg;
        read_data[REQ_LINE_LSB+:10]  = sw_line_reg;
        read_data[REQ_GO]            = go_busy;
      end
      SCR_REG_REPAIR_RESULT: begin
        read_data[RESULT_CODE_LSB+:4]   = result_code;
        read_data[RESULT_MEMORY_LSB+:4] = result_memory;
        read_data[RESULT_COLUMN]        = result_column;
        read_data[RESULT_ENTRY_LSB+:3]  = result_entry;
        read_data[RESULT_LINE_LSB+:10]  = result_line;
        read_data[RESULT_CHECK_FAIL]    = result_check_fail;
      end
      SCR_REG_SOFT_COUNT:   read_data[15:0] = soft_count;
      SCR_REG_HARD_COUNT:   read_data[15:0] = hard_count;
      SCR_REG_UNCORR_COUNT: read_data[15:0] = uncorr_count;
      SCR_REG_REPAIR_COUNT: read_data[15:0] = repair_count;
      SCR_REG_CANCEL_COUNT: read_data[15:0] = cancel_count;
      SCR_REG_FIX_DROPS:    read_data[15:0] = fix_drop_count;
      SCR_REG_EVENT_DROPS:  read_data[15:0] = event_drop_count;
      SCR_REG_LOG_DROPS:    read_data[15:0] = log_drop_count;
      SCR_REG_PASS_COUNT:   read_data[15:0] = pass_count;
      SCR_REG_WALK_POSITION: begin
        read_data[MEM_BITS-1:0]                 = walk_memory;
        read_data[POSITION_ADDR_LSB+:ADDR_BITS] = walk_addr;
      end
      default: begin
        if (hit_bad_spares) begin
          read_data[SPARE_ROWS-1:0]           = bad_bits[SPARE_ROWS-1:0];
          read_data[BAD_COLS_LSB+:SPARE_COLS] = bad_bits[SPARES-1:SPARE_ROWS];
        end
      end
    endcase
  end

  // ------------------------------------------------------------ APB response
  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
    end else begin
      pready_reg <= 1'b1;
      if (setup) begin
        pslverr_reg <= !hit_any;
      end else if (access_end) begin
        pslverr_reg <= 1'b0;
      end
    end
  end

  // Every access phase follows a setup cycle that loads PRDATA, so it needs
  // no reset.
  always @(posedge clk) begin
    if (setup) begin
      prdata_reg <= read ? read_data : 32'd0;
    end
  end

  // ------------------------------------------------------------ control
  wire ctrl_write = write && hit_ctrl;

  // The command pulses and the LOG_DATA pop come straight from the setup
  // decode, so they act at the edge that ends the setup phase like any other
  // write. From a flop a clear would wipe the count of an event at that edge,
  // a hard cell reported in the next cycle could start ahead of INIT_CHAIN,
  // and a read of an empty log would remove an entry that arrived at the edge.
  wire init_write = ctrl_write && s_apb_pwdata[CTRL_INIT_CHAIN];
  wire clear_write = ctrl_write && s_apb_pwdata[CTRL_CLEAR];
  wire log_read = read && hit_log_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_enable_reg  <= 1'b0;
      repair_enable_reg <= 1'b0;
      rate_reg          <= 16'd0;
      steal_reg         <= SCR_STEAL_RESET;
      mem_enable_reg    <= {MEMORIES{1'b1}};
      irq_enable_reg    <= {IRQ_BITS{1'b0}};
    end else begin
      if (ctrl_write) begin
        scrub_enable_reg  <= s_apb_pwdata[CTRL_SCRUB_EN];
        repair_enable_reg <= s_apb_pwdata[CTRL_REPAIR_EN];
      end
      if (write && hit_rate) begin
        rate_reg <= s_apb_pwdata[15:0];
      end
      if (write && hit_steal) begin
        steal_reg <= s_apb_pwdata[15:0];
      end
      if (write && hit_mem_enable) begin
        mem_enable_reg <= s_apb_pwdata[MEMORIES-1:0];
      end
      if (write && hit_irq_enable) begin
        irq_enable_reg <= s_apb_pwdata[IRQ_BITS-1:0];
      end
    end
  end

  // ------------------------------------------------------------ software request
  // GO stays set from the write until the repair engine drops repair_busy
  // after taking the request, and the fields are locked while it is set.
  wire req_write = write && hit_repair_req && !go_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      sw_pending_reg <= 1'b0;
      sw_running_reg <= 1'b0;
      sw_memory_reg  <= 4'd0;
      sw_column_reg  <= 1'b0;
      sw_line_reg    <= 10'd0;
    end else begin
      if (sw_accept) begin
        sw_pending_reg <= 1'b0;
      end else if (req_write && s_apb_pwdata[REQ_GO]) begin
        sw_pending_reg <= 1'b1;
      end
      sw_running_reg <= (sw_accept && sw_pending_reg) || (sw_running_reg && repair_busy);
      if (req_write) begin
        sw_memory_reg <= s_apb_pwdata[REQ_MEMORY_LSB+:4];
        sw_column_reg <= s_apb_pwdata[REQ_COLUMN];
        sw_line_reg   <= s_apb_pwdata[REQ_LINE_LSB+:10];
      end
    end
  end

  // ------------------------------------------------------------ interrupt
  wire [IRQ_BITS-1:0] irq_events;
  wire [IRQ_BITS-1:0] irq_clear = (write && hit_irq_status) ? s_apb_pwdata[IRQ_BITS-1:0] :
      {IRQ_BITS{1'b0}};
  wire [IRQ_BITS-1:0] irq_enable_next = (write && hit_irq_enable) ?
      s_apb_pwdata[IRQ_BITS-1:0] : irq_enable_reg;

  assign irq_events[IRQ_UNCORR]      = irq_uncorr;
  assign irq_events[IRQ_HARD]        = irq_hard;
  assign irq_events[IRQ_REPAIRED]    = irq_repaired;
  assign irq_events[IRQ_REPAIR_FAIL] = irq_repair_fail;
  assign irq_events[IRQ_DROP]        = irq_drop;
  assign irq_events[IRQ_PASS]        = irq_pass;
  assign irq_events[IRQ_INIT_DONE]   = irq_init_done;
  assign irq_events[IRQ_SPARE_BAD]   = irq_spare_bad;

  // A new event wins over a clear of the same bit.
  wire [IRQ_BITS-1:0] irq_status_next = (irq_status_reg & ~irq_clear) | irq_events;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_BITS{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
    end
  end

  // ------------------------------------------------------------ outputs
  assign s_apb_prdata  = prdata_reg;
  // Gated with the reset so that no transfer completes in the first reset
  // cycle, while the flop still holds its old value.
  assign s_apb_pready  = pready_reg && rst_n;
  assign s_apb_pslverr = pslverr_reg;
  assign irq           = irq_reg;

  assign scrub_enable  = scrub_enable_reg;
  assign repair_enable = repair_enable_reg;
  assign init_start    = init_write;
  assign clear         = clear_write;
  assign rate          = rate_reg;
  assign steal         = steal_reg;
  assign mem_enable    = mem_enable_reg;
  assign log_pop       = log_read;

  assign sw_valid      = sw_pending_reg;
  assign sw_memory     = sw_memory_reg;
  assign sw_column     = sw_column_reg;
  assign sw_line       = sw_line_reg;

endmodule

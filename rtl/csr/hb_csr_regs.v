// =============================================================================
// hb_csr_regs.v : APB4 register file and interrupt
// =============================================================================

module hb_csr_regs #(
    parameter integer MEMORIES = 16
) (
    input wire clk,
    input wire rst_n,

    // APB slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    // The byte lane bits and PPROT are ignored by definition.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    // session control
    output wire                session_start,
    output wire                abort_request,
    output wire                test_only,
    output wire                fuse_prog,
    output wire [MEMORIES-1:0] mem_mask,
    output wire                bist_order,
    output wire [         1:0] bist_background,
    output wire [   16*16-1:0] bist_mcode,
    output wire [         4:0] fuse_read_cycles,
    output wire [        15:0] fuse_pulse_cycles,

    // session status
    input wire                                               busy,
    input wire                                               status_done,
    input wire                                               status_error,
    input wire [                                        2:0] status_phase,
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] status_memory,
    input wire                                               done_event,
    input wire                                               error_event,
    input wire [                                       15:0] latency,
    input wire [                                       31:0] stalls,
    input wire [                            MEMORIES*20-1:0] results,
    input wire [                            MEMORIES*24-1:0] fails,

    // hb_fuse status
    input wire        fuse_ready,
    input wire [ 2:0] fuse_status,
    input wire [ 3:0] fuse_headers_used,
    input wire [12:0] fuse_bits_used
);

  // Shared codes, only some used here.
  // verilator lint_off UNUSEDPARAM
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer WORD_ADDR_BITS = 10;
  localparam integer INDEX_BITS = 4;
  localparam integer RESULT_BITS = 20;
  localparam integer FAILS_BITS = 24;
  localparam integer IRQ_BITS = 4;
  localparam [INDEX_BITS:0] MEMORY_COUNT = MEMORIES[INDEX_BITS:0];

  // ------------------------------------------------------------ word offsets
  localparam [WORD_ADDR_BITS-1:0] A_CTRL = 10'h000;
  localparam [WORD_ADDR_BITS-1:0] A_MEM_MASK = 10'h001;
  localparam [WORD_ADDR_BITS-1:0] A_OPTIONS = 10'h002;
  localparam [WORD_ADDR_BITS-1:0] A_STATUS = 10'h003;
  localparam [WORD_ADDR_BITS-1:0] A_IRQ_STATUS = 10'h004;
  localparam [WORD_ADDR_BITS-1:0] A_IRQ_ENABLE = 10'h005;
  localparam [WORD_ADDR_BITS-1:0] A_FUSE_TIMING = 10'h006;
  localparam [WORD_ADDR_BITS-1:0] A_FUSE_STATUS = 10'h007;
  localparam [WORD_ADDR_BITS-1:0] A_LATENCY = 10'h008;
  localparam [WORD_ADDR_BITS-1:0] A_STALLS = 10'h009;

  // arrays of 16 words, by paddr[11:6]
  localparam [5:0] BLOCK_RESULT = 6'h01;
  localparam [5:0] BLOCK_FAILS = 6'h02;
  localparam [5:0] BLOCK_MCODE = 6'h04;

  // ------------------------------------------------------------ fields
  localparam integer CTRL_START = 0;
  localparam integer CTRL_ABORT = 1;
  localparam integer CTRL_TEST_ONLY = 2;
  localparam integer CTRL_FUSE_PROG = 3;
  localparam integer OPT_ORDER = 0;
  localparam integer OPT_BACKGROUND_LSB = 1;
  localparam integer IRQ_DONE = 0;
  localparam integer IRQ_ERROR = 1;
  localparam integer IRQ_REFUSED = 2;
  localparam integer IRQ_READY = 3;
  localparam integer TIMING_READ_LSB = 0;
  localparam integer TIMING_PULSE_LSB = 16;

  localparam [4:0] READ_CYCLES_RESET = 5'd16;
  localparam [15:0] PULSE_CYCLES_RESET = 16'd64;

  // March C- at reset
  function automatic [HB_MCODE_BITS-1:0] mcode_reset;
    input integer element;
    begin
      case (element)
        0: mcode_reset = 16'h0012;
        1: mcode_reset = 16'h00C4;
        2: mcode_reset = 16'h0064;
        3: mcode_reset = 16'h00C5;
        4: mcode_reset = 16'h0065;
        5: mcode_reset = 16'h0002;
        default: mcode_reset = 16'h0000;
      endcase
    end
  endfunction

  // ------------------------------------------------------------ registers
  reg pready_reg;
  reg [31:0] prdata_reg;
  reg pslverr_reg;
  reg start_reg;
  reg abort_reg;
  reg test_only_reg;
  reg fuse_prog_reg;
  reg [MEMORIES-1:0] mem_mask_reg;
  reg order_reg;
  reg [1:0] background_reg;
  reg [HB_MCODE_WORDS*HB_MCODE_BITS-1:0] mcode_reg;
  reg [4:0] read_cycles_reg;
  reg [15:0] pulse_cycles_reg;
  reg [4:0] fuse_read_reg;
  reg [15:0] fuse_pulse_reg;
  reg [IRQ_BITS-1:0] irq_status_reg;
  reg [IRQ_BITS-1:0] irq_enable_reg;
  reg irq_reg;
  reg ready_seen_reg;

  // ------------------------------------------------------------ decode
  // Set up the response one cycle ahead, in the setup phase, so PRDATA and
  // PSLVERR leave registers. An access phase met with PREADY low (reset
  // released under it) is set up in that cycle instead.
  wire setup = s_apb_psel & (~s_apb_penable | ~pready_reg);
  wire access_end = s_apb_psel & s_apb_penable & pready_reg;

  wire [WORD_ADDR_BITS-1:0] word = s_apb_paddr[11:2];
  wire [5:0] block = s_apb_paddr[11:6];
  wire [INDEX_BITS-1:0] index = s_apb_paddr[5:2];
  wire index_exists = ({1'b0, index} < MEMORY_COUNT);
  wire busy_any = busy | start_reg;

  wire hit_ctrl = (word == A_CTRL);
  wire hit_mem_mask = (word == A_MEM_MASK);
  wire hit_options = (word == A_OPTIONS);
  wire hit_status = (word == A_STATUS);
  wire hit_irq_status = (word == A_IRQ_STATUS);
  wire hit_irq_enable = (word == A_IRQ_ENABLE);
  wire hit_fuse_timing = (word == A_FUSE_TIMING);
  wire hit_fuse_status = (word == A_FUSE_STATUS);
  wire hit_latency = (word == A_LATENCY);
  wire hit_stalls = (word == A_STALLS);
  wire hit_result = (block == BLOCK_RESULT) & index_exists;
  wire hit_fails = (block == BLOCK_FAILS) & index_exists;
  wire hit_mcode = (block == BLOCK_MCODE);

  wire                                      hit_writable = hit_ctrl | hit_mem_mask | hit_options |
      hit_irq_status | hit_irq_enable | hit_fuse_timing | hit_mcode;
  wire                                      hit_read_only = hit_status | hit_fuse_status |
      hit_latency | hit_stalls | hit_result | hit_fails;
  wire hit_any = hit_writable | hit_read_only;

  // Setup fields are locked during a session; CTRL only when the write would
  // change TEST_ONLY or FUSE_PROG, so ABORT can still be written.
  wire                                      ctrl_change =
      (s_apb_pwdata[CTRL_TEST_ONLY] != test_only_reg) |
      (s_apb_pwdata[CTRL_FUSE_PROG] != fuse_prog_reg);
  wire                                      locked = busy_any & (
      hit_mem_mask | hit_options | hit_fuse_timing | hit_mcode | (hit_ctrl & ctrl_change));

  wire write_error = ~hit_writable | locked | (s_apb_pstrb != 4'hF);
  wire error = s_apb_pwrite ? write_error : ~hit_any;
  wire write = setup & s_apb_pwrite & ~write_error;
  wire read = setup & ~s_apb_pwrite & hit_any;

  // ------------------------------------------------------------ read mux
  reg [31:0] read_data;
  reg [RESULT_BITS-1:0] result_word;
  reg [FAILS_BITS-1:0] fails_word;
  reg [HB_MCODE_BITS-1:0] mcode_word;
  integer m;

  always @* begin
    result_word = {RESULT_BITS{1'b0}};
    fails_word  = {FAILS_BITS{1'b0}};
    mcode_word  = {HB_MCODE_BITS{1'b0}};
    for (m = 0; m < MEMORIES; m = m + 1) begin
      if ({{(32 - INDEX_BITS) {1'b0}}, index} == $unsigned(m)) begin
        result_word = results[m*RESULT_BITS+:RESULT_BITS];
        fails_word  = fails[m*FAILS_BITS+:FAILS_BITS];
      end
    end
    for (m = 0; m < HB_MCODE_WORDS; m = m + 1) begin
      if ({{(32 - INDEX_BITS) {1'b0}}, index} == $unsigned(m)) begin
        mcode_word = mcode_reg[m*HB_MCODE_BITS+:HB_MCODE_BITS];
      end
    end
  end

  always @* begin
    read_data = 32'd0;
    if (hit_ctrl) begin
      read_data[CTRL_TEST_ONLY] = test_only_reg;
      read_data[CTRL_FUSE_PROG] = fuse_prog_reg;
    end
    if (hit_mem_mask) begin
      read_data[MEMORIES-1:0] = mem_mask_reg;
    end
    if (hit_options) begin
      read_data[OPT_ORDER] = order_reg;
      read_data[OPT_BACKGROUND_LSB+:2] = background_reg;
    end
    if (hit_status) begin
      read_data[0] = busy_any;
      read_data[1] = status_done;
      read_data[2] = status_error;
      read_data[3] = fuse_ready;
      read_data[6:4] = status_phase;
      read_data[8+:MEM_BITS] = status_memory;
    end
    if (hit_irq_status) begin
      read_data[IRQ_BITS-1:0] = irq_status_reg;
    end
    if (hit_irq_enable) begin
      read_data[IRQ_BITS-1:0] = irq_enable_reg;
    end
    if (hit_fuse_timing) begin
      read_data[TIMING_READ_LSB+:5]   = read_cycles_reg;
      read_data[TIMING_PULSE_LSB+:16] = pulse_cycles_reg;
    end
    if (hit_fuse_status) begin
      read_data[2:0]  = fuse_status;
      read_data[7:4]  = fuse_headers_used;
      read_data[20:8] = fuse_bits_used;
    end
    if (hit_latency) begin
      read_data[15:0] = latency;
    end
    if (hit_stalls) begin
      read_data = stalls;
    end
    if (hit_result) begin
      read_data[RESULT_BITS-1:0] = result_word;
    end
    if (hit_fails) begin
      read_data[FAILS_BITS-1:0] = fails_word;
    end
    if (hit_mcode) begin
      read_data[HB_MCODE_BITS-1:0] = mcode_word;
    end
  end

  // ------------------------------------------------------------ APB response
  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg  <= 1'b0;
      prdata_reg  <= 32'd0;
      pslverr_reg <= 1'b0;
    end else begin
      pready_reg <= 1'b1;
      if (setup) begin
        prdata_reg  <= read ? read_data : 32'd0;
        pslverr_reg <= error;
      end else if (access_end) begin
        pslverr_reg <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------ session control
  wire ctrl_write = write & hit_ctrl;
  wire start_write = ctrl_write & s_apb_pwdata[CTRL_START];
  wire abort_write = ctrl_write & s_apb_pwdata[CTRL_ABORT] & ~s_apb_pwdata[CTRL_START];
  wire start_ok = ~busy_any & fuse_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg     <= 1'b0;
      abort_reg     <= 1'b0;
      test_only_reg <= 1'b0;
      fuse_prog_reg <= 1'b0;
    end else begin
      start_reg <= start_write & start_ok;
      abort_reg <= abort_write & busy_any & fuse_ready;
      if (ctrl_write) begin
        test_only_reg <= s_apb_pwdata[CTRL_TEST_ONLY];
        fuse_prog_reg <= s_apb_pwdata[CTRL_FUSE_PROG];
      end
    end
  end

  // ------------------------------------------------------------ setup registers
  genvar g;
  generate
    for (g = 0; g < HB_MCODE_WORDS; g = g + 1) begin : g_mcode
      localparam [INDEX_BITS-1:0] ELEMENT = g;

      always @(posedge clk) begin
        if (!rst_n) begin
          mcode_reg[g*HB_MCODE_BITS+:HB_MCODE_BITS] <= mcode_reset(g);
        end else if (write && hit_mcode && (index == ELEMENT)) begin
          mcode_reg[g*HB_MCODE_BITS+:HB_MCODE_BITS] <= s_apb_pwdata[HB_MCODE_BITS-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_mask_reg     <= {MEMORIES{1'b1}};
      order_reg        <= 1'b0;
      background_reg   <= BG_SOLID;
      read_cycles_reg  <= READ_CYCLES_RESET;
      pulse_cycles_reg <= PULSE_CYCLES_RESET;
      irq_enable_reg   <= {IRQ_BITS{1'b0}};
    end else if (write) begin
      if (hit_mem_mask) begin
        mem_mask_reg <= s_apb_pwdata[MEMORIES-1:0];
      end
      if (hit_options) begin
        order_reg      <= s_apb_pwdata[OPT_ORDER];
        background_reg <= s_apb_pwdata[OPT_BACKGROUND_LSB+:2];
      end
      if (hit_fuse_timing) begin
        read_cycles_reg  <= s_apb_pwdata[TIMING_READ_LSB+:5];
        pulse_cycles_reg <= s_apb_pwdata[TIMING_PULSE_LSB+:16];
      end
      if (hit_irq_enable) begin
        irq_enable_reg <= s_apb_pwdata[IRQ_BITS-1:0];
      end
    end
  end

  // Out-of-range timing values are mapped once here, not in hb_fuse.
  always @(posedge clk) begin
    if (!rst_n) begin
      fuse_read_reg  <= READ_CYCLES_RESET;
      fuse_pulse_reg <= PULSE_CYCLES_RESET;
    end else begin
      fuse_read_reg <= ((read_cycles_reg == 5'd0) || (read_cycles_reg > READ_CYCLES_RESET)) ?
          READ_CYCLES_RESET : read_cycles_reg;
      fuse_pulse_reg <= (pulse_cycles_reg == 16'd0) ? 16'd1 : pulse_cycles_reg;
    end
  end

  // ------------------------------------------------------------ interrupt
  wire [IRQ_BITS-1:0] irq_events;
  wire [IRQ_BITS-1:0] irq_clear = (write & hit_irq_status) ? s_apb_pwdata[IRQ_BITS-1:0] :
      {IRQ_BITS{1'b0}};
  wire [IRQ_BITS-1:0] irq_enable_next = (write & hit_irq_enable) ?
      s_apb_pwdata[IRQ_BITS-1:0] : irq_enable_reg;

  assign irq_events[IRQ_DONE]    = done_event;
  assign irq_events[IRQ_ERROR]   = error_event;
  assign irq_events[IRQ_REFUSED] = start_write & ~start_ok;
  assign irq_events[IRQ_READY]   = fuse_ready & ~ready_seen_reg;

  // A new event wins over a clear of the same bit.
  wire [IRQ_BITS-1:0] irq_status_next = (irq_status_reg & ~irq_clear) | irq_events;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_BITS{1'b0}};
      ready_seen_reg <= 1'b0;
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      ready_seen_reg <= fuse_ready;
      irq_reg        <= |(irq_status_next & irq_enable_next);
    end
  end

  // ------------------------------------------------------------ outputs
  assign s_apb_prdata      = prdata_reg;
  // Gated with the reset so that no transfer completes in the first reset
  // cycle, while the registered copy still holds its old value.
  assign s_apb_pready      = pready_reg & rst_n;
  assign s_apb_pslverr     = pslverr_reg;
  assign irq               = irq_reg;
  assign session_start     = start_reg;
  assign abort_request     = abort_reg;
  assign test_only         = test_only_reg;
  assign fuse_prog         = fuse_prog_reg;
  assign mem_mask          = mem_mask_reg;
  assign bist_order        = order_reg;
  assign bist_background   = background_reg;
  assign bist_mcode        = mcode_reg;
  assign fuse_read_cycles  = fuse_read_reg;
  assign fuse_pulse_cycles = fuse_pulse_reg;

endmodule

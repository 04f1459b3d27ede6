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
    input wire [                            MEMORIES*14-1:0] results,
    input wire [                                       23:0] fails,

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
  localparam integer INDEX_BITS = 4;
  localparam integer CODE_BITS = 4;
  localparam integer LINES_BITS = 3;
  localparam integer UNFUSED_BITS = 4;
  localparam integer ENTRY_BITS = CODE_BITS + 2 * LINES_BITS + UNFUSED_BITS;
  localparam integer FAILS_BITS = 24;
  localparam integer IRQ_BITS = 4;
  localparam [INDEX_BITS:0] MEMORY_COUNT = MEMORIES[INDEX_BITS:0];

  // ------------------------------------------------------------ word offsets
  // paddr[11:6] selects a block of 16 words, paddr[5:2] the word in it.
  localparam [5:0] BLOCK_CONTROL = 6'h00;
  localparam [5:0] BLOCK_RESULT = 6'h01;
  localparam [5:0] BLOCK_MCODE = 6'h04;

  localparam [INDEX_BITS-1:0] A_CTRL = 4'h0;
  localparam [INDEX_BITS-1:0] A_MEM_MASK = 4'h1;
  localparam [INDEX_BITS-1:0] A_OPTIONS = 4'h2;
  localparam [INDEX_BITS-1:0] A_STATUS = 4'h3;
  localparam [INDEX_BITS-1:0] A_IRQ_STATUS = 4'h4;
  localparam [INDEX_BITS-1:0] A_IRQ_ENABLE = 4'h5;
  localparam [INDEX_BITS-1:0] A_FUSE_TIMING = 4'h6;
  localparam [INDEX_BITS-1:0] A_FUSE_STATUS = 4'h7;
  localparam [INDEX_BITS-1:0] A_LATENCY = 4'h8;
  localparam [INDEX_BITS-1:0] A_STALLS = 4'h9;
  localparam [INDEX_BITS-1:0] A_FAILS = 4'hA;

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
  localparam integer RESULT_STATE_LSB = 0;
  localparam integer RESULT_REASON_LSB = 4;
  localparam integer RESULT_ROWS_LSB = 8;
  localparam integer RESULT_COLS_LSB = 12;
  localparam integer RESULT_UNFUSED_LSB = 16;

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

  wire [5:0] block = s_apb_paddr[11:6];
  wire [INDEX_BITS-1:0] index = s_apb_paddr[5:2];
  wire busy_any = busy | start_reg;
  wire [HB_MCODE_WORDS-1:0] word_select = {{(HB_MCODE_WORDS - 1) {1'b0}}, 1'b1} << index;

  wire in_control = (block == BLOCK_CONTROL);
  wire hit_ctrl = in_control & (index == A_CTRL);
  wire hit_mem_mask = in_control & (index == A_MEM_MASK);
  wire hit_options = in_control & (index == A_OPTIONS);
  wire hit_irq_status = in_control & (index == A_IRQ_STATUS);
  wire hit_irq_enable = in_control & (index == A_IRQ_ENABLE);
  wire hit_fuse_timing = in_control & (index == A_FUSE_TIMING);
  wire hit_control = in_control & (index <= A_FAILS);
  wire hit_result = (block == BLOCK_RESULT) & ({1'b0, index} < MEMORY_COUNT);
  wire hit_mcode = (block == BLOCK_MCODE);

  wire                                      hit_writable = hit_ctrl | hit_mem_mask | hit_options |
      hit_irq_status | hit_irq_enable | hit_fuse_timing | hit_mcode;
  wire hit_any = hit_control | hit_result | hit_mcode;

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

  // ------------------------------------------------------------ read mux
  reg [31:0] control_data;

  always @* begin
    control_data = 32'd0;
    case (index)
      A_CTRL: begin
        control_data[CTRL_TEST_ONLY] = test_only_reg;
        control_data[CTRL_FUSE_PROG] = fuse_prog_reg;
      end
      A_MEM_MASK: control_data[MEMORIES-1:0] = mem_mask_reg;
      A_OPTIONS: begin
        control_data[OPT_ORDER] = order_reg;
        control_data[OPT_BACKGROUND_LSB+:2] = background_reg;
      end
      A_STATUS: begin
        control_data[0] = busy_any;
        control_data[1] = status_done;
        control_data[2] = status_error;
        control_data[3] = fuse_ready;
        control_data[6:4] = status_phase;
        control_data[8+:MEM_BITS] = status_memory;
      end
      A_IRQ_STATUS: control_data[IRQ_BITS-1:0] = irq_status_reg;
      A_IRQ_ENABLE: control_data[IRQ_BITS-1:0] = irq_enable_reg;
      A_FUSE_TIMING: begin
        control_data[TIMING_READ_LSB+:5]   = read_cycles_reg;
        control_data[TIMING_PULSE_LSB+:16] = pulse_cycles_reg;
      end
      A_FUSE_STATUS: begin
        control_data[2:0]  = fuse_status;
        control_data[7:4]  = fuse_headers_used;
        control_data[20:8] = fuse_bits_used;
      end
      A_LATENCY: control_data[15:0] = latency;
      A_STALLS: control_data = stalls;
      A_FAILS: control_data[FAILS_BITS-1:0] = fails;
      default: control_data = 32'd0;
    endcase
  end

  // The arrays are read through a one-hot select, which is smaller than a
  // binary mux tree on this library.
  reg [ENTRY_BITS-1:0] result_entry;
  reg [HB_MCODE_BITS-1:0] mcode_word;
  integer e;

  always @* begin
    result_entry = {ENTRY_BITS{1'b0}};
    mcode_word   = {HB_MCODE_BITS{1'b0}};
    for (e = 0; e < MEMORIES; e = e + 1) begin
      result_entry = result_entry | (results[e*ENTRY_BITS+:ENTRY_BITS] & {ENTRY_BITS{word_select[e]}});
    end
    for (e = 0; e < HB_MCODE_WORDS; e = e + 1) begin
      mcode_word = mcode_word | (mcode_reg[e*HB_MCODE_BITS+:HB_MCODE_BITS] &
          {HB_MCODE_BITS{word_select[e]}});
    end
  end

  // The code is STATE, or UNREPAIRABLE with REASON when bit 3 is set. The
  // line counts are stale while the code is NOT_RUN.
  wire [CODE_BITS-1:0] result_code = result_entry[CODE_BITS-1:0];
  wire result_ran = |result_code;
  wire [ENTRY_BITS-CODE_BITS-1:0] result_lines = result_ran ?
      result_entry[ENTRY_BITS-1:CODE_BITS] : {(ENTRY_BITS - CODE_BITS) {1'b0}};
  wire unrepairable = result_code[CODE_BITS-1];

  reg [31:0] result_data;

  always @* begin
    result_data = 32'd0;
    result_data[RESULT_STATE_LSB+:3] = unrepairable ? RES_UNREPAIRABLE : result_code[2:0];
    result_data[RESULT_REASON_LSB+:3] = unrepairable ? result_code[2:0] : WHY_NONE;
    result_data[RESULT_ROWS_LSB+:LINES_BITS] = result_lines[0+:LINES_BITS];
    result_data[RESULT_COLS_LSB+:LINES_BITS] = result_lines[LINES_BITS+:LINES_BITS];
    result_data[RESULT_UNFUSED_LSB+:UNFUSED_BITS] = result_lines[2*LINES_BITS+:UNFUSED_BITS];
  end

  wire [31:0] read_data = (hit_control ? control_data : 32'd0) |
      (hit_result ? result_data : 32'd0) |
      (hit_mcode ? {{(32 - HB_MCODE_BITS) {1'b0}}, mcode_word} : 32'd0);

  // ------------------------------------------------------------ APB response
  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
    end else begin
      pready_reg <= 1'b1;
      if (setup) begin
        pslverr_reg <= error;
      end else if (access_end) begin
        pslverr_reg <= 1'b0;
      end
    end
  end

  // Every access phase follows a setup cycle that loads PRDATA, so it needs
  // no reset. A write or a refused read returns zero.
  always @(posedge clk) begin
    if (setup) begin
      prdata_reg <= s_apb_pwrite ? 32'd0 : read_data;
    end
  end

  // ------------------------------------------------------------ session control
  wire ctrl_write = write & hit_ctrl;
  wire start_write = ctrl_write & s_apb_pwdata[CTRL_START];
  wire abort_write = ctrl_write & s_apb_pwdata[CTRL_ABORT] & ~s_apb_pwdata[CTRL_START];
  wire start_ok = ~busy_any & fuse_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg <= 1'b0;
      abort_reg <= 1'b0;
    end else begin
      start_reg <= start_write & start_ok;
      abort_reg <= abort_write & busy_any & fuse_ready;
    end
  end

  // ------------------------------------------------------------ setup registers
  always @(posedge clk) begin
    if (!rst_n) begin
      test_only_reg    <= 1'b0;
      fuse_prog_reg    <= 1'b0;
      mem_mask_reg     <= {MEMORIES{1'b1}};
      order_reg        <= 1'b0;
      background_reg   <= BG_SOLID;
      read_cycles_reg  <= READ_CYCLES_RESET;
      pulse_cycles_reg <= PULSE_CYCLES_RESET;
      irq_enable_reg   <= {IRQ_BITS{1'b0}};
    end else if (write) begin
      if (hit_ctrl) begin
        test_only_reg <= s_apb_pwdata[CTRL_TEST_ONLY];
        fuse_prog_reg <= s_apb_pwdata[CTRL_FUSE_PROG];
      end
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

  genvar g;
  generate
    for (g = 0; g < HB_MCODE_WORDS; g = g + 1) begin : g_mcode
      always @(posedge clk) begin
        if (!rst_n) begin
          mcode_reg[g*HB_MCODE_BITS+:HB_MCODE_BITS] <= mcode_reset(g);
        end else if (write && hit_mcode && word_select[g]) begin
          mcode_reg[g*HB_MCODE_BITS+:HB_MCODE_BITS] <= s_apb_pwdata[HB_MCODE_BITS-1:0];
        end
      end
    end
  endgenerate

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
  // hb_fuse maps the out-of-range timing values itself.
  assign fuse_read_cycles  = read_cycles_reg;
  assign fuse_pulse_cycles = pulse_cycles_reg;

endmodule

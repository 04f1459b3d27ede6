// =============================================================================
// hb_tan_root_regs.v : root registers, fuse statistics and interrupt
// =============================================================================

module hb_tan_root_regs #(
    parameter integer LEAVES             = 16,
    parameter integer FUSE_BOX_BITS      = 65536,
    parameter integer READ_CYCLES_RESET  = 16,
    parameter integer PULSE_CYCLES_RESET = 64
) (
    input wire clk,
    input wire rst_n,

    // register access, performed at the edge that ends the setup phase
    input  wire        select,
    input  wire        write,
    input  wire [11:0] offset,
    input  wire [31:0] write_data,
    input  wire [ 3:0] strobe,
    output wire [31:0] read_data,
    output wire        error,

    // fuse server
    output wire [ 4:0] read_cycles,
    output wire [15:0] pulse_cycles,
    input  wire        read_event,
    input  wire        pulse_event,
    input  wire        refuse_event,
    input  wire [ 7:0] refuse_id,

    // sidebands
    input  wire leaf_irq,
    input  wire leaf_ready,
    output wire irq
);

  // Shared codes, only some used here.
  // verilator lint_off UNUSEDPARAM
  `include "hb_tan_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer IRQ_BITS = 2;
  localparam integer TIMING_READ_LSB = 0;
  localparam integer TIMING_PULSE_LSB = 16;
  localparam [31:0] COUNT_FULL = 32'hFFFF_FFFF;
  localparam [7:0] LEAF_COUNT = LEAVES[7:0];
  localparam [31:0] BOX_BITS = FUSE_BOX_BITS[31:0];
  localparam [4:0] READ_RESET = READ_CYCLES_RESET[4:0];
  localparam [15:0] PULSE_RESET = PULSE_CYCLES_RESET[15:0];

  // ------------------------------------------------------------ registers
  reg [4:0] read_cycles_reg;
  reg [15:0] pulse_cycles_reg;
  reg [31:0] reads_reg;
  reg [31:0] pulses_reg;
  reg [31:0] refused_reg;
  reg [7:0] refused_id_reg;
  reg refused_status_reg;
  reg [IRQ_BITS-1:0] irq_enable_reg;
  reg irq_reg;
  reg read_event_reg;
  reg pulse_event_reg;
  reg refuse_event_reg;

  // ------------------------------------------------------------ decode
  wire hit_leaves = (offset == TAN_REG_LEAVES);
  wire hit_fuse_bits = (offset == TAN_REG_FUSE_BITS);
  wire hit_fuse_timing = (offset == TAN_REG_FUSE_TIMING);
  wire hit_fuse_reads = (offset == TAN_REG_FUSE_READS);
  wire hit_fuse_pulses = (offset == TAN_REG_FUSE_PULSES);
  wire hit_refused = (offset == TAN_REG_REFUSED);
  wire hit_refused_id = (offset == TAN_REG_REFUSED_ID);
  wire hit_irq_status = (offset == TAN_REG_IRQ_STATUS);
  wire hit_irq_enable = (offset == TAN_REG_IRQ_ENABLE);
  wire hit_ready = (offset == TAN_REG_READY);

  wire hit_writable = hit_fuse_timing | hit_irq_status | hit_irq_enable;
  wire hit_any = hit_leaves | hit_fuse_bits | hit_writable | hit_fuse_reads | hit_fuse_pulses |
      hit_refused | hit_refused_id | hit_ready;

  wire write_error = ~hit_writable | (strobe != 4'hF);
  assign error = write ? write_error : ~hit_any;
  wire                write_ok = select & write & ~write_error;

  // ------------------------------------------------------------ read mux
  wire [IRQ_BITS-1:0] irq_status = {leaf_irq, refused_status_reg};
  reg  [        31:0] data;

  always @* begin
    data = 32'd0;
    case (offset)
      TAN_REG_LEAVES: data[7:0] = LEAF_COUNT;
      TAN_REG_FUSE_BITS: data = BOX_BITS;
      TAN_REG_FUSE_TIMING: begin
        data[TIMING_READ_LSB+:5]   = read_cycles_reg;
        data[TIMING_PULSE_LSB+:16] = pulse_cycles_reg;
      end
      TAN_REG_FUSE_READS: data = reads_reg;
      TAN_REG_FUSE_PULSES: data = pulses_reg;
      TAN_REG_REFUSED: data = refused_reg;
      TAN_REG_REFUSED_ID: data[7:0] = refused_id_reg;
      TAN_REG_IRQ_STATUS: data[IRQ_BITS-1:0] = irq_status;
      TAN_REG_IRQ_ENABLE: data[IRQ_BITS-1:0] = irq_enable_reg;
      TAN_REG_READY: data[0] = leaf_ready;
      default: data = 32'd0;
    endcase
  end

  assign read_data = data;

  // ------------------------------------------------------------ fuse timing
  always @(posedge clk) begin
    if (!rst_n) begin
      read_cycles_reg  <= READ_RESET;
      pulse_cycles_reg <= PULSE_RESET;
      irq_enable_reg   <= {IRQ_BITS{1'b0}};
    end else if (write_ok) begin
      if (hit_fuse_timing) begin
        read_cycles_reg  <= write_data[TIMING_READ_LSB+:5];
        pulse_cycles_reg <= write_data[TIMING_PULSE_LSB+:16];
      end
      if (hit_irq_enable) begin
        irq_enable_reg <= write_data[IRQ_BITS-1:0];
      end
    end
  end

  // The register keeps the written value, and the server sees it mapped
  // to the usable range.
  assign read_cycles = (read_cycles_reg == 5'd0 || read_cycles_reg > 5'd16) ? 5'd16 :
      read_cycles_reg;
  assign pulse_cycles = (pulse_cycles_reg == 16'd0) ? 16'd1 : pulse_cycles_reg;

  // ------------------------------------------------------------ statistics
  // Events are registered first so that each 32-bit increment starts from
  // flops and has a stage of its own.
  always @(posedge clk) begin
    if (!rst_n) begin
      read_event_reg   <= 1'b0;
      pulse_event_reg  <= 1'b0;
      refuse_event_reg <= 1'b0;
      reads_reg        <= 32'd0;
      pulses_reg       <= 32'd0;
      refused_reg      <= 32'd0;
      refused_id_reg   <= 8'd0;
    end else begin
      read_event_reg   <= read_event;
      pulse_event_reg  <= pulse_event;
      refuse_event_reg <= refuse_event;
      if (read_event_reg && reads_reg != COUNT_FULL) begin
        reads_reg <= reads_reg + 32'd1;
      end
      if (pulse_event_reg && pulses_reg != COUNT_FULL) begin
        pulses_reg <= pulses_reg + 32'd1;
      end
      if (refuse_event_reg && refused_reg != COUNT_FULL) begin
        refused_reg <= refused_reg + 32'd1;
      end
      if (refuse_event) begin
        refused_id_reg <= refuse_id;
      end
    end
  end

  // ------------------------------------------------------------ interrupt
  // A refusal in the cycle of a clear wins.
  wire status_clear = write_ok & hit_irq_status & write_data[TAN_IRQ_REFUSED];
  wire refused_status_next = (refused_status_reg & ~status_clear) | refuse_event_reg;
  wire [IRQ_BITS-1:0] irq_enable_next = (write_ok & hit_irq_enable) ?
      write_data[IRQ_BITS-1:0] : irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      refused_status_reg <= 1'b0;
      irq_reg            <= 1'b0;
    end else begin
      refused_status_reg <= refused_status_next;
      irq_reg            <= |({leaf_irq, refused_status_next} & irq_enable_next);
    end
  end

  assign irq = irq_reg;

endmodule

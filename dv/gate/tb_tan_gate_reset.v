// =============================================================================
// tb_tan_gate_reset.v : network netlist leaves reset with known controls
// =============================================================================

`timescale 1ns / 10ps

module tb_tan_gate_reset;
  localparam integer LEAVES         = 16;
  localparam integer BOX_ADDR_BITS  = 16;
  localparam integer FUSE_ADDR_BITS = 12;
  localparam integer RESET_CYCLES   = 8;
  localparam integer RUN_CYCLES     = 400;

  reg                               clk;
  reg                               rst_n;
  wire                              irq;
  wire                              ready;
  wire [31:0]                       prdata;
  wire                              pready;
  wire                              pslverr;
  wire                              fuse_read;
  wire [BOX_ADDR_BITS-6:0]          fuse_addr;
  wire                              fuse_prog;
  wire [BOX_ADDR_BITS-1:0]          fuse_prog_addr;
  wire [LEAVES-1:0]                 apb_psel;
  wire [LEAVES-1:0]                 apb_penable;
  wire [LEAVES-1:0]                 apb_pwrite;
  wire [LEAVES*12-1:0]              apb_paddr;
  wire [LEAVES*32-1:0]              apb_pwdata;
  wire [LEAVES*4-1:0]               apb_pstrb;
  wire [LEAVES*3-1:0]               apb_pprot;
  wire [LEAVES*32-1:0]              ctrl_fuse_rdata;
  wire [LEAVES-1:0]                 ctrl_fuse_wait;

  wire                              top_controls;
  wire                              link_controls;
  integer                           cycle;
  integer                           errors;
  integer                           checked;
  reg                               unknown_at_start;

  hb_tan_synth u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .irq                  (irq),
      .ready                (ready),
      .s_apb_psel           (1'b0),
      .s_apb_penable        (1'b0),
      .s_apb_pwrite         (1'b0),
      .s_apb_paddr          (20'h00000),
      .s_apb_pwdata         (32'h0000_0000),
      .s_apb_pstrb          (4'h0),
      .s_apb_pprot          (3'b000),
      .s_apb_prdata         (prdata),
      .s_apb_pready         (pready),
      .s_apb_pslverr        (pslverr),
      .m_fuse_read          (fuse_read),
      .m_fuse_addr          (fuse_addr),
      .s_fuse_rdata         (32'h0000_0000),
      .m_fuse_prog          (fuse_prog),
      .m_fuse_prog_addr     (fuse_prog_addr),
      .ctrl_rst_n           ({LEAVES{1'b1}}),
      .ctrl_irq             ({LEAVES{1'b0}}),
      .ctrl_ready           ({LEAVES{1'b0}}),
      .m_apb_psel           (apb_psel),
      .m_apb_penable        (apb_penable),
      .m_apb_pwrite         (apb_pwrite),
      .m_apb_paddr          (apb_paddr),
      .m_apb_pwdata         (apb_pwdata),
      .m_apb_pstrb          (apb_pstrb),
      .m_apb_pprot          (apb_pprot),
      .m_apb_prdata         ({LEAVES * 32{1'b0}}),
      .m_apb_pready         ({LEAVES{1'b1}}),
      .m_apb_pslverr        ({LEAVES{1'b0}}),
      .s_ctrl_fuse_read     ({LEAVES{1'b0}}),
      .s_ctrl_fuse_addr     ({LEAVES * (FUSE_ADDR_BITS - 5) {1'b0}}),
      .s_ctrl_fuse_rdata    (ctrl_fuse_rdata),
      .s_ctrl_fuse_prog     ({LEAVES{1'b0}}),
      .s_ctrl_fuse_prog_addr({LEAVES * FUSE_ADDR_BITS{1'b0}}),
      .s_ctrl_fuse_wait     (ctrl_fuse_wait)
  );

  // ---------------------------------------------------------------- controls
  // The link valid, credit, interrupt and ready lines are probed on the ports
  // of the unit instances that the netlist keeps.
  assign top_controls = ^{irq, ready, pready, pslverr, fuse_read, fuse_prog, apb_psel,
                          apb_penable, apb_pwrite, ctrl_fuse_wait};

  assign link_controls = ^{
           u_dut.\u_root .m_dn_valid, u_dut.\u_root .m_up_credit,
           u_dut.\u_upper .s_up_valid, u_dut.\u_upper .s_irq, u_dut.\u_upper .s_ready,
           u_dut.\u_upper .m_dn_valid, u_dut.\u_upper .m_up_credit,
           u_dut.\g_hub[0].u_hub .s_up_valid, u_dut.\g_hub[0].u_hub .s_irq, u_dut.\g_hub[0].u_hub .s_ready,
           u_dut.\g_hub[0].u_hub .m_dn_valid, u_dut.\g_hub[0].u_hub .m_up_credit,
           u_dut.\g_hub[1].u_hub .s_up_valid, u_dut.\g_hub[1].u_hub .s_irq, u_dut.\g_hub[1].u_hub .s_ready,
           u_dut.\g_hub[1].u_hub .m_dn_valid, u_dut.\g_hub[1].u_hub .m_up_credit,
           u_dut.\g_hub[2].u_hub .s_up_valid, u_dut.\g_hub[2].u_hub .s_irq, u_dut.\g_hub[2].u_hub .s_ready,
           u_dut.\g_hub[2].u_hub .m_dn_valid, u_dut.\g_hub[2].u_hub .m_up_credit,
           u_dut.\g_hub[3].u_hub .s_up_valid, u_dut.\g_hub[3].u_hub .s_irq, u_dut.\g_hub[3].u_hub .s_ready,
           u_dut.\g_hub[3].u_hub .m_dn_valid, u_dut.\g_hub[3].u_hub .m_up_credit,
           u_dut.\g_leaf[0].u_leaf .s_up_valid, u_dut.\g_leaf[0].u_leaf .s_irq,
           u_dut.\g_leaf[0].u_leaf .s_ready,
           u_dut.\g_leaf[1].u_leaf .s_up_valid, u_dut.\g_leaf[1].u_leaf .s_irq,
           u_dut.\g_leaf[1].u_leaf .s_ready,
           u_dut.\g_leaf[2].u_leaf .s_up_valid, u_dut.\g_leaf[2].u_leaf .s_irq,
           u_dut.\g_leaf[2].u_leaf .s_ready,
           u_dut.\g_leaf[3].u_leaf .s_up_valid, u_dut.\g_leaf[3].u_leaf .s_irq,
           u_dut.\g_leaf[3].u_leaf .s_ready,
           u_dut.\g_leaf[4].u_leaf .s_up_valid, u_dut.\g_leaf[4].u_leaf .s_irq,
           u_dut.\g_leaf[4].u_leaf .s_ready,
           u_dut.\g_leaf[5].u_leaf .s_up_valid, u_dut.\g_leaf[5].u_leaf .s_irq,
           u_dut.\g_leaf[5].u_leaf .s_ready,
           u_dut.\g_leaf[6].u_leaf .s_up_valid, u_dut.\g_leaf[6].u_leaf .s_irq,
           u_dut.\g_leaf[6].u_leaf .s_ready,
           u_dut.\g_leaf[7].u_leaf .s_up_valid, u_dut.\g_leaf[7].u_leaf .s_irq,
           u_dut.\g_leaf[7].u_leaf .s_ready,
           u_dut.\g_leaf[8].u_leaf .s_up_valid, u_dut.\g_leaf[8].u_leaf .s_irq,
           u_dut.\g_leaf[8].u_leaf .s_ready,
           u_dut.\g_leaf[9].u_leaf .s_up_valid, u_dut.\g_leaf[9].u_leaf .s_irq,
           u_dut.\g_leaf[9].u_leaf .s_ready,
           u_dut.\g_leaf[10].u_leaf .s_up_valid, u_dut.\g_leaf[10].u_leaf .s_irq,
           u_dut.\g_leaf[10].u_leaf .s_ready,
           u_dut.\g_leaf[11].u_leaf .s_up_valid, u_dut.\g_leaf[11].u_leaf .s_irq,
           u_dut.\g_leaf[11].u_leaf .s_ready,
           u_dut.\g_leaf[12].u_leaf .s_up_valid, u_dut.\g_leaf[12].u_leaf .s_irq,
           u_dut.\g_leaf[12].u_leaf .s_ready,
           u_dut.\g_leaf[13].u_leaf .s_up_valid, u_dut.\g_leaf[13].u_leaf .s_irq,
           u_dut.\g_leaf[13].u_leaf .s_ready,
           u_dut.\g_leaf[14].u_leaf .s_up_valid, u_dut.\g_leaf[14].u_leaf .s_irq,
           u_dut.\g_leaf[14].u_leaf .s_ready,
           u_dut.\g_leaf[15].u_leaf .s_up_valid, u_dut.\g_leaf[15].u_leaf .s_irq,
           u_dut.\g_leaf[15].u_leaf .s_ready};

  // ---------------------------------------------------------------- clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------- checks
  // Every flop starts at X. From the second reset edge on, each control
  // output must be 0 or 1 at every sample point.
  always @(negedge clk) begin
    if (cycle >= 2) begin
      checked = checked + 1;
      if (top_controls === 1'bx || link_controls === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10)
          $display("FAIL cycle %0d rst_n=%b: ready=%b irq=%b pready=%b pslverr=%b fuse_read=%b fuse_prog=%b psel=%h penable=%h pwrite=%h wait=%h links=%b",
                   cycle, rst_n, ready, irq, pready, pslverr, fuse_read, fuse_prog,
                   apb_psel, apb_penable, apb_pwrite, ctrl_fuse_wait, link_controls);
      end
    end
  end

  // ---------------------------------------------------------------- run
  initial begin
    cycle   = 0;
    errors  = 0;
    checked = 0;
    rst_n   = 1'b0;

    // The flops hold X before the first edge, so some data output must too.
    #1 unknown_at_start = (^{prdata, fuse_addr, fuse_prog_addr, apb_paddr, apb_pwdata,
                             apb_pstrb, apb_pprot, ctrl_fuse_rdata} === 1'bx);
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    #1 rst_n = 1'b1;
    repeat (RUN_CYCLES) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    if (checked == 0) $display("FAIL no sample was checked");
    else if (!unknown_at_start) $display("FAIL gate_reset: the netlist did not start from X");
    else if (errors == 0)
      $display("PASS gate_reset: %0d samples, every control output known", checked);
    else $display("FAIL gate_reset: %0d of %0d samples with an unknown control output", errors, checked);
    $finish;
  end
endmodule

// =============================================================================
// tb_tan_stress.sv : stress testbench top of the hb_tan_stress build
// =============================================================================

module tb_tan_stress;
  import hb_tan_tb_pkg::*;

  localparam int LEAVES    = 4;
  localparam int FUSE_BITS = 8192;

  hb_tan_host_if host_if ();
  hb_tan_leaf_if leaf_if[LEAVES] ();

  logic                 clk;
  logic                 rst_n;
  logic                 m_fuse_read;
  logic [7:0]           m_fuse_addr;
  logic [31:0]          s_fuse_rdata;
  logic                 m_fuse_prog;
  logic [12:0]          m_fuse_prog_addr;

  // leaf controller-side vectors, leaf k at [k*W +: W]
  logic [LEAVES-1:0]    ctrl_rst_n;
  logic [LEAVES-1:0]    ctrl_irq;
  logic [LEAVES-1:0]    ctrl_ready;
  logic [LEAVES-1:0]    apb_psel;
  logic [LEAVES-1:0]    apb_penable;
  logic [LEAVES-1:0]    apb_pwrite;
  logic [LEAVES*12-1:0] apb_paddr;
  logic [LEAVES*32-1:0] apb_pwdata;
  logic [LEAVES*4-1:0]  apb_pstrb;
  logic [LEAVES*3-1:0]  apb_pprot;
  logic [LEAVES*32-1:0] apb_prdata;
  logic [LEAVES-1:0]    apb_pready;
  logic [LEAVES-1:0]    apb_pslverr;
  logic [LEAVES-1:0]    fuse_read;
  logic [LEAVES*7-1:0]  fuse_addr;
  logic [LEAVES*32-1:0] fuse_rdata;
  logic [LEAVES-1:0]    fuse_prog;
  logic [LEAVES*12-1:0] fuse_prog_addr;
  logic [LEAVES-1:0]    fuse_wait;

  assign clk   = host_if.clk;
  assign rst_n = host_if.rst_n;

  // ------------------------------------------------------------------- clock
  initial begin
    host_if.rst_n = 1'b0;
    host_if.clk   = 1'b0;
    forever #5 host_if.clk = ~host_if.clk;
  end

  // ------------------------------------------------------------------ leaves
  for (genvar k = 0; k < LEAVES; k++) begin : g_leaf
    assign leaf_if[k].clk            = clk;
    assign leaf_if[k].rst_n          = rst_n;
    assign ctrl_rst_n[k]             = leaf_if[k].ctrl_rst_n;
    assign ctrl_irq[k]               = leaf_if[k].ctrl_irq;
    assign ctrl_ready[k]             = leaf_if[k].ctrl_ready;
    assign leaf_if[k].psel           = apb_psel[k];
    assign leaf_if[k].penable        = apb_penable[k];
    assign leaf_if[k].pwrite         = apb_pwrite[k];
    assign leaf_if[k].paddr          = apb_paddr[k*12+:12];
    assign leaf_if[k].pwdata         = apb_pwdata[k*32+:32];
    assign leaf_if[k].pstrb          = apb_pstrb[k*4+:4];
    assign leaf_if[k].pprot          = apb_pprot[k*3+:3];
    assign apb_prdata[k*32+:32]      = leaf_if[k].prdata;
    assign apb_pready[k]             = leaf_if[k].pready;
    assign apb_pslverr[k]            = leaf_if[k].pslverr;
    assign fuse_read[k]              = leaf_if[k].fuse_read;
    assign fuse_addr[k*7+:7]         = leaf_if[k].fuse_addr;
    assign leaf_if[k].fuse_rdata     = fuse_rdata[k*32+:32];
    assign fuse_prog[k]              = leaf_if[k].fuse_prog;
    assign fuse_prog_addr[k*12+:12]  = leaf_if[k].fuse_prog_addr;
    assign leaf_if[k].fuse_wait      = fuse_wait[k];

    hb_tan_apb_slave #(.LEAF(k)) u_slave (.bus(leaf_if[k]));
  end

  // ---------------------------------------------------------------- network
  hb_tan_stress u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .irq                (host_if.irq),
      .ready              (host_if.ready),
      .s_apb_psel         (host_if.psel),
      .s_apb_penable      (host_if.penable),
      .s_apb_pwrite       (host_if.pwrite),
      .s_apb_paddr        (host_if.paddr),
      .s_apb_pwdata       (host_if.pwdata),
      .s_apb_pstrb        (host_if.pstrb),
      .s_apb_pprot        (host_if.pprot),
      .s_apb_prdata       (host_if.prdata),
      .s_apb_pready       (host_if.pready),
      .s_apb_pslverr      (host_if.pslverr),
      .m_fuse_read        (m_fuse_read),
      .m_fuse_addr        (m_fuse_addr),
      .s_fuse_rdata       (s_fuse_rdata),
      .m_fuse_prog        (m_fuse_prog),
      .m_fuse_prog_addr   (m_fuse_prog_addr),
      .ctrl_rst_n         (ctrl_rst_n),
      .ctrl_irq           (ctrl_irq),
      .ctrl_ready         (ctrl_ready),
      .m_apb_psel         (apb_psel),
      .m_apb_penable      (apb_penable),
      .m_apb_pwrite       (apb_pwrite),
      .m_apb_paddr        (apb_paddr),
      .m_apb_pwdata       (apb_pwdata),
      .m_apb_pstrb        (apb_pstrb),
      .m_apb_pprot        (apb_pprot),
      .m_apb_prdata       (apb_prdata),
      .m_apb_pready       (apb_pready),
      .m_apb_pslverr      (apb_pslverr),
      .s_ctrl_fuse_read     (fuse_read),
      .s_ctrl_fuse_addr     (fuse_addr),
      .s_ctrl_fuse_rdata    (fuse_rdata),
      .s_ctrl_fuse_prog     (fuse_prog),
      .s_ctrl_fuse_prog_addr(fuse_prog_addr),
      .s_ctrl_fuse_wait     (fuse_wait)
  );

  // --------------------------------------------------------------- fuse box
  hb_tan_fuse_box #(
      .FUSE_BITS    (FUSE_BITS),
      .ACCESS_CYCLES(6),
      .PULSE_CYCLES (12)
  ) u_fuse_box (
      .clk            (clk),
      .rst_n          (rst_n),
      .read           (m_fuse_read),
      .address        (m_fuse_addr),
      .read_data      (s_fuse_rdata),
      .program_pulse  (m_fuse_prog),
      .program_address(m_fuse_prog_addr)
  );

  // The box strobes are gated with the network reset, so they are low in its
  // first cycle already. The box model allows a strobe at the first reset
  // edge, which is why this bench checks the gating on its own.
  always @(negedge clk)
    if (rst_n === 1'b0 && (m_fuse_read !== 1'b0 || m_fuse_prog !== 1'b0))
      hb_tan_tb_pkg::fuse_box.errors.push_back($sformatf(
          "strobes read %b program %b in reset at cycle %0d", m_fuse_read, m_fuse_prog,
          host_if.cycle + 1));

  // --------------------------------------------------------------- coverage
  // Links in the order root, hub A to hub B, leaves 0 to 3, taken from the
  // unit ports that meet in the build top.
  hb_tan_stress_pkg::hb_tan_coverage coverage;

  wire [5:0]  link_dn_valid = {u_dut.leaf_dn_valid, u_dut.hub_b_dn_valid, u_dut.root_dn_valid};
  wire [47:0] link_dn_flit = {u_dut.leaf_dn_flit, u_dut.hub_b_dn_flit, u_dut.root_dn_flit};
  wire [5:0]  link_up_valid = {u_dut.leaf_up_valid, u_dut.hub_b_up_valid, u_dut.root_up_valid};
  wire [47:0] link_up_flit = {u_dut.leaf_up_flit, u_dut.hub_b_up_flit, u_dut.root_up_flit};
  wire [11:0] link_up_credit = {u_dut.leaf_up_credit, u_dut.hub_b_up_credit, u_dut.root_up_credit};

  initial coverage = new();

  always @(negedge clk)
    coverage.clock(rst_n, link_dn_valid, link_dn_flit, link_up_valid, link_up_flit,
                   link_up_credit, ctrl_rst_n, apb_psel, apb_penable, apb_pready,
                   fuse_read | fuse_prog, fuse_wait,
                   host_if.psel, host_if.penable, host_if.pwrite, host_if.paddr,
                   host_if.pready, host_if.pslverr);

  // --------------------------------------------------------------- test run
  initial begin
    static longint limit = 2000000;
    static string  name = "registers";
    static int     seed = 1;
    void'($value$plusargs("MAX_CYCLES=%d", limit));
    void'($value$plusargs("TEST=%s", name));
    void'($value$plusargs("SEED=%d", seed));
    wait (host_if.cycle >= limit);
    $display("FAIL stress/%s seed=%0d: cycle limit %0d reached", name, seed, limit);
    $fatal(1, "cycle limit");
  end

  initial begin
    virtual hb_tan_leaf_if leaves[LEAVES];
    bit    passed;
    string test = "registers";
    leaves[0] = leaf_if[0];
    leaves[1] = leaf_if[1];
    leaves[2] = leaf_if[2];
    leaves[3] = leaf_if[3];
    #1;
    void'($value$plusargs("TEST=%s", test));
    if (hb_tan_cover_tests_pkg::owns(test)) hb_tan_cover_tests_pkg::run(host_if, leaves, passed);
    else hb_tan_stress_tests_pkg::run(host_if, leaves, passed);
    if (!passed) $fatal(1, "test failed");
    $finish;
  end
endmodule

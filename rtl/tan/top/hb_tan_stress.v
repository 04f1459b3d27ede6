// =============================================================================
// hb_tan_stress.v : test tree with controller ports at the top
// =============================================================================

module hb_tan_stress #(
    parameter integer         FUSE_ADDR_BITS  = 12,
    parameter integer         MIN_WINDOW_BITS = 32,
    parameter         [127:0] WIN_BASE        = {32'd4096, 32'd2048, 32'd512, 32'd0},
    parameter         [127:0] WIN_SIZE        = {32'd4096, 32'd2048, 32'd1024, 32'd512}
) (
    clk,
    rst_n,
    irq,
    ready,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    m_fuse_read,
    m_fuse_addr,
    s_fuse_rdata,
    m_fuse_prog,
    m_fuse_prog_addr,
    ctrl_rst_n,
    ctrl_irq,
    ctrl_ready,
    m_apb_psel,
    m_apb_penable,
    m_apb_pwrite,
    m_apb_paddr,
    m_apb_pwdata,
    m_apb_pstrb,
    m_apb_pprot,
    m_apb_prdata,
    m_apb_pready,
    m_apb_pslverr,
    s_ctrl_fuse_read,
    s_ctrl_fuse_addr,
    s_ctrl_fuse_rdata,
    s_ctrl_fuse_prog,
    s_ctrl_fuse_prog_addr,
    s_ctrl_fuse_wait
);

  // ---------------------------------------------------------------- build
  localparam integer LEAVES = 4;
  localparam integer FUSE_BOX_BITS = 8192;
  localparam integer BOX_ADDR_BITS = $clog2(FUSE_BOX_BITS);
  localparam integer READ_CYCLES = 6;
  localparam integer PULSE_CYCLES = 12;

  // Hub A serves hub B on port 0 and leaves 2 and 3, hub B leaves 0 and 1.
  localparam integer HUB_A_PORTS = 3;
  localparam [HUB_A_PORTS*8-1:0] HUB_A_LOW = {8'd3, 8'd2, 8'd0};
  localparam [HUB_A_PORTS*8-1:0] HUB_A_HIGH = {8'd3, 8'd2, 8'd1};
  localparam integer HUB_B_PORTS = 2;
  localparam [HUB_B_PORTS*8-1:0] HUB_B_LOW = {8'd1, 8'd0};
  localparam [HUB_B_PORTS*8-1:0] HUB_B_HIGH = {8'd1, 8'd0};

  // ---------------------------------------------------------------- ports
  input wire clk;
  input wire rst_n;
  output wire irq;
  output wire ready;

  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [19:0] s_apb_paddr;
  input wire [31:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  input wire [2:0] s_apb_pprot;
  output wire [31:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  output wire m_fuse_read;
  output wire [BOX_ADDR_BITS-6:0] m_fuse_addr;
  input wire [31:0] s_fuse_rdata;
  output wire m_fuse_prog;
  output wire [BOX_ADDR_BITS-1:0] m_fuse_prog_addr;

  input wire [LEAVES-1:0] ctrl_rst_n;
  input wire [LEAVES-1:0] ctrl_irq;
  input wire [LEAVES-1:0] ctrl_ready;

  output wire [LEAVES-1:0] m_apb_psel;
  output wire [LEAVES-1:0] m_apb_penable;
  output wire [LEAVES-1:0] m_apb_pwrite;
  output wire [LEAVES*12-1:0] m_apb_paddr;
  output wire [LEAVES*32-1:0] m_apb_pwdata;
  output wire [LEAVES*4-1:0] m_apb_pstrb;
  output wire [LEAVES*3-1:0] m_apb_pprot;
  input wire [LEAVES*32-1:0] m_apb_prdata;
  input wire [LEAVES-1:0] m_apb_pready;
  input wire [LEAVES-1:0] m_apb_pslverr;

  input wire [LEAVES-1:0] s_ctrl_fuse_read;
  input wire [LEAVES*(FUSE_ADDR_BITS-5)-1:0] s_ctrl_fuse_addr;
  output wire [LEAVES*32-1:0] s_ctrl_fuse_rdata;
  input wire [LEAVES-1:0] s_ctrl_fuse_prog;
  input wire [LEAVES*FUSE_ADDR_BITS-1:0] s_ctrl_fuse_prog_addr;
  output wire [LEAVES-1:0] s_ctrl_fuse_wait;

  // ---------------------------------------------------------------- build checks
  hb_tan_window_check #(
      .LEAVES       (LEAVES),
      .FUSE_BOX_BITS(FUSE_BOX_BITS),
      .MIN_BITS     (MIN_WINDOW_BITS),
      .WIN_BASE     (WIN_BASE),
      .WIN_SIZE     (WIN_SIZE)
  ) u_window_check ();

  hb_tan_range_check #(
      .PORTS      (HUB_A_PORTS),
      .PORT_LOW   (HUB_A_LOW),
      .PORT_HIGH  (HUB_A_HIGH),
      .PARENT_LOW (0),
      .PARENT_HIGH(LEAVES - 1)
  ) u_hub_a_check ();

  hb_tan_range_check #(
      .PORTS      (HUB_B_PORTS),
      .PORT_LOW   (HUB_B_LOW),
      .PORT_HIGH  (HUB_B_HIGH),
      .PARENT_LOW ({24'd0, HUB_A_LOW[7:0]}),
      .PARENT_HIGH({24'd0, HUB_A_HIGH[7:0]})
  ) u_hub_b_check ();

  // ---------------------------------------------------------------- links
  wire                root_dn_valid;
  wire [         7:0] root_dn_flit;
  wire                root_up_valid;
  wire [         7:0] root_up_flit;
  wire [         1:0] root_up_credit;
  wire                root_irq;
  wire                root_ready;

  wire                hub_b_dn_valid;
  wire [         7:0] hub_b_dn_flit;
  wire                hub_b_up_valid;
  wire [         7:0] hub_b_up_flit;
  wire [         1:0] hub_b_up_credit;
  wire                hub_b_irq;
  wire                hub_b_ready;

  wire [  LEAVES-1:0] leaf_dn_valid;
  wire [LEAVES*8-1:0] leaf_dn_flit;
  wire [  LEAVES-1:0] leaf_up_valid;
  wire [LEAVES*8-1:0] leaf_up_flit;
  wire [LEAVES*2-1:0] leaf_up_credit;
  wire [  LEAVES-1:0] leaf_irq;
  wire [  LEAVES-1:0] leaf_ready;

  // ---------------------------------------------------------------- root
  hb_tan_root #(
      .LEAVES            (LEAVES),
      .FUSE_BOX_BITS     (FUSE_BOX_BITS),
      .WIN_BASE          (WIN_BASE),
      .WIN_SIZE          (WIN_SIZE),
      .READ_CYCLES_RESET (READ_CYCLES),
      .PULSE_CYCLES_RESET(PULSE_CYCLES)
  ) u_root (
      .clk             (clk),
      .rst_n           (rst_n),
      .irq             (irq),
      .ready           (ready),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .m_dn_valid      (root_dn_valid),
      .m_dn_flit       (root_dn_flit),
      .m_up_valid      (root_up_valid),
      .m_up_flit       (root_up_flit),
      .m_up_credit     (root_up_credit),
      .m_irq           (root_irq),
      .m_ready         (root_ready),
      .m_fuse_read     (m_fuse_read),
      .m_fuse_addr     (m_fuse_addr),
      .s_fuse_rdata    (s_fuse_rdata),
      .m_fuse_prog     (m_fuse_prog),
      .m_fuse_prog_addr(m_fuse_prog_addr)
  );

  // ---------------------------------------------------------------- hubs
  hb_tan_hub #(
      .PORTS    (HUB_A_PORTS),
      .PORT_LOW (HUB_A_LOW),
      .PORT_HIGH(HUB_A_HIGH)
  ) u_hub_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_dn_valid (root_dn_valid),
      .s_dn_flit  (root_dn_flit),
      .s_up_valid (root_up_valid),
      .s_up_flit  (root_up_flit),
      .s_up_credit(root_up_credit),
      .s_irq      (root_irq),
      .s_ready    (root_ready),
      .m_dn_valid ({leaf_dn_valid[3], leaf_dn_valid[2], hub_b_dn_valid}),
      .m_dn_flit  ({leaf_dn_flit[31:16], hub_b_dn_flit}),
      .m_up_valid ({leaf_up_valid[3], leaf_up_valid[2], hub_b_up_valid}),
      .m_up_flit  ({leaf_up_flit[31:16], hub_b_up_flit}),
      .m_up_credit({leaf_up_credit[7:4], hub_b_up_credit}),
      .m_irq      ({leaf_irq[3], leaf_irq[2], hub_b_irq}),
      .m_ready    ({leaf_ready[3], leaf_ready[2], hub_b_ready})
  );

  hb_tan_hub #(
      .PORTS    (HUB_B_PORTS),
      .PORT_LOW (HUB_B_LOW),
      .PORT_HIGH(HUB_B_HIGH)
  ) u_hub_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_dn_valid (hub_b_dn_valid),
      .s_dn_flit  (hub_b_dn_flit),
      .s_up_valid (hub_b_up_valid),
      .s_up_flit  (hub_b_up_flit),
      .s_up_credit(hub_b_up_credit),
      .s_irq      (hub_b_irq),
      .s_ready    (hub_b_ready),
      .m_dn_valid (leaf_dn_valid[1:0]),
      .m_dn_flit  (leaf_dn_flit[15:0]),
      .m_up_valid (leaf_up_valid[1:0]),
      .m_up_flit  (leaf_up_flit[15:0]),
      .m_up_credit(leaf_up_credit[3:0]),
      .m_irq      (leaf_irq[1:0]),
      .m_ready    (leaf_ready[1:0])
  );

  // ---------------------------------------------------------------- leaves
  genvar k;
  generate
    for (k = 0; k < LEAVES; k = k + 1) begin : g_leaf
      hb_tan_leaf #(
          .LEAF_ID       (k),
          .FUSE_ADDR_BITS(FUSE_ADDR_BITS)
      ) u_leaf (
          .clk             (clk),
          .rst_n           (rst_n),
          .s_dn_valid      (leaf_dn_valid[k]),
          .s_dn_flit       (leaf_dn_flit[k*8+:8]),
          .s_up_valid      (leaf_up_valid[k]),
          .s_up_flit       (leaf_up_flit[k*8+:8]),
          .s_up_credit     (leaf_up_credit[k*2+:2]),
          .s_irq           (leaf_irq[k]),
          .s_ready         (leaf_ready[k]),
          .ctrl_rst_n      (ctrl_rst_n[k]),
          .ctrl_irq        (ctrl_irq[k]),
          .ctrl_ready      (ctrl_ready[k]),
          .m_apb_psel      (m_apb_psel[k]),
          .m_apb_penable   (m_apb_penable[k]),
          .m_apb_pwrite    (m_apb_pwrite[k]),
          .m_apb_paddr     (m_apb_paddr[k*12+:12]),
          .m_apb_pwdata    (m_apb_pwdata[k*32+:32]),
          .m_apb_pstrb     (m_apb_pstrb[k*4+:4]),
          .m_apb_pprot     (m_apb_pprot[k*3+:3]),
          .m_apb_prdata    (m_apb_prdata[k*32+:32]),
          .m_apb_pready    (m_apb_pready[k]),
          .m_apb_pslverr   (m_apb_pslverr[k]),
          .s_fuse_read     (s_ctrl_fuse_read[k]),
          .s_fuse_addr     (s_ctrl_fuse_addr[k*(FUSE_ADDR_BITS-5)+:FUSE_ADDR_BITS-5]),
          .s_fuse_rdata    (s_ctrl_fuse_rdata[k*32+:32]),
          .s_fuse_prog     (s_ctrl_fuse_prog[k]),
          .s_fuse_prog_addr(s_ctrl_fuse_prog_addr[k*FUSE_ADDR_BITS+:FUSE_ADDR_BITS]),
          .s_fuse_wait     (s_ctrl_fuse_wait[k])
      );
    end
  endgenerate

endmodule

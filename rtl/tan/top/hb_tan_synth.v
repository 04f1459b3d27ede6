// =============================================================================
// hb_tan_synth.v : sixteen-leaf tree for synthesis
// =============================================================================

module hb_tan_synth (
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
  localparam integer LEAVES = 16;
  localparam integer FUSE_BOX_BITS = 65536;
  localparam integer BOX_ADDR_BITS = $clog2(FUSE_BOX_BITS);
  localparam integer FUSE_ADDR_BITS = 12;
  localparam integer WINDOW_BITS = 4096;
  localparam integer READ_CYCLES = 16;
  localparam integer PULSE_CYCLES = 64;

  // The upper hub gives four leaves to each lower hub.
  localparam integer HUB_PORTS = 4;
  localparam integer HUBS = LEAVES / HUB_PORTS;

  function [LEAVES*32-1:0] window_bases;
    input integer leaves;
    integer i;
    begin
      window_bases = {LEAVES * 32{1'b0}};
      for (i = 0; i < leaves; i = i + 1) begin
        window_bases[i*32+:32] = i * WINDOW_BITS;
      end
    end
  endfunction

  function [HUB_PORTS*8-1:0] port_bounds;
    input [7:0] first;
    input [7:0] step;
    input [7:0] offset;
    integer p;
    begin
      for (p = 0; p < HUB_PORTS; p = p + 1) begin
        port_bounds[p*8+:8] = first + p[7:0] * step + offset;
      end
    end
  endfunction

  localparam [LEAVES*32-1:0] WIN_BASE = window_bases(LEAVES);
  localparam [LEAVES*32-1:0] WIN_SIZE = {LEAVES{WINDOW_BITS[31:0]}};
  localparam [HUB_PORTS*8-1:0] UPPER_LOW = port_bounds(8'd0, HUB_PORTS[7:0], 8'd0);
  localparam [HUB_PORTS*8-1:0] UPPER_HIGH = port_bounds(
      8'd0, HUB_PORTS[7:0], HUB_PORTS[7:0] - 8'd1
  );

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
      .MIN_BITS     (1 << FUSE_ADDR_BITS),
      .WIN_BASE     (WIN_BASE),
      .WIN_SIZE     (WIN_SIZE)
  ) u_window_check ();

  hb_tan_range_check #(
      .PORTS      (HUB_PORTS),
      .PORT_LOW   (UPPER_LOW),
      .PORT_HIGH  (UPPER_HIGH),
      .PARENT_LOW (0),
      .PARENT_HIGH(LEAVES - 1)
  ) u_upper_check ();

  // ---------------------------------------------------------------- links
  wire                root_dn_valid;
  wire [         7:0] root_dn_flit;
  wire                root_up_valid;
  wire [         7:0] root_up_flit;
  wire [         1:0] root_up_credit;
  wire                root_irq;
  wire                root_ready;

  wire [    HUBS-1:0] hub_dn_valid;
  wire [  HUBS*8-1:0] hub_dn_flit;
  wire [    HUBS-1:0] hub_up_valid;
  wire [  HUBS*8-1:0] hub_up_flit;
  wire [  HUBS*2-1:0] hub_up_credit;
  wire [    HUBS-1:0] hub_irq;
  wire [    HUBS-1:0] hub_ready;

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
      .PORTS    (HUB_PORTS),
      .PORT_LOW (UPPER_LOW),
      .PORT_HIGH(UPPER_HIGH)
  ) u_upper (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_dn_valid (root_dn_valid),
      .s_dn_flit  (root_dn_flit),
      .s_up_valid (root_up_valid),
      .s_up_flit  (root_up_flit),
      .s_up_credit(root_up_credit),
      .s_irq      (root_irq),
      .s_ready    (root_ready),
      .m_dn_valid (hub_dn_valid),
      .m_dn_flit  (hub_dn_flit),
      .m_up_valid (hub_up_valid),
      .m_up_flit  (hub_up_flit),
      .m_up_credit(hub_up_credit),
      .m_irq      (hub_irq),
      .m_ready    (hub_ready)
  );

  genvar h;
  generate
    for (h = 0; h < HUBS; h = h + 1) begin : g_hub
      localparam [HUB_PORTS*8-1:0] LOW = port_bounds(UPPER_LOW[h*8+:8], 8'd1, 8'd0);

      hb_tan_range_check #(
          .PORTS      (HUB_PORTS),
          .PORT_LOW   (LOW),
          .PORT_HIGH  (LOW),
          .PARENT_LOW ({24'd0, UPPER_LOW[h*8+:8]}),
          .PARENT_HIGH({24'd0, UPPER_HIGH[h*8+:8]})
      ) u_check ();

      hb_tan_hub #(
          .PORTS    (HUB_PORTS),
          .PORT_LOW (LOW),
          .PORT_HIGH(LOW)
      ) u_hub (
          .clk        (clk),
          .rst_n      (rst_n),
          .s_dn_valid (hub_dn_valid[h]),
          .s_dn_flit  (hub_dn_flit[h*8+:8]),
          .s_up_valid (hub_up_valid[h]),
          .s_up_flit  (hub_up_flit[h*8+:8]),
          .s_up_credit(hub_up_credit[h*2+:2]),
          .s_irq      (hub_irq[h]),
          .s_ready    (hub_ready[h]),
          .m_dn_valid (leaf_dn_valid[h*HUB_PORTS+:HUB_PORTS]),
          .m_dn_flit  (leaf_dn_flit[h*HUB_PORTS*8+:HUB_PORTS*8]),
          .m_up_valid (leaf_up_valid[h*HUB_PORTS+:HUB_PORTS]),
          .m_up_flit  (leaf_up_flit[h*HUB_PORTS*8+:HUB_PORTS*8]),
          .m_up_credit(leaf_up_credit[h*HUB_PORTS*2+:HUB_PORTS*2]),
          .m_irq      (leaf_irq[h*HUB_PORTS+:HUB_PORTS]),
          .m_ready    (leaf_ready[h*HUB_PORTS+:HUB_PORTS])
      );
    end
  endgenerate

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

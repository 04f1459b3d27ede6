// =============================================================================
// tb_tan_test.sv : testbench top of the access network test build
// =============================================================================

module tb_tan_test;
  import hb_tan_probe_pkg::*;

  localparam int CONTROLLERS = 4;
  localparam int MEMORIES    = 4;
  localparam int ROW_BITS    = 9;
  localparam int COL_BITS    = 9;
  localparam int WORD_BITS   = 64;
  localparam int BOX_BITS    = 8192;
  localparam int BOX_READ    = 6;
  localparam int BOX_PULSE   = 12;
  localparam int ADDR_BITS   = ROW_BITS + 4;

  localparam int WINDOW_BASE[CONTROLLERS] = '{0, 1024, 3072, 4608};
  localparam int WINDOW_SIZE[CONTROLLERS] = '{1024, 2048, 1536, 1024};

  hb_tan_host_if host_if ();
  hb_tan_sys_if  sys_if ();

  logic                                      clk;
  logic                                      rst_n;
  logic [CONTROLLERS-1:0]                    ctrl_rst_n;

  // controller ports, controller k at [k*W +: W]
  logic [CONTROLLERS*MEMORIES-1:0]           m_mem_ce;
  logic [CONTROLLERS-1:0]                    m_mem_we;
  logic [CONTROLLERS*ADDR_BITS-1:0]          m_mem_addr;
  logic [CONTROLLERS*WORD_BITS-1:0]          m_mem_wdata;
  logic [CONTROLLERS-1:0]                    m_mem_spare_row;
  logic [CONTROLLERS-1:0]                    m_mem_spare_col;
  logic [CONTROLLERS*MEMORIES*WORD_BITS-1:0] s_mem_rdata;
  logic [CONTROLLERS-1:0]                    m_chain_shift;
  logic [CONTROLLERS-1:0]                    m_chain_si;
  logic [CONTROLLERS-1:0]                    s_chain_so;
  logic [CONTROLLERS-1:0]                    m_chain_update;

  // fuse box port
  logic                                      m_fuse_read;
  logic [$clog2(BOX_BITS)-6:0]               m_fuse_addr;
  logic [31:0]                               s_fuse_rdata;
  logic                                      m_fuse_prog;
  logic [$clog2(BOX_BITS)-1:0]               m_fuse_prog_addr;

  assign clk        = host_if.clk;
  assign rst_n      = host_if.rst_n;
  assign ctrl_rst_n = sys_if.ctrl_rst_n;

  // ------------------------------------------------------------------- clock
  initial begin
    host_if.rst_n     = 1'b0;
    sys_if.ctrl_rst_n = '0;
    host_if.clk       = 1'b0;
    forever #5 host_if.clk = ~host_if.clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------- DUT
  hb_tan_test u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_rst_n      (ctrl_rst_n),
      .irq             (host_if.irq),
      .ready           (host_if.ready),
      .s_apb_psel      (host_if.psel),
      .s_apb_penable   (host_if.penable),
      .s_apb_pwrite    (host_if.pwrite),
      .s_apb_paddr     (host_if.paddr),
      .s_apb_pwdata    (host_if.pwdata),
      .s_apb_pstrb     (host_if.pstrb),
      .s_apb_pprot     (host_if.pprot),
      .s_apb_prdata    (host_if.prdata),
      .s_apb_pready    (host_if.pready),
      .s_apb_pslverr   (host_if.pslverr),
      .m_fuse_read     (m_fuse_read),
      .m_fuse_addr     (m_fuse_addr),
      .s_fuse_rdata    (s_fuse_rdata),
      .m_fuse_prog     (m_fuse_prog),
      .m_fuse_prog_addr(m_fuse_prog_addr),
      .m_mem_ce        (m_mem_ce),
      .m_mem_we        (m_mem_we),
      .m_mem_addr      (m_mem_addr),
      .m_mem_wdata     (m_mem_wdata),
      .m_mem_spare_row (m_mem_spare_row),
      .m_mem_spare_col (m_mem_spare_col),
      .s_mem_rdata     (s_mem_rdata),
      .m_chain_shift   (m_chain_shift),
      .m_chain_si      (m_chain_si),
      .s_chain_so      (s_chain_so),
      .m_chain_update  (m_chain_update)
  );

  // ------------------------------------------------------------------ macros
  // Macro m of controller k registers as model 4k + m.
  for (genvar k = 0; k < CONTROLLERS; k++) begin : g_controller
    logic [MEMORIES:0] chain;

    assign chain[0]      = m_chain_si[k];
    assign s_chain_so[k] = chain[MEMORIES];

    for (genvar m = 0; m < MEMORIES; m++) begin : g_memory
      hb_sram_macro #(
          .MEMORY    (MEMORIES * k + m),
          .ROWS      (hb_tb_pkg::hb_geometry(1'b0, hb_tb_pkg::GEOM_ROWS, m)),
          .MUX_LOG2  (hb_tb_pkg::hb_geometry(1'b0, hb_tb_pkg::GEOM_MUX_LOG2, m)),
          .WIDTH     (hb_tb_pkg::hb_geometry(1'b0, hb_tb_pkg::GEOM_WIDTH, m)),
          .INTERLEAVE(hb_tb_pkg::hb_geometry(1'b0, hb_tb_pkg::GEOM_INTERLEAVE, m)),
          .SPARE_ROWS(hb_tb_pkg::hb_geometry(1'b0, hb_tb_pkg::GEOM_SPARE_ROWS, m)),
          .SPARE_COLS(hb_tb_pkg::hb_geometry(1'b0, hb_tb_pkg::GEOM_SPARE_COLS, m)),
          .ROW_BITS  (ROW_BITS),
          .COL_BITS  (COL_BITS),
          .WORD_BITS (WORD_BITS)
      ) u_macro (
          .clk         (clk),
          .rst_n       (ctrl_rst_n[k]),
          .ce          (m_mem_ce[k*MEMORIES+m]),
          .we          (m_mem_we[k]),
          .address     (m_mem_addr[k*ADDR_BITS+:ADDR_BITS]),
          .write_data  (m_mem_wdata[k*WORD_BITS+:WORD_BITS]),
          .spare_row   (m_mem_spare_row[k]),
          .spare_col   (m_mem_spare_col[k]),
          .read_data   (s_mem_rdata[(k*MEMORIES+m)*WORD_BITS+:WORD_BITS]),
          .chain_shift (m_chain_shift[k]),
          .chain_in    (chain[m]),
          .chain_update(m_chain_update[k]),
          .chain_out   (chain[m+1])
      );
    end
  end

  // ---------------------------------------------------------------- fuse box
  // The box's required read time and pulse width are the root's reset timing.
  hb_tan_fuse_box #(
      .FUSE_BITS    (BOX_BITS),
      .ACCESS_CYCLES(BOX_READ),
      .PULSE_CYCLES (BOX_PULSE)
  ) u_fuse_box (
      .clk            (clk),
      .rst_n          (rst_n),
      .read           (m_fuse_read),
      .address        (m_fuse_addr),
      .read_data      (s_fuse_rdata),
      .program_pulse  (m_fuse_prog),
      .program_address(m_fuse_prog_addr)
  );

  // Accesses at the box port, by window
  logic                        box_read_before;
  logic                        box_prog_before;
  logic [$clog2(BOX_BITS)-6:0] box_addr_before;
  logic [$clog2(BOX_BITS)-1:0] box_prog_addr_before;
  logic                        rst_before;

  function automatic int window_of(int address);
    for (int k = 0; k < CONTROLLERS; k++)
      if (address >= WINDOW_BASE[k] && address < WINDOW_BASE[k] + WINDOW_SIZE[k]) return k;
    return -1;
  endfunction

  always @(posedge clk) begin
    automatic bit new_read = m_fuse_read === 1'b1 &&
        !(box_read_before && m_fuse_addr == box_addr_before);
    automatic bit new_pulse = m_fuse_prog === 1'b1 &&
        !(box_prog_before && m_fuse_prog_addr == box_prog_addr_before);

    if (clear_request) begin
      for (int k = 0; k < CONTROLLERS; k++) begin
        box_reads[k]  <= 0;
        box_pulses[k] <= 0;
      end
      box_outside <= 0;
    end else if (rst_n) begin
      if (new_read) begin
        automatic int window = window_of(32 * int'(m_fuse_addr));
        if (window < 0) box_outside <= box_outside + 1;
        else box_reads[window] <= box_reads[window] + 1;
      end
      if (new_pulse) begin
        automatic int window = window_of(int'(m_fuse_prog_addr));
        if (window < 0) box_outside <= box_outside + 1;
        else box_pulses[window] <= box_pulses[window] + 1;
      end
    end

    // first edge that samples the network reset
    if (!rst_n && rst_before) events.push_back('{EVENT_NET_RESET, -1, 1'b0, 0, 32'h0, cycle + 1});
    rst_before <= rst_n;

    box_prog             <= m_fuse_prog === 1'b1;
    box_read_before      <= m_fuse_read === 1'b1 && rst_n;
    box_prog_before      <= m_fuse_prog === 1'b1 && rst_n;
    box_addr_before      <= m_fuse_addr;
    box_prog_addr_before <= m_fuse_prog_addr;
  end

  // The box strobes are gated with the network reset, so they are low in its
  // first cycle already. The box model allows a strobe at the first reset
  // edge, which is why this bench checks the gating on its own.
  always @(negedge clk)
    if (rst_n === 1'b0 && (m_fuse_read !== 1'b0 || m_fuse_prog !== 1'b0))
      hb_tan_tb_pkg::fuse_box.errors.push_back($sformatf(
          "strobes read %b program %b in reset at cycle %0d", m_fuse_read, m_fuse_prog,
          cycle + 1));

  // --------------------------------------------------------------- test run
  initial begin
    static longint limit = 20000000;
    static string  name = "broadcast_start";
    static int     seed = 1;
    void'($value$plusargs("MAX_CYCLES=%d", limit));
    void'($value$plusargs("TEST=%s", name));
    void'($value$plusargs("SEED=%d", seed));
    wait (host_if.cycle >= limit);
    $display("FAIL tan_test/%s seed=%0d: cycle limit %0d reached", name, seed, limit);
    $fatal(1, "cycle limit");
  end

  initial begin
    static bit passed;
    #1;
    hb_tan_sys_pkg::run(host_if, sys_if, passed);
    if (!passed) $fatal(1, "test failed");
    $finish;
  end
endmodule

// Every leaf reports its controller-side fuse traffic, ready and irq.
bind hb_tan_leaf hb_tan_leaf_probe #(
    .LEAF          (LEAF_ID),
    .FUSE_ADDR_BITS(FUSE_ADDR_BITS)
) u_sys_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctrl_rst_n    (ctrl_rst_n),
    .ctrl_ready    (ctrl_ready),
    .ctrl_irq      (ctrl_irq),
    .fuse_read     (s_fuse_read),
    .fuse_addr     (s_fuse_addr),
    .fuse_rdata    (s_fuse_rdata),
    .fuse_prog     (s_fuse_prog),
    .fuse_prog_addr(s_fuse_prog_addr),
    .fuse_wait     (s_fuse_wait)
);

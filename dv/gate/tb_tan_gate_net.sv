// =============================================================================
// tb_tan_gate_net.sv : network test on the hb_tan_synth netlist
// =============================================================================

`timescale 1ns / 10ps

module tb_tan_gate_net;
  import hb_tan_tb_pkg::*;
  import hb_tan_gate_pkg::*;

  // ---------------------------------------------------------------- build
  localparam int LEAVES         = 16;
  localparam int FUSE_BITS      = 65536;
  localparam int WINDOW_BITS    = 4096;
  localparam int READ_CYCLES    = 16;
  localparam int PULSE_CYCLES   = 64;
  localparam int BOX_ADDR_BITS  = 16;
  localparam int FUSE_ADDR_BITS = 12;
  localparam int RESET_CYCLES   = 8;
  localparam int CYCLE_LIMIT    = 20000;

  localparam int BROADCAST = 254;
  localparam int ROOT      = 255;

  // root register offsets
  localparam bit [11:0] REG_LEAVES      = 12'h000;
  localparam bit [11:0] REG_FUSE_BITS   = 12'h004;
  localparam bit [11:0] REG_FUSE_TIMING = 12'h008;
  localparam bit [11:0] REG_FUSE_READS  = 12'h00C;
  localparam bit [11:0] REG_FUSE_PULSES = 12'h010;
  localparam bit [11:0] REG_REFUSED     = 12'h014;
  localparam bit [11:0] REG_REFUSED_ID  = 12'h018;
  localparam bit [11:0] REG_IRQ_STATUS  = 12'h01C;
  localparam bit [11:0] REG_IRQ_ENABLE  = 12'h020;
  localparam bit [11:0] REG_READY       = 12'h024;

  localparam bit [31:0] TIMING_RESET = {16'(PULSE_CYCLES), 11'd0, 5'(READ_CYCLES)};

  hb_tan_host_if host_if ();
  hb_tan_leaf_if leaf_if[LEAVES] ();

  logic                                 clk;
  logic                                 rst_n;
  logic                                 box_read;
  logic [BOX_ADDR_BITS-6:0]             box_address;
  logic [31:0]                          box_data;
  logic                                 box_program;
  logic [BOX_ADDR_BITS-1:0]             box_program_address;

  logic [LEAVES-1:0]                    ctrl_rst_n;
  logic [LEAVES-1:0]                    ctrl_irq;
  logic [LEAVES-1:0]                    ctrl_ready;
  logic [LEAVES-1:0]                    apb_psel;
  logic [LEAVES-1:0]                    apb_penable;
  logic [LEAVES-1:0]                    apb_pwrite;
  logic [LEAVES*12-1:0]                 apb_paddr;
  logic [LEAVES*32-1:0]                 apb_pwdata;
  logic [LEAVES*4-1:0]                  apb_pstrb;
  logic [LEAVES*3-1:0]                  apb_pprot;
  logic [LEAVES*32-1:0]                 apb_prdata;
  logic [LEAVES-1:0]                    apb_pready;
  logic [LEAVES-1:0]                    apb_pslverr;
  logic [LEAVES-1:0]                    fuse_read;
  logic [LEAVES*(FUSE_ADDR_BITS-5)-1:0] fuse_addr;
  logic [LEAVES*32-1:0]                 fuse_rdata;
  logic [LEAVES-1:0]                    fuse_prog;
  logic [LEAVES*FUSE_ADDR_BITS-1:0]     fuse_prog_addr;
  logic [LEAVES-1:0]                    fuse_wait;

  hb_tan_scoreboard                     board;
  hb_tan_host_driver                    host;
  hb_tan_gate_requester                 requester[LEAVES];
  virtual hb_tan_leaf_if                leaf_vif[LEAVES];
  hb_tan_rng                            rng;
  longint unsigned                      seed;

  assign clk   = host_if.clk;
  assign rst_n = host_if.rst_n;

  // ---------------------------------------------------------------- clock
  initial begin
    host_if.rst_n = 1'b0;
    host_if.clk   = 1'b0;
    forever #5 host_if.clk = ~host_if.clk;
  end

  // ---------------------------------------------------------------- leaves
  for (genvar k = 0; k < LEAVES; k++) begin : g_leaf
    assign leaf_if[k].clk                            = clk;
    assign leaf_if[k].rst_n                          = rst_n;
    assign ctrl_rst_n[k]                             = leaf_if[k].ctrl_rst_n;
    assign ctrl_irq[k]                               = leaf_if[k].ctrl_irq;
    assign ctrl_ready[k]                             = leaf_if[k].ctrl_ready;
    assign leaf_if[k].psel                           = apb_psel[k];
    assign leaf_if[k].penable                        = apb_penable[k];
    assign leaf_if[k].pwrite                         = apb_pwrite[k];
    assign leaf_if[k].paddr                          = apb_paddr[k*12+:12];
    assign leaf_if[k].pwdata                         = apb_pwdata[k*32+:32];
    assign leaf_if[k].pstrb                          = apb_pstrb[k*4+:4];
    assign leaf_if[k].pprot                          = apb_pprot[k*3+:3];
    assign apb_prdata[k*32+:32]                      = leaf_if[k].prdata;
    assign apb_pready[k]                             = leaf_if[k].pready;
    assign apb_pslverr[k]                            = leaf_if[k].pslverr;
    assign fuse_read[k]                              = leaf_if[k].fuse_read;
    assign fuse_addr[k*(FUSE_ADDR_BITS-5)+:7]        = leaf_if[k].fuse_addr;
    assign leaf_if[k].fuse_rdata                     = fuse_rdata[k*32+:32];
    assign fuse_prog[k]                              = leaf_if[k].fuse_prog;
    assign fuse_prog_addr[k*FUSE_ADDR_BITS+:12]      = leaf_if[k].fuse_prog_addr;
    assign leaf_if[k].fuse_wait                      = fuse_wait[k];

    hb_tan_gate_slave #(.LEAF(k)) u_slave (.bus(leaf_if[k]));

    initial begin
      leaf_if[k].ctrl_rst_n = 1'b1;
      leaf_if[k].ctrl_irq   = 1'b0;
      leaf_if[k].ctrl_ready = 1'b1;
      leaf_vif[k]           = leaf_if[k];
    end
  end

  // ---------------------------------------------------------------- network
  hb_tan_synth u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .irq                  (host_if.irq),
      .ready                (host_if.ready),
      .s_apb_psel           (host_if.psel),
      .s_apb_penable        (host_if.penable),
      .s_apb_pwrite         (host_if.pwrite),
      .s_apb_paddr          (host_if.paddr),
      .s_apb_pwdata         (host_if.pwdata),
      .s_apb_pstrb          (host_if.pstrb),
      .s_apb_pprot          (host_if.pprot),
      .s_apb_prdata         (host_if.prdata),
      .s_apb_pready         (host_if.pready),
      .s_apb_pslverr        (host_if.pslverr),
      .m_fuse_read          (box_read),
      .m_fuse_addr          (box_address),
      .s_fuse_rdata         (box_data),
      .m_fuse_prog          (box_program),
      .m_fuse_prog_addr     (box_program_address),
      .ctrl_rst_n           (ctrl_rst_n),
      .ctrl_irq             (ctrl_irq),
      .ctrl_ready           (ctrl_ready),
      .m_apb_psel           (apb_psel),
      .m_apb_penable        (apb_penable),
      .m_apb_pwrite         (apb_pwrite),
      .m_apb_paddr          (apb_paddr),
      .m_apb_pwdata         (apb_pwdata),
      .m_apb_pstrb          (apb_pstrb),
      .m_apb_pprot          (apb_pprot),
      .m_apb_prdata         (apb_prdata),
      .m_apb_pready         (apb_pready),
      .m_apb_pslverr        (apb_pslverr),
      .s_ctrl_fuse_read     (fuse_read),
      .s_ctrl_fuse_addr     (fuse_addr),
      .s_ctrl_fuse_rdata    (fuse_rdata),
      .s_ctrl_fuse_prog     (fuse_prog),
      .s_ctrl_fuse_prog_addr(fuse_prog_addr),
      .s_ctrl_fuse_wait     (fuse_wait)
  );

  hb_tan_fuse_box #(
      .FUSE_BITS    (FUSE_BITS),
      .ACCESS_CYCLES(READ_CYCLES),
      .PULSE_CYCLES (PULSE_CYCLES)
  ) u_box (
      .clk            (clk),
      .rst_n          (rst_n),
      .read           (box_read),
      .address        (box_address),
      .read_data      (box_data),
      .program_pulse  (box_program),
      .program_address(box_program_address)
  );

  // ---------------------------------------------------------------- window fault
  // No leaf of this build can address past its 4,096-bit window, so a
  // refused request is made by forcing bit 4 of flit 3 (fuse address bit 12)
  // on the leaf's up link. Only leaves 4 and 11 are wired for it.
  int inject_leaf = -1;
  int injected    = 0;
  int flit_index  = 0;
  bit forcing     = 0;

  function automatic bit up_valid(int leaf);
    case (leaf)
      4:       return u_dut.\leaf_up_valid[4] ;
      11:      return u_dut.\leaf_up_valid[11] ;
      default: return 1'b0;
    endcase
  endfunction

  always @(negedge clk) begin
    if (forcing) begin
      case (inject_leaf)
        4:       release u_dut.\leaf_up_flit[36] ;
        11:      release u_dut.\leaf_up_flit[92] ;
        default: ;
      endcase
      forcing     = 1'b0;
      inject_leaf = -1;
    end
    if (inject_leaf >= 0 && up_valid(inject_leaf)) begin
      if (flit_index == 3) begin
        case (inject_leaf)
          4:       force u_dut.\leaf_up_flit[36]  = 1'b1;
          11:      force u_dut.\leaf_up_flit[92]  = 1'b1;
          default: ;
        endcase
        forcing = 1'b1;
        injected++;
      end
      flit_index++;
    end else begin
      flit_index = 0;
    end
  end

  // ---------------------------------------------------------------- reset values
  // From the second reset edge on, the gated outputs must hold their reset
  // values.
  int reset_edges = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      reset_edges++;
      if (reset_edges >= 2 && board != null) begin
        void'(board.check(host_if.pready === 1'b0, "PREADY low in reset"));
        void'(board.check(fuse_wait === '1, "every wait output high in reset"));
        void'(board.check(apb_psel === '0 && apb_penable === '0, "leaf APB idle in reset"));
        void'(board.check(box_read === 1'b0 && box_program === 1'b0, "fuse box port low in reset"));
      end
    end
  end

  // ---------------------------------------------------------------- host helpers
  int slave_marks[LEAVES];

  function automatic void mark_slaves();
    foreach (slave_marks[k]) slave_marks[k] = slaves[k].log.size();
  endfunction

  // Every leaf in expected saw count new transfers, every other leaf none.
  function automatic void check_slaves(bit [LEAVES-1:0] expected, string what, int count = 1);
    for (int k = 0; k < LEAVES; k++)
      void'(board.compare(slaves[k].transfers_since(slave_marks[k]), expected[k] ? count : 0,
                          $sformatf("%s: transfers at leaf %0d", what, k)));
  endfunction

  function automatic string access_name(bit write);
    if (write) return "write";
    return "read";
  endfunction

  function automatic string fuse_name(bit pulse);
    if (pulse) return "program";
    return "read";
  endfunction

  task automatic host_access(bit write, int id, bit [11:0] offset, bit [31:0] data,
                             bit [3:0] strobe, output bit [31:0] read_data, output bit error);
    bit completed;
    host.transfer(write, tan_address(id, offset), data, strobe, read_data, error, completed);
    void'(board.check(completed, $sformatf("%s of %0d:%03h completed", access_name(write),
                                           id, offset)));
  endtask

  task automatic expect_read(int id, bit [11:0] offset, bit [31:0] expected, bit error,
                             string what);
    bit [31:0] data;
    bit        got_error;
    host_access(1'b0, id, offset, 32'h0, 4'h0, data, got_error);
    void'(board.compare(data, expected, {what, " PRDATA"}));
    void'(board.compare(got_error, error, {what, " PSLVERR"}));
  endtask

  task automatic expect_write(int id, bit [11:0] offset, bit [31:0] data, bit [3:0] strobe,
                              bit error, string what);
    bit [31:0] ignored;
    bit        got_error;
    host_access(1'b1, id, offset, data, strobe, ignored, got_error);
    void'(board.compare(got_error, error, {what, " PSLVERR"}));
  endtask

  function automatic bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobe);
    for (int k = 0; k < 4; k++)
      if (strobe[k]) old[k*8+:8] = data[k*8+:8];
    return old;
  endfunction

  function automatic bit check_transfer(hb_tan_apb_transfer transfer, bit write,
                                        bit [11:0] offset, bit [31:0] data, bit [3:0] strobe,
                                        string what);
    if (!board.check(transfer != null, {what, " transfer logged"})) return 0;
    void'(board.compare(transfer.write, write, {what, " PWRITE"}));
    void'(board.compare(transfer.paddr, offset, {what, " PADDR"}));
    void'(board.compare(transfer.pstrb, write ? strobe : 4'h0, {what, " PSTRB"}));
    if (write) void'(board.compare(transfer.pwdata, data, {what, " PWDATA"}));
    void'(board.check(transfer.completed, {what, " ended with PREADY"}));
    return 1;
  endfunction

  // ---------------------------------------------------------------- root registers
  task automatic root_registers();
    board.note("root registers");
    mark_slaves();
    expect_read(ROOT, REG_LEAVES, LEAVES, 0, "LEAVES");
    expect_read(ROOT, REG_FUSE_BITS, FUSE_BITS, 0, "FUSE_BITS");
    expect_read(ROOT, REG_FUSE_TIMING, TIMING_RESET, 0, "FUSE_TIMING at reset");
    expect_read(ROOT, REG_FUSE_READS, 0, 0, "FUSE_READS at reset");
    expect_read(ROOT, REG_FUSE_PULSES, 0, 0, "FUSE_PULSES at reset");
    expect_read(ROOT, REG_REFUSED, 0, 0, "REFUSED at reset");
    expect_read(ROOT, REG_REFUSED_ID, 0, 0, "REFUSED_ID at reset");
    expect_read(ROOT, REG_IRQ_STATUS, 0, 0, "IRQ_STATUS at reset");
    expect_read(ROOT, REG_IRQ_ENABLE, 0, 0, "IRQ_ENABLE at reset");
    expect_read(ROOT, REG_READY, 1, 0, "READY with every controller ready");
    void'(board.check(host_if.ready === 1'b1, "ready output high"));

    expect_write(ROOT, REG_FUSE_TIMING, 32'h0025_0007, 4'hF, 0, "FUSE_TIMING write");
    expect_read(ROOT, REG_FUSE_TIMING, 32'h0025_0007, 0, "FUSE_TIMING read back");
    expect_write(ROOT, REG_FUSE_TIMING, TIMING_RESET, 4'hF, 0, "FUSE_TIMING restore");
    expect_read(ROOT, REG_FUSE_TIMING, TIMING_RESET, 0, "FUSE_TIMING restored");
    expect_write(ROOT, REG_IRQ_ENABLE, 32'h1, 4'hF, 0, "IRQ_ENABLE write");
    expect_write(ROOT, REG_IRQ_ENABLE, 32'h3, 4'h3, 1, "IRQ_ENABLE write without every strobe");
    expect_read(ROOT, REG_IRQ_ENABLE, 32'h1, 0, "IRQ_ENABLE read back");
    expect_write(ROOT, REG_LEAVES, 32'h55, 4'hF, 1, "write to LEAVES");
    expect_read(ROOT, REG_LEAVES, LEAVES, 0, "LEAVES after the write");
    expect_read(ROOT, 12'h028, 0, 1, "read of an unlisted offset");

    // ready summary: 2 (H + 1) + 2 cycles for H = 2
    leaf_if[9].ctrl_ready = 1'b0;
    repeat (12) @(posedge clk);
    expect_read(ROOT, REG_READY, 0, 0, "READY with leaf 9 not ready");
    void'(board.check(host_if.ready === 1'b0, "ready output low with leaf 9 not ready"));
    leaf_if[9].ctrl_ready = 1'b1;
    repeat (12) @(posedge clk);
    expect_read(ROOT, REG_READY, 1, 0, "READY with leaf 9 ready again");

    check_slaves('0, "root registers");
  endtask

  // ---------------------------------------------------------------- unicast
  task automatic unicast(int leaf, bit [11:0] offset, bit [31:0] data, bit [3:0] strobe);
    string     what = $sformatf("leaf %0d", leaf);
    bit [31:0] expected = merge(slaves[leaf].words[offset[11:2]], data, strobe);
    int        mark;

    mark_slaves();
    mark = slaves[leaf].log.size();
    expect_write(leaf, offset, data, strobe, 0, {what, " write"});
    expect_read(leaf, offset, expected, 0, {what, " read"});
    check_slaves(LEAVES'(1) << leaf, what, 2);
    if (slaves[leaf].log.size() - mark == 2) begin
      void'(check_transfer(slaves[leaf].log[mark], 1, offset, data, strobe, {what, " write"}));
      void'(check_transfer(slaves[leaf].log[mark+1], 0, offset, 0, 0, {what, " read"}));
    end
  endtask

  task automatic unicast_traffic();
    int leaves[4] = '{0, 5, 10, 15};
    board.note("unicast");
    foreach (leaves[k])
      unicast(leaves[k], 12'(rng.below(512) * 4), rng.next(), 4'(rng.range(1, 15)));

    // a register that the controller refuses
    mark_slaves();
    expect_read(7, 12'h804, 0, 1, "refused register at leaf 7");
    check_slaves(16'h0080, "refused register");
  endtask

  // ---------------------------------------------------------------- broadcast
  task automatic broadcast();
    bit [11:0] offset = 12'h040;
    bit [31:0] data   = rng.next();

    board.note("broadcast write");
    mark_slaves();
    expect_write(BROADCAST, offset, data, 4'hF, 0, "broadcast write");
    check_slaves('1, "broadcast write");
    for (int k = 0; k < LEAVES; k++)
      if (slaves[k].log.size() > slave_marks[k])
        void'(check_transfer(slaves[k].log[slave_marks[k]], 1, offset, data, 4'hF,
                             $sformatf("broadcast at leaf %0d", k)));
    expect_read(3, offset, data, 0, "leaf 3 after the broadcast");

    mark_slaves();
    expect_write(BROADCAST, 12'h808, data, 4'hF, 1, "broadcast write that every leaf refuses");
    check_slaves('1, "refused broadcast");
  endtask

  // ---------------------------------------------------------------- refused host accesses
  task automatic refused_host();
    board.note("refused host accesses");
    mark_slaves();
    expect_read(LEAVES, 12'h000, 0, 1, "read of identifier 16");
    expect_write(LEAVES, 12'h000, 32'h1234_5678, 4'hF, 1, "write to identifier 16");
    expect_write(200, 12'h010, 32'h1234_5678, 4'hF, 1, "write to identifier 200");
    expect_read(BROADCAST, 12'h000, 0, 1, "broadcast read");
    check_slaves('0, "refused host accesses");
  endtask

  // ---------------------------------------------------------------- fuse traffic
  int fuse_reads;
  int fuse_pulses;

  task automatic fuse_leaf(int leaf, int count);
    int        base = leaf * WINDOW_BITS;
    int        bit_address = rng.below(WINDOW_BITS);
    int        word = bit_address / 32;
    int        other = (word + 1 + rng.below(WINDOW_BITS / 32 - 1)) % (WINDOW_BITS / 32);
    bit [31:0] start_value = rng.next();
    bit [31:0] other_value = rng.next();
    bit [31:0] data;
    bit        answered;
    string     what = $sformatf("leaf %0d", leaf);

    // The bit starts at zero, so the read after the program shows the pulse.
    start_value[bit_address%32] = 1'b0;
    fuse_box.preload_word(base / 32 + word, start_value);
    fuse_box.preload_word(base / 32 + other, other_value);

    requester[leaf].access(1'b1, bit_address, count, data, answered);
    void'(board.check(answered, {what, " program answered"}));
    void'(board.compare(data, 0, {what, " program data"}));
    void'(board.compare(fuse_box.pulses_on(base + bit_address), 1,
                        $sformatf("%s pulses on bit %0d", what, base + bit_address)));
    void'(board.check(fuse_box.fuse[base+bit_address], $sformatf("%s bit %0d set", what,
                                                                base + bit_address)));

    requester[leaf].access(1'b0, word, count, data, answered);
    void'(board.check(answered, {what, " read answered"}));
    void'(board.compare(data, start_value | (32'h1 << (bit_address % 32)),
                        $sformatf("%s word %0d after the program", what, word)));

    requester[leaf].access(1'b0, other, count + 2, data, answered);
    void'(board.check(answered, {what, " second read answered"}));
    void'(board.compare(data, other_value, $sformatf("%s word %0d", what, other)));
    void'(board.compare(fuse_box.reads_of(base / 32 + other), 1,
                        $sformatf("%s reads of box word %0d", what, base / 32 + other)));
    fuse_pulses += 1;
    fuse_reads  += 2;
  endtask

  // Five leaves on four hubs at once, with own counts shorter and longer than
  // the network's answer, and a register access to another leaf in the middle.
  task automatic fuse_traffic();
    int leaves[5] = '{2, 6, 9, 13, 14};
    int counts[5] = '{1, 150, 3, 40, 2};

    board.note("fuse traffic");
    fuse_box.clear_counts();
    fuse_reads  = 0;
    fuse_pulses = 0;
    fork
      fuse_leaf(leaves[0], counts[0]);
      fuse_leaf(leaves[1], counts[1]);
      fuse_leaf(leaves[2], counts[2]);
      fuse_leaf(leaves[3], counts[3]);
      fuse_leaf(leaves[4], counts[4]);
      begin
        repeat (30) @(posedge clk);
        unicast(8, 12'h100, rng.next(), 4'hF);
      end
    join

    void'(board.compare(fuse_box.pulses, fuse_pulses, "pulses at the fuse box"));
    void'(board.compare(fuse_box.reads, fuse_reads, "reads at the fuse box"));
    void'(board.compare(fuse_box.history.size(), fuse_pulses + fuse_reads,
                        "accesses at the fuse box"));
    expect_read(ROOT, REG_FUSE_READS, fuse_reads, 0, "FUSE_READS");
    expect_read(ROOT, REG_FUSE_PULSES, fuse_pulses, 0, "FUSE_PULSES");
    expect_read(ROOT, REG_REFUSED, 0, 0, "REFUSED after legal traffic");
  endtask

  // ---------------------------------------------------------------- refusal
  task automatic refused_fuse(int leaf, bit pulse, int refusals);
    int        address = pulse ? rng.below(WINDOW_BITS) : rng.below(WINDOW_BITS / 32);
    int        accesses = fuse_box.history.size();
    int        forced = injected;
    bit [31:0] data;
    bit        answered;
    string     what = $sformatf("leaf %0d refused %s", leaf, fuse_name(pulse));

    if (!pulse) fuse_box.preload_word(leaf * WINDOW_BITS / 32 + address, 32'hFFFF_FFFF);
    inject_leaf = leaf;
    requester[leaf].access(pulse, address, 1, data, answered);
    void'(board.compare(injected - forced, 1, {what, " address forced out of the window"}));
    void'(board.check(answered, {what, " answered"}));
    void'(board.compare(data, 0, {what, " data"}));
    void'(board.compare(fuse_box.history.size(), accesses, {what, " accesses at the fuse box"}));
    if (pulse)
      void'(board.check(!fuse_box.fuse[leaf*WINDOW_BITS+address] &&
                        !fuse_box.fuse[leaf*WINDOW_BITS+address+WINDOW_BITS],
                        {what, " left the bits clear"}));
    expect_read(ROOT, REG_REFUSED, refusals, 0, {what, " REFUSED"});
    expect_read(ROOT, REG_REFUSED_ID, leaf, 0, {what, " REFUSED_ID"});
    expect_read(ROOT, REG_IRQ_STATUS, 1, 0, {what, " IRQ_STATUS"});
    void'(board.check(host_if.irq === 1'b1, {what, " irq output high"}));
  endtask

  task automatic refusals();
    board.note("refused fuse requests");
    void'(board.check(host_if.irq === 1'b0, "irq output low before a refusal"));
    refused_fuse(4, 1'b0, 1);
    refused_fuse(11, 1'b1, 2);
    expect_read(ROOT, REG_FUSE_READS, fuse_reads, 0, "FUSE_READS after the refusals");
    expect_read(ROOT, REG_FUSE_PULSES, fuse_pulses, 0, "FUSE_PULSES after the refusals");

    expect_write(ROOT, REG_IRQ_STATUS, 32'h1, 4'hF, 0, "IRQ_STATUS clear");
    expect_read(ROOT, REG_IRQ_STATUS, 0, 0, "IRQ_STATUS after the clear");
    repeat (3) @(posedge clk);
    void'(board.check(host_if.irq === 1'b0, "irq output low after the clear"));
  endtask

  // ---------------------------------------------------------------- model errors
  function automatic void collect_errors();
    string messages[$];
    foreach (slaves[k]) messages = {messages, slaves[k].errors};
    foreach (requester[k]) messages = {messages, requester[k].errors};
    messages = {messages, fuse_box.errors};
    foreach (messages[k]) void'(board.check(0, messages[k]));
    void'(board.compare(messages.size(), 0, "stand-in and fuse box errors"));
  endfunction

  // ---------------------------------------------------------------- watchdog
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $display("FAIL gate/tan_net: not finished in %0d cycles", CYCLE_LIMIT);
    $finish;
  end

  // ---------------------------------------------------------------- run
  initial begin
    // The leaf and slave blocks fill in their handles at time zero.
    #1 seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    rng   = new(seed * 64'd977 + 64'd3);
    board = new("tan_net", "gate", int'(seed));
    host  = new(host_if);
    host.idle();
    foreach (requester[k]) begin
      requester[k] = new(k, leaf_vif[k]);
      requester[k].idle();
    end

    // Every flop starts from a random value, so the data outputs cannot all
    // be zero before the first edge.
    void'(board.check({host_if.prdata, apb_pwdata, box_address, fuse_rdata} != '0,
                      "netlist started from random state"));
    repeat (RESET_CYCLES) @(posedge clk);
    #1 host_if.rst_n = 1'b1;
    foreach (requester[k]) begin
      automatic int index = k;
      fork
        requester[index].watch();
      join_none
    end
    foreach (slaves[k]) slaves[k].wait_percent = 25;
    repeat (12) @(posedge clk);

    root_registers();
    unicast_traffic();
    broadcast();
    refused_host();
    fuse_traffic();
    refusals();

    repeat (4) @(posedge clk);
    collect_errors();
    board.measure("gate_tan_net_cycles", host_if.cycle);
    board.report();
    $finish;
  end
endmodule

// =============================================================================
// tan_ref_selftest.sv : self-check of the network model and fuse box model
// =============================================================================

module tan_ref_selftest;
  import hb_tan_ref_pkg::*;
  import hb_tan_tb_pkg::*;

  logic        clk;
  logic        rst_n;
  logic        read;
  logic [7:0]  address;
  logic [31:0] read_data;
  logic        program_pulse;
  logic [12:0] program_address;
  int          checks;
  int          failures;

  hb_tan_fuse_box #(
      .FUSE_BITS    (8192),
      .ACCESS_CYCLES(6),
      .PULSE_CYCLES (12)
  ) u_box (
      .clk            (clk),
      .rst_n          (rst_n),
      .read           (read),
      .address        (address),
      .read_data      (read_data),
      .program_pulse  (program_pulse),
      .program_address(program_address)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void expect_true(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("ERROR %s", what);
    end
  endfunction

  // ---------------------------------------------------------------- box port
  task automatic box_access(bit pulse, int where, int length);
    @(posedge clk);
    #1;
    if (pulse) begin
      program_pulse   = 1'b1;
      program_address = 13'(where);
    end else begin
      read    = 1'b1;
      address = 8'(where);
    end
    repeat (length) @(posedge clk);
    #1;
    read          = 1'b0;
    program_pulse = 1'b0;
  endtask

  initial begin
    static hb_tan_ref model = new(4, 8192, 6, 12);
    hb_tan_ref_request request;
    bit [31:0] data;
    bit        error;
    int        targets[$];

    read = 0;
    program_pulse = 0;
    address = 0;
    program_address = 0;
    rst_n = 0;
    model.set_window(0, 0, 512);
    model.set_window(1, 512, 1024);
    model.set_window(2, 2048, 2048);
    model.set_window(3, 4096, 4096);

    // window map
    expect_true(model.read_inside(0, 15) && !model.read_inside(0, 16), "leaf 0 read edge");
    expect_true(model.program_inside(1, 1023) && !model.program_inside(1, 1024),
                "leaf 1 program edge");
    expect_true(model.box_word(2, 3) == 67, "leaf 2 word map");
    expect_true(model.box_bit(3, 5) == 4101, "leaf 3 bit map");
    expect_true(model.window_of(511) == 0 && model.window_of(1536) == -1 &&
                model.window_of(8191) == 3, "window of a box bit");
    expect_true(!model.read_inside(4, 0), "no window beyond the leaves");

    // host decode
    expect_true(model.host_kind(0, tan_address(255, 0)) == TAN_HOST_ROOT, "root kind");
    expect_true(model.host_kind(0, tan_address(254, 0)) == TAN_HOST_REFUSED, "254 read");
    expect_true(model.host_kind(1, tan_address(254, 0)) == TAN_HOST_BROADCAST, "254 write");
    expect_true(model.host_kind(1, tan_address(4, 0)) == TAN_HOST_REFUSED, "identifier 4");
    expect_true(model.host_kind(0, tan_address(3, 0)) == TAN_HOST_UNICAST, "identifier 3");
    model.host_targets(1, tan_address(254, 8), targets);
    expect_true(targets.size() == 4, "broadcast targets");

    // root registers
    model.root_access(0, TAN_REG_FUSE_TIMING, 0, 0, data, error);
    expect_true(!error && data == 32'h000C_0006, "FUSE_TIMING reset value");
    model.root_access(1, TAN_REG_FUSE_TIMING, 32'h0028_0010, 4'h7, data, error);
    expect_true(error, "partial strobe refused");
    model.root_access(1, TAN_REG_LEAVES, 32'h1, 4'hF, data, error);
    expect_true(error, "read-only write refused");
    model.root_access(0, 12'h028, 0, 0, data, error);
    expect_true(error && data == 0, "unlisted read refused");
    model.root_access(1, TAN_REG_FUSE_TIMING, 32'h0028_0010, 4'hF, data, error, 100);
    expect_true(!error && model.read_cycles_of(model.read_field) == 16 &&
                model.pulse_cycles_of(model.pulse_field) == 40, "FUSE_TIMING write");
    model.root_access(1, TAN_REG_FUSE_TIMING, 32'h0000_0000, 4'hF, data, error, 200);
    expect_true(model.read_cycles_of(model.read_field) == 16 &&
                model.pulse_cycles_of(model.pulse_field) == 1, "FUSE_TIMING zero fields");
    expect_true(model.length_ok(0, 16, 300) && model.length_ok(0, 16, 205) &&
                !model.length_ok(0, 6, 205), "timing in force");

    // fuse flow: one read, one refusal, one abandoned refusal
    model.network_reset(1000);
    model.preload_word(20, 32'hCAFE_0001);
    model.fuse_request(1, 0, 4, 1001);
    model.box_access(0, 20, 6, 1010, 1015, 0);
    request = model.fuse_answer(1, 32'hCAFE_0001, 1030);
    expect_true(request != null && request.accesses == 1, "read answered");
    expect_true(model.worst_wait == 9, "wait measured");
    model.fuse_request(0, 1, 600, 1040);
    request = model.fuse_answer(0, 0, 1060);
    expect_true(model.refused == 1 && model.refused_id == 0 && model.irq_refused, "refusal");
    model.fuse_request(2, 1, 3000, 1070);
    model.fuse_abandon(2);
    model.fuse_request(2, 1, 7, 1080);
    model.box_access(1, 2055, 12, 1100, 1111, 0);
    request = model.fuse_answer(2, 0, 1130);
    expect_true(model.refused == 2 && model.refused_id_ok(2) && model.fuse[2055],
                "abandoned refusal settled");
    model.root_access(1, TAN_REG_IRQ_STATUS, 32'h1, 4'hF, data, error);
    expect_true(!model.irq_refused, "W1C clear");
    model.settle("selftest");
    expect_true(model.errors.size() == 0, "model clean");
    foreach (model.errors[k]) $display("model: %s", model.errors[k]);

    // wrong answer data is caught
    model.fuse_request(3, 0, 0, 1200);
    model.box_access(0, 128, 6, 1210, 1215, 0);
    request = model.fuse_answer(3, 32'h1, 1230);
    expect_true(model.errors.size() == 1, "bad data caught");
    model.errors.delete();

    // a pulse with no request is caught
    model.box_access(1, 100, 12, 1300, 1311, 0);
    expect_true(model.errors.size() == 1, "unrequested pulse caught");
    model.errors.delete();

    // ------------------------------------------------------------ box model
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    box_access(0, 5, 6);
    box_access(1, 77, 12);
    @(posedge clk);
    @(posedge clk);
    expect_true(fuse_box.errors.size() == 0 && fuse_box.reads == 1 && fuse_box.pulses == 1 &&
                fuse_box.fuse[77] && fuse_box.pulses_on(77) == 1 && fuse_box.reads_of(5) == 1,
                "legal accesses");
    expect_true(fuse_box.log.size() == 2 && fuse_box.log[1].length == 12, "access log");
    box_access(0, 6, 3);
    @(posedge clk);
    @(posedge clk);
    expect_true(fuse_box.errors.size() == 1, "short read caught");
    fuse_box.errors.delete();
    box_access(1, 78, 11);
    @(posedge clk);
    @(posedge clk);
    expect_true(fuse_box.errors.size() == 1 && !fuse_box.fuse[78], "short pulse caught");
    fuse_box.errors.delete();

    // a reset cuts a pulse without an error
    @(posedge clk);
    #1 program_pulse = 1'b1;
    program_address = 13'd79;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b0;
    @(posedge clk);
    #1 program_pulse = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    expect_true(fuse_box.errors.size() == 0 && fuse_box.cut_accesses == 1 && !fuse_box.fuse[79],
                "cut pulse");

    // read straight after a pulse without an idle cycle
    @(posedge clk);
    #1 program_pulse = 1'b1;
    program_address = 13'd80;
    repeat (12) @(posedge clk);
    #1 program_pulse = 1'b0;
    read = 1'b1;
    address = 8'd9;
    repeat (6) @(posedge clk);
    #1 read = 1'b0;
    repeat (2) @(posedge clk);
    expect_true(fuse_box.errors.size() == 1, "missing idle cycle caught");

    $display("%s tan_ref_selftest checks=%0d failures=%0d", failures == 0 ? "PASS" : "FAIL",
             checks, failures);
    $finish;
  end
endmodule

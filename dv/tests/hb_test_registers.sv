// =============================================================================
// hb_test_registers.sv : reset values, refusals and register access rules
// =============================================================================

class hb_test_registers extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task check_pready_low(int count);
    @(posedge env.vif.clk);
    for (int k = 0; k < count; k++) begin
      @(negedge env.vif.clk);
      void'(env.sb.check(env.vif.pready === 1'b0, "PREADY low during reset"));
    end
  endtask

  task body();
    bit [31:0] data;
    bit [31:0] mask = (env.build.memories == 32) ? 32'hFFFF_FFFF : (32'h1 << env.build.memories) - 1;
    bit [31:0] mcode_reset[6] = '{32'h0012, 32'h00C4, 32'h0064, 32'h00C5, 32'h0065, 32'h0002};
    bit        error;
    bit        completed;

    // A setup phase held through reset, then an access in the first cycle
    // after reset.
    @(posedge env.vif.clk);
    #1 env.vif.rst_n = 1'b0;
    env.apb.setup(1'b0, REG_STATUS, 32'h0, 4'h0);
    check_pready_low(6);
    @(posedge env.vif.clk);
    #1 env.vif.rst_n = 1'b1;
    env.apb.setup(1'b0, REG_STATUS, 32'h0, 4'h0);
    env.apb.finish(data, error, completed);
    void'(env.sb.check(completed, "access in the first cycle after reset"));
    void'(env.sb.compare(data, 32'h0, "STATUS during the reload"));

    // START during the reload is refused
    env.read_reg(REG_IRQ_STATUS, data);
    void'(env.sb.compare(data, 32'h0, "IRQ_STATUS during the reload"));
    env.write_reg(REG_CTRL, CTRL_START);
    env.read_reg(REG_IRQ_STATUS, data);
    void'(env.sb.compare(data, IRQ_REFUSED, "IRQ_STATUS after START during the reload"));
    env.read_reg(REG_STATUS, data);
    void'(env.sb.compare(data[1:0], 2'b00, "no session after a refused START"));
    env.wait_ready();

    // reset values
    env.expect_reg(REG_CTRL, 32'h0);
    env.expect_reg(REG_MEM_MASK, mask);
    env.expect_reg(REG_OPTIONS, 32'h0);
    env.expect_reg(REG_STATUS, STATUS_READY);
    env.expect_reg(REG_IRQ_STATUS, IRQ_READY | IRQ_REFUSED);
    env.expect_reg(REG_IRQ_ENABLE, 32'h0);
    env.expect_reg(REG_FUSE_TIMING, 32'h0040_0010);
    env.expect_reg(REG_FUSE_STATUS, 32'h0, 32'h0000_00F7);
    env.expect_reg(REG_LATENCY, 32'h0);
    env.expect_reg(REG_STALLS, 32'h0);
    env.expect_reg(REG_FAILS, 32'h0);
    for (int m = 0; m < env.build.memories; m++) env.expect_reg(REG_RESULT + 12'(4 * m), 32'h0);
    for (int e = 0; e < 16; e++) env.expect_reg(REG_MCODE + 12'(4 * e), e < 6 ? mcode_reset[e] : 32'h0);
    void'(env.sb.check(env.vif.irq === 1'b0, "irq low with every enable clear"));

    // interrupt follows status and enable
    env.write_reg(REG_IRQ_ENABLE, IRQ_READY);
    env.cycles(2);
    void'(env.sb.check(env.vif.irq === 1'b1, "irq with READY enabled"));
    env.write_reg(REG_IRQ_STATUS, IRQ_READY | IRQ_REFUSED);
    env.cycles(2);
    void'(env.sb.check(env.vif.irq === 1'b0, "irq low after W1C"));
    env.expect_reg(REG_IRQ_STATUS, 32'h0);
    env.write_reg(REG_IRQ_ENABLE, 32'h0);

    // read and write back the writable fields
    env.write_reg(REG_OPTIONS, 32'hFFFF_FFFF);
    env.expect_reg(REG_OPTIONS, 32'h7);
    env.write_reg(REG_OPTIONS, 32'h0);
    env.write_reg(REG_MEM_MASK, 32'hFFFF_FFFF);
    env.expect_reg(REG_MEM_MASK, mask);
    env.write_reg(REG_MEM_MASK, 32'h1);
    env.expect_reg(REG_MEM_MASK, 32'h1);
    env.write_reg(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    env.expect_reg(REG_IRQ_ENABLE, 32'hF);
    env.write_reg(REG_IRQ_ENABLE, 32'h0);
    env.write_reg(REG_FUSE_TIMING, 32'h0123_0005);
    env.expect_reg(REG_FUSE_TIMING, 32'h0123_0005);
    env.write_reg(REG_FUSE_TIMING, 32'h0040_0010);
    env.write_reg(REG_CTRL, CTRL_TEST_ONLY | CTRL_FUSE_PROG);
    env.expect_reg(REG_CTRL, CTRL_TEST_ONLY | CTRL_FUSE_PROG);
    env.write_reg(REG_CTRL, 32'h0);
    env.write_reg(REG_MCODE + 12'(4 * 15), 32'h0000_ABCD);
    env.expect_reg(REG_MCODE + 12'(4 * 15), 32'h0000_ABCD);
    env.write_reg(REG_MCODE + 12'(4 * 15), 32'h0);

    // refused accesses
    env.write_reg(REG_OPTIONS, 32'h3, 1'b1, 4'b0111);
    env.expect_reg(REG_OPTIONS, 32'h0);
    env.write_reg(REG_STATUS, 32'hF, 1'b1);
    env.write_reg(REG_RESULT, 32'h7, 1'b1);
    env.expect_reg(REG_RESULT, 32'h0);
    env.write_reg(REG_FAILS, 32'h00FF_FFFF, 1'b1);
    env.expect_reg(REG_FAILS, 32'h0);
    env.read_reg(12'h02C, data, 1'b1);
    void'(env.sb.compare(data, 32'h0, "refused read returns zero"));

    // The old per-memory FAILS block at 0x080 to 0x0BC is unmapped.
    for (int m = 0; m < 16; m++) begin
      env.read_reg(12'h080 + 12'(4 * m), data, 1'b1);
      void'(env.sb.compare(data, 32'h0, $sformatf("refused read of 0x%03h returns zero",
                                                  12'h080 + 12'(4 * m))));
      env.write_reg(12'h080 + 12'(4 * m), 32'hFFFF_FFFF, 1'b1);
    end
    env.expect_reg(REG_FAILS, 32'h0);
    env.read_reg(REG_RESULT + 12'(4 * env.build.memories), data, 1'b1);
    env.write_reg(12'h200, 32'h1, 1'b1);

    // ABORT while idle has no effect
    env.write_reg(REG_CTRL, CTRL_ABORT);
    env.expect_reg(REG_STATUS, STATUS_READY);
  endtask
endclass

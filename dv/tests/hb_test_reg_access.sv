// =============================================================================
// hb_test_reg_access.sv : register access types, refusals and decoding
// =============================================================================

class hb_test_reg_access extends hb_test_periphery;
  bit [11:0] rw_address[$];
  bit [31:0] rw_mask   [$];
  bit [31:0] rw_value  [$];

  function new(hb_env env);
    super.new(env);
  endfunction

  function bit [31:0] memory_mask();
    return env.build.memories >= 32 ? 32'hFFFF_FFFF : (32'h1 << env.build.memories) - 1;
  endfunction

  // Writable registers with their writable bits
  function void list_rw();
    rw_address = '{REG_CTRL, REG_MEM_MASK, REG_OPTIONS, REG_IRQ_ENABLE, REG_FUSE_TIMING};
    rw_mask    = '{32'hC, memory_mask(), 32'h7, 32'hF, 32'hFFFF_001F};
    for (int e = 0; e < 16; e++) begin
      rw_address.push_back(REG_MCODE + 12'(4 * e));
      rw_mask.push_back(32'h0000_FFFF);
    end
  endfunction

  // Register map of the interface, section 3
  function bit mapped(bit [11:0] address);
    int word = address >> 2;
    if (word <= 10) return 1;
    if (word >= 16 && word < 16 + env.build.memories) return 1;
    return word >= 64 && word < 80;
  endfunction

  // Current value of every writable register, read back
  task snapshot_rw();
    rw_value.delete();
    foreach (rw_address[k]) begin
      bit [31:0] data;
      env.read_reg(rw_address[k], data);
      rw_value.push_back(data);
    end
  endtask

  task expect_rw_unchanged(string when);
    foreach (rw_address[k]) begin
      bit [31:0] data;
      env.read_reg(rw_address[k], data);
      void'(env.sb.compare(data, rw_value[k],
                           $sformatf("register 0x%03h %s", rw_address[k], when)));
    end
  endtask

  task body();
    bit [31:0] data;
    bit [31:0] previous_value;
    bit [31:0] status;
    bit        error;
    bit [11:0] readonly[$];
    int        m = default_memory();
    int        row[];
    int        col[];
    int        state;

    bring_up();
    list_rw();

    // ---------------------------------------------------- RW read-back
    foreach (rw_address[k]) begin
      bit [31:0] reset_value;
      env.read_reg(rw_address[k], reset_value);
      for (int pass = 0; pass < 4; pass++) begin
        bit [31:0] value = pass == 0 ? 32'hFFFF_FFFF : pass == 1 ? 32'h0 : env.rng.next();
        // START and ABORT stay clear so that no session begins
        if (rw_address[k] == REG_CTRL) value &= ~(CTRL_START | CTRL_ABORT);
        env.write_reg(rw_address[k], value);
        env.expect_reg(rw_address[k], value & rw_mask[k]);
      end
      env.write_reg(rw_address[k], reset_value);
      env.expect_reg(rw_address[k], reset_value);
    end
    env.expect_reg(REG_STATUS, STATUS_READY);

    // ------------------------------------------- strobes other than 4'hF
    snapshot_rw();
    foreach (rw_address[k])
      for (int strobe = 0; strobe < 15; strobe++) begin
        bit [31:0] value = rw_address[k] == REG_CTRL ? 32'hC : ~rw_value[k];
        env.write_reg(rw_address[k], value, 1'b1, 4'(strobe));
      end
    expect_rw_unchanged("after partial strobes");

    // A START with a partial strobe must not begin a session.
    env.write_reg(REG_CTRL, CTRL_START, 1'b1, 4'h1);
    env.cycles(4);
    env.expect_reg(REG_STATUS, STATUS_READY);
    env.expect_reg(REG_IRQ_STATUS, IRQ_READY);

    // A W1C with a partial strobe clears nothing.
    env.write_reg(REG_IRQ_STATUS, 32'hF, 1'b1, 4'hE);
    env.expect_reg(REG_IRQ_STATUS, IRQ_READY);

    // ------------------------------------------------------------ W1C
    env.write_reg(REG_IRQ_STATUS, 32'h0);
    env.expect_reg(REG_IRQ_STATUS, IRQ_READY);
    env.write_reg(REG_IRQ_STATUS, 32'hFFFF_FFF7);
    env.expect_reg(REG_IRQ_STATUS, IRQ_READY);
    env.write_reg(REG_IRQ_STATUS, IRQ_READY);
    env.expect_reg(REG_IRQ_STATUS, 32'h0);
    env.write_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.expect_reg(REG_IRQ_STATUS, 32'h0);

    // ---------------------------------------------------- PPROT ignored
    for (int protection = 0; protection < 8; protection++) begin
      bit [31:0] value = 32'(protection) << 1 | 32'h1;
      env.cycles(1);
      #1 access_now(1'b1, REG_OPTIONS, value, data, error, 4'hF, 3'(protection));
      void'(env.sb.compare(error, 0, $sformatf("PSLVERR of write with PPROT %0d", protection)));
      access_now(1'b0, REG_OPTIONS, 32'h0, data, error, 4'hF, 3'(protection));
      void'(env.sb.compare(error, 0, $sformatf("PSLVERR of read with PPROT %0d", protection)));
      void'(env.sb.compare(data, value & 32'h7,
                           $sformatf("OPTIONS read with PPROT %0d", protection)));
    end
    env.write_reg(REG_OPTIONS, 32'h0);

    // ------------------------------------------ address bits 1:0 ignored
    env.write_reg(REG_MCODE + 12'(4 * 9) + 12'd3, 32'h0000_5A5B);
    env.expect_reg(REG_MCODE + 12'(4 * 9), 32'h0000_5A5B);
    env.expect_reg(REG_MCODE + 12'(4 * 9) + 12'd1, 32'h0000_5A5B);
    env.write_reg(REG_MCODE + 12'(4 * 9) + 12'd2, 32'h0);
    env.expect_reg(REG_MCODE + 12'(4 * 9), 32'h0);

    // ----------------------------------------- read-only registers hold
    // A test-only session and a repair session leave values in RESULT,
    // FAILS, LATENCY and FUSE_STATUS first.
    pick_free_cells(m, 3, row, col);
    srams[m].stuck_at(AREA_MAIN, row[0], col[0], 1'b1);
    srams[m].stuck_at(AREA_MAIN, row[1], col[1], 1'b0);
    srams[m].stuck_at(AREA_MAIN, row[1], col[2], 1'b1);
    env.start_session(1 << m, 1'b0, 1'b1);
    wait_idle(status);
    env.read_reg(REG_FAILS, data);
    void'(env.sb.check(data != 0, "FAILS nonzero before the read-only checks"));
    env.run_session(1 << m, 1'b1, status);
    env.check_memory(m, state, status, 1'b1);
    expect_state(state, RES_REPAIRED, "repair before the read-only checks");
    env.check_fuse(env.unfused_total() > 0);

    readonly = '{REG_STATUS, REG_FUSE_STATUS, REG_LATENCY, REG_STALLS, REG_FAILS};
    for (int k = 0; k < env.build.memories; k++) readonly.push_back(REG_RESULT + 12'(4 * k));
    snapshot_rw();
    foreach (readonly[k]) begin
      env.read_reg(readonly[k], previous_value);
      env.write_reg(readonly[k], 32'hFFFF_FFFF, 1'b1);
      env.write_reg(readonly[k], 32'h0, 1'b1);
      env.write_reg(readonly[k], ~previous_value, 1'b1);
      env.expect_reg(readonly[k], previous_value);
    end
    env.read_reg(REG_LATENCY, data);
    void'(env.sb.check(data != 0, "LATENCY nonzero during the read-only checks"));
    env.read_reg(REG_FUSE_STATUS, data);
    void'(env.sb.compare(data[2:0], FST_COMMITTED, "FUSE_STATUS.PROG during the read-only checks"));
    expect_rw_unchanged("after writes to read-only registers");

    // CTRL.START and CTRL.ABORT read zero during a session.
    env.start_session(1 << m, 1'b0, 1'b1);
    env.read_reg(REG_CTRL, data);
    void'(env.sb.compare(data, CTRL_TEST_ONLY, "CTRL during a session"));
    env.read_reg(REG_STATUS, data);
    void'(env.sb.check(data[0], "session busy while CTRL was read"));
    wait_idle(status);
    env.write_reg(REG_CTRL, 32'h0);

    // ----------------------------------------------- unmapped addresses
    snapshot_rw();
    for (int word = 0; word < 1024; word++) begin
      bit [11:0] address = 12'(word << 2);
      if (mapped(address)) continue;
      env.read_reg(address, data, 1'b1);
      void'(env.sb.compare(data, 32'h0, $sformatf("refused read of 0x%03h returns zero", address)));
      env.write_reg(address, 32'hFFFF_FFFF, 1'b1);
      env.read_reg(address | 12'd2, data, 1'b1);
      void'(env.sb.compare(data, 32'h0, $sformatf("refused read of 0x%03h returns zero",
                                                  address | 12'd2)));
    end
    expect_rw_unchanged("after writes to unmapped addresses");
    env.expect_reg(REG_IRQ_STATUS, IRQ_DONE, 32'hB);
    env.read_reg(REG_STATUS, data);
    void'(env.sb.compare(data[3:0], STATUS_READY | STATUS_DONE,
                         "STATUS after the unmapped writes"));
  endtask
endclass

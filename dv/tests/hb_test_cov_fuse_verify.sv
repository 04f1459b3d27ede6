// =============================================================================
// hb_test_cov_fuse_verify.sv : fuse bits that do not blow fail read-back
// =============================================================================

class hb_test_cov_fuse_verify extends hb_test_group_base;
  // FUSE_STATUS.PROG codes of the register description
  localparam int PROG_COMMITTED = 1;
  localparam int PROG_VERIFY = 3;

  int m;
  int mask;

  function new(hb_env env);
    super.new(env);
  endfunction

  // Waits for the first pulse on a header bit (header) or on a data bit, and
  // returns its bit address once the pulse has ended.
  task wait_pulse(bit header, output int address);
    int waited = 0;
    int data_base = 32 * env.build.fuse_blocks;
    address = -1;
    while (address < 0 && waited < env.wait_limit) begin
      env.cycles(1);
      waited++;
      foreach (fuse.pulse_address[k])
        if (address < 0 && ((fuse.pulse_address[k] < data_base) == header))
          address = fuse.pulse_address[k];
    end
    env.stop_on_hang(address >= 0, header ? "a header pulse" : "a data pulse");
  endtask

  // One programming session in which the pulse on the chosen bit leaves the
  // fuse unblown. The read-back must find it, leave the block uncommitted and
  // keep the entries unfused.
  task weak_fuse(bit header, string what);
    bit [31:0] status;
    bit [31:0] word;
    int        address;
    int        block;
    int        commit_bit;

    stuck_cell(m, env.rng.next() [0]);
    list_faults(mask);
    start(mask, 1'b1);
    block      = env.free_header;
    commit_bit = 32 * block + 31;
    wait_pulse(header, address);
    fuse.fuse[address] = 1'b0;
    env.sb.note($sformatf("%s: fuse bit %0d left unblown", what, address));
    env.wait_done(status);
    check_group(mask, status, 1'b1);
    expect_states(mask, RES_REPAIRED, what);
    env.expect_reg(REG_FUSE_STATUS, 32'(PROG_VERIFY), 32'h7);
    word = fuse.word(block);
    void'(env.sb.check(!word[31], $sformatf("%s: header %0d uncommitted, 0x%08h", what, block,
                                            word)));
    foreach (fuse.pulse_address[k])
      void'(env.sb.check(fuse.pulse_address[k] != commit_bit, $sformatf(
                         "%s: no pulse on the commit bit %0d", what, commit_bit)));

    // The entries are still unfused, so the next session writes them into
    // the next header and commits it. The failed block stays out of the
    // reload.
    session(mask, 1'b1);
    expect_states(mask, RES_PASS, {what, ", next session"});
    check_programming(1'b1);
    void'(env.sb.compare(env.free_header, block + 1, {what, ", header of the new block"}));
    env.expect_reg(REG_FUSE_STATUS, 32'(PROG_COMMITTED), 32'h7);
    reload({what, ", reload"});
  endtask

  task body();
    m    = default_memory();
    mask = 1 << m;
    bring_up();
    weak_fuse(1'b1, "header bit not blown");
    weak_fuse(1'b0, "data bit not blown");
  endtask
endclass

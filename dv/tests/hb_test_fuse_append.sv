// =============================================================================
// hb_test_fuse_append.sv : second block after a block ending in zeros
// =============================================================================

class hb_test_fuse_append extends hb_test_review_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  task body();
    int           m = 0;
    int           last = env.build.sc_m[m] - 1;
    int           bits = env.build.col_bits;
    int           state;
    int           first_offset;
    int           first_end;
    int           row[];
    int           col[];
    bit    [31:0] header;
    bit    [31:0] first_header;
    bit           first_data[];
    bit           saved[16][];
    hb_sram_model model;

    bring_up();
    model = srams[m];

    // Only the last column entry is usable and it takes column 0, so the
    // first block ends with an address of zeros.
    for (int j = 0; j < last; j++) bad_spare_col(m, j);
    for (int r = 0; r < model.rows; r++) model.stuck_at(AREA_MAIN, r, 0, r[0]);

    session(m, 1'b1, state);
    expect_state(state, RES_REPAIRED, "column 0 in the last column entry");
    expect_entries(m, 0, 1);
    void'(env.sb.compare(model.col_entry[0], last, "column entry of column 0"));
    env.check_fuse(1'b1);

    header = fuse.word(0);
    first_header = header;
    first_offset = header[11:0];
    first_end = first_offset + header[23:12];
    void'(env.sb.check(header[31] && first_end > first_offset + bits,
                       $sformatf("first block under header 0, 0x%08h", header)));
    void'(env.sb.check(fuse.fuse[first_end-bits-1], "first block ends with an enabled entry"));
    for (int b = first_end - bits; b < first_end; b++)
      void'(env.sb.check(!fuse.fuse[b], $sformatf("address bit %0d of the last entry is zero", b)));
    first_data = new[first_end - first_offset];
    foreach (first_data[b]) first_data[b] = fuse.fuse[first_offset+b];
    expect_rerun_pass(m, "with the first repair applied");

    // new fault on a free row, taken by a row spare
    pick_free_cells(m, 1, row, col);
    model.stuck_at(AREA_MAIN, row[0], col[0], 1'b1);
    session(m, 1'b1, state);
    expect_state(state, RES_REPAIRED, "second repair");
    expect_entries(m, 1, 1);
    env.check_fuse(1'b1);

    // The second block starts at the end of the first and never touches it.
    header = fuse.word(1);
    void'(env.sb.check(header[31], $sformatf("second block under header 1, 0x%08h", header)));
    void'(env.sb.compare(header[11:0], first_end, "offset of the second block"));
    env.sb.note($sformatf("header 0 0x%08h, header 1 0x%08h", first_header, header));
    foreach (fuse.pulse_address[k])
      void'(env.sb.check(fuse.pulse_address[k] / 32 == 1 || fuse.pulse_address[k] >= first_end,
          $sformatf("pulse on bit %0d in header 1 or past the first block, %0d to %0d",
                    fuse.pulse_address[k], first_offset, first_end - 1)));
    foreach (first_data[b])
      void'(env.sb.check(fuse.fuse[first_offset+b] == first_data[b], $sformatf(
                         "bit %0d of the first block unchanged", first_offset + b)));
    void'(env.sb.compare(fuse.word(0), first_header, "header 0 unchanged"));

    // both blocks load
    for (int k = 0; k < env.build.memories; k++) saved[k] = srams[k].shift_reg;
    env.reset(8, 1'b1);
    env.wait_ready();
    for (int k = 0; k < env.build.memories; k++)
      void'(env.sb.check(env.same_bits(srams[k].shift_reg, saved[k]),
                         $sformatf("memory %0d chain after reload %s, before %s", k,
                                   srams[k].chain_text(srams[k].shift_reg),
                                   srams[k].chain_text(saved[k]))));
    expect_rerun_pass(m, "after reload");
  endtask
endclass

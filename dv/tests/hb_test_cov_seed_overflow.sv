// =============================================================================
// hb_test_cov_seed_overflow.sv : weak spare column given up with no slot left
// =============================================================================

class hb_test_cov_seed_overflow extends hb_test_group_base;
  // RESULT codes of the register description
  localparam int STATE_UNREPAIRABLE = 3;
  localparam int REASON_OVERFLOW = 1;

  function new(hb_env env);
    super.new(env);
  endfunction

  // Seeding of memory m with row entries 0 to Sr(m)-2 and column entries 0
  // to Sc(m)-3 in use, counted in slots (specification, section 6.2):
  //   passes 1 and 2  Sr-1 row slots and Sc-2 column slots
  //   row Sr(m)-1     failed in one column, becomes a WEAK_R slot
  //   column 0        in use, failed in one row, so that row is allocated as
  //                   LINE_R and rows_left becomes zero
  //   column Sc(m)-2  unused, failed in row r, becomes a WEAK_C slot, the last
  //   column Sc(m)-1  unused, failed in row r too: a WEAK_C slot holds r and
  //                   rows_left is zero, so the spare must become a NONE_C
  //                   slot, and with no EMPTY slot seeding aborts (OVERFLOW)
  task body();
    bit        image[16][];
    bit [31:0] result;
    int        m = default_memory();
    int        mask = 1 << m;
    int        sr = env.build.sr_m[m];
    int        sc = env.build.sc_m[m];
    int        weak_col;
    int        forced_row;
    int        shared_row;

    void'(env.sb.check(sr >= 1 && sc >= 3, $sformatf(
                       "memory %0d has a spare row and three spare columns", m)));
    bring_up();
    empty_image(image);
    random_segment(m, 0, sr - 1, 0, sc - 2, image[m]);
    void'(env.preload_block(0, 32 * env.build.fuse_blocks, image, 1'b1));
    env.reset(8, 1'b1);
    env.wait_ready();
    void'(env.sb.check(env.same_bits(srams[m].shift_reg, image[m]), "entries loaded"));

    weak_col   = fresh_col(m);
    forced_row = fresh_row(m);
    shared_row = fresh_row(m);
    srams[m].stuck_at(AREA_SPARE_ROW, sr - 1, weak_col, 1'b1);
    srams[m].stuck_at(AREA_SPARE_COL, forced_row, 0, 1'b0);
    srams[m].stuck_at(AREA_SPARE_COL, shared_row, sc - 2, 1'b1);
    srams[m].stuck_at(AREA_SPARE_COL, shared_row, sc - 1, 1'b0);
    list_faults(mask);

    session(mask, 1'b0);
    void'(env.sb.compare(state[m], STATE_UNREPAIRABLE, "model state"));
    void'(env.sb.compare(reason[m], REASON_OVERFLOW, "model reason"));
    env.read_reg(REG_RESULT + 12'(4 * m), result);
    void'(env.sb.compare(result[2:0], STATE_UNREPAIRABLE, "RESULT.STATE"));
    void'(env.sb.compare(result[6:4], REASON_OVERFLOW, "RESULT.REASON"));

    // The array test is skipped after a seeding abort, so only the two spare
    // phases of March C- read the memory, five reads an address.
    void'(env.sb.compare(srams[m].reads, 5 * (sr * env.build.cm[m] + env.build.rows[m] + sr),
                         "reads of the spare phases only"));
  endtask
endclass

// =============================================================================
// hb_tan_unit.svh : one controller behind a leaf, its macros and window
// =============================================================================

typedef class hb_tan_sys_env;

class hb_tan_unit;
  hb_tan_sys_env env;
  hb_build_cfg   build;
  int            leaf;
  int            base;
  int            size;
  hb_sram_model  sram[4];

  // per memory, per entry: row entries then column entries
  bit            fused       [4][];
  bit            fused_before[4][];
  bit            chain_before[4][];
  int            state [4];
  int            reason[4];
  int            taken_rows[4][$];
  int            taken_cols[4][$];
  int            faulty;

  // directory before the last session with programming
  int            expect_start;
  int            expect_headers;
  int            free_header;

  function new(hb_tan_sys_env env, int leaf, int base, int size);
    this.env  = env;
    this.leaf = leaf;
    this.base = base;
    this.size = size;
    build     = new(1'b0);
    for (int m = 0; m < 4; m++) begin
      sram[m]   = srams[4*leaf+m];
      fused[m]  = new[build.entries(m)];
      fused_before[m] = new[build.entries(m)];
    end
  endfunction

  function string tag();
    return $sformatf("leaf %0d", leaf);
  endfunction

  // ------------------------------------------------------------- chain bits
  function int entry_offset(int m, int entry);
    if (entry < build.sr_m[m]) return entry * (1 + build.row_bits);
    return build.sr_m[m] * (1 + build.row_bits) + (entry - build.sr_m[m]) * (1 + build.col_bits);
  endfunction

  function bit enabled(int m, int entry);
    return sram[m].shift_reg[entry_offset(m, entry)];
  endfunction

  function int unfused_total();
    int count = 0;
    for (int m = 0; m < 4; m++)
      for (int e = 0; e < build.entries(m); e++) if (enabled(m, e) && !fused[m][e]) count++;
    return count;
  endfunction

  function void mark_fused();
    for (int m = 0; m < 4; m++)
      for (int e = 0; e < build.entries(m); e++) fused[m][e] = enabled(m, e);
  endfunction

  function int count_enabled(bit segment[], int m, bit rows);
    int count = 0;
    int first = rows ? 0 : build.sr_m[m];
    int last = rows ? build.sr_m[m] : build.entries(m);
    for (int e = first; e < last; e++) count += segment[entry_offset(m, e)];
    return count;
  endfunction

  function void empty_image(output bit image[4][]);
    for (int m = 0; m < 4; m++) image[m] = new[build.segment_bits(m)];
  endfunction

  function void save_chains(output bit image[4][]);
    for (int m = 0; m < 4; m++) image[m] = sram[m].shift_reg;
  endfunction

  // ------------------------------------------------------------ fuse window
  // Controller bit b sits at box bit base + b.
  function bit [31:0] word(int w);
    return fuse_box.word(base / 32 + w);
  endfunction

  function bit fuse_bit(int b);
    return b < build.fuse_bits ? fuse_box.fuse[base+b] : 1'b0;
  endfunction

  // The network model keeps its own image of the box, so a preload goes to
  // both.
  function void preload_word(int w, bit [31:0] value);
    fuse_box.preload_word(base / 32 + w, value);
    env.ref_model.preload_word(base / 32 + w, value);
  endfunction

  function void preload_bit(int b, bit value);
    fuse_box.fuse[base+b]       = value;
    env.ref_model.fuse[base+b] = value;
  endfunction

  function bit header_valid(bit [31:0] header);
    int zeros  = 0;
    int offset = header[11:0];
    int length = header[23:12];
    for (int k = 0; k < 24; k++) zeros += !header[k];
    return header[28:24] == 5'(zeros) && header[30:29] == 2'b00 &&
           offset >= 32 * build.fuse_blocks && offset + length <= build.fuse_bits;
  endfunction

  function int headers_in_use();
    int count = 0;
    for (int k = 0; k < build.fuse_blocks; k++) if (word(k) != 0) count++;
    return count;
  endfunction

  // Largest of the directory end, every valid header's end and one past the
  // highest programmed data bit
  function int data_start();
    int start = 32 * build.fuse_blocks;
    for (int k = 0; k < build.fuse_blocks; k++) begin
      bit [31:0] header = word(k);
      if (header != 0 && header_valid(header) && header[11:0] + header[23:12] > start)
        start = header[11:0] + header[23:12];
    end
    for (int b = 32 * build.fuse_blocks; b < build.fuse_bits; b++)
      if (fuse_bit(b) && b + 1 > start) start = b + 1;
    return start;
  endfunction

  function int lowest_free_header();
    for (int k = 0; k < build.fuse_blocks; k++) if (word(k) == 0) return k;
    return build.fuse_blocks;
  endfunction

  // Chain image of the committed blocks, ORed as the reload does, or of
  // header only alone when it is given.
  function void decode(output bit image[4][], input int only = -1);
    empty_image(image);
    for (int k = 0; k < build.fuse_blocks; k++) begin
      bit [31:0] header = word(k);
      int        position;
      int        last;
      int        m;
      if (only >= 0 && k != only) continue;
      if (header == 0 || !header_valid(header) || !header[31]) continue;
      position = header[11:0];
      last     = header[11:0] + header[23:12];

      m = 3;
      while (m >= 0) begin
        if (build.entries(m) == 0) begin
          m--;
          continue;
        end
        if (!take_bit(position, last)) begin
          int run = take_field(position, last, build.mem_bits) + 1;
          while (run > 0 && m >= 0) begin
            if (build.entries(m) > 0) run--;
            m--;
          end
        end else begin
          for (int e = 0; e < build.entries(m); e++) begin
            int offset = entry_offset(m, e);
            int bits = e < build.sr_m[m] ? build.row_bits : build.col_bits;
            if (take_bit(position, last)) begin
              int line = take_field(position, last, bits);
              image[m][offset] = 1'b1;
              for (int b = 0; b < bits; b++) image[m][offset+1+b] |= line[bits-1-b];
            end
          end
          m--;
        end
      end
      void'(env.sb.check(position <= last, $sformatf("%s block %0d decoded %0d bits past its end",
                                                       tag(), k, position - last)));
      for (int b = position; b < last; b++)
        void'(env.sb.check(!fuse_bit(b), $sformatf("%s block %0d padding bit %0d is zero", tag(),
                                                   k, b)));
    end
  endfunction

  function bit take_bit(ref int position, input int last);
    bit value = position < last ? fuse_bit(position) : 1'b0;
    position++;
    return value;
  endfunction

  function int take_field(ref int position, input int last, input int bits);
    int value = 0;
    for (int k = 0; k < bits; k++) value = (value << 1) | take_bit(position, last);
    return value;
  endfunction

  // Block of every enabled entry in image, empty memories merged into runs
  function void encode(bit image[4][], output bit bits[$]);
    int m = 3;
    bits.delete();
    while (m >= 0) begin
      bit adds = 0;
      if (build.entries(m) == 0) begin
        m--;
        continue;
      end
      for (int e = 0; e < build.entries(m); e++) adds |= image[m][entry_offset(m, e)];
      if (!adds) begin
        int run = 0;
        while (m >= 0 && run < (1 << build.mem_bits)) begin
          bit empty = 1;
          for (int e = 0; e < build.entries(m); e++) if (image[m][entry_offset(m, e)]) empty = 0;
          if (!empty) break;
          if (build.entries(m) > 0) run++;
          m--;
        end
        bits.push_back(1'b0);
        for (int b = build.mem_bits - 1; b >= 0; b--) bits.push_back(1'((run - 1) >> b));
      end else begin
        bits.push_back(1'b1);
        for (int e = 0; e < build.entries(m); e++) begin
          int offset = entry_offset(m, e);
          int width = e < build.sr_m[m] ? build.row_bits : build.col_bits;
          bits.push_back(image[m][offset]);
          if (image[m][offset]) for (int b = 0; b < width; b++) bits.push_back(image[m][offset+1+b]);
        end
        m--;
      end
    end
  endfunction

  // Writes a block at controller bit offset under header k and returns the
  // first bit after it.
  function int preload_block(int k, int offset, bit image[4][], bit commit);
    bit        bits[$];
    bit [31:0] header = '0;
    int        zeros = 0;
    encode(image, bits);
    header[11:0]  = 12'(offset);
    header[23:12] = 12'(bits.size());
    for (int b = 0; b < 24; b++) zeros += !header[b];
    header[28:24] = 5'(zeros);
    header[31]    = commit;
    preload_word(k, header);
    foreach (bits[b]) preload_bit(offset + b, bits[b]);
    return offset + bits.size();
  endfunction

  // Segment of memory m with every entry enabled on distinct lines
  function void full_segment(int m, ref bit segment[]);
    int lines[$];
    for (int e = 0; e < build.entries(m); e++) begin
      bit is_row = e < build.sr_m[m];
      int bits = is_row ? build.row_bits : build.col_bits;
      int offset = entry_offset(m, e);
      int line;
      if (e == build.sr_m[m]) lines.delete();
      do line = is_row ? env.rng.below(build.rows[m]) : env.rng.below(build.width[m] * build.cm[m]);
      while (line inside {lines});
      lines.push_back(line);
      segment[offset] = 1'b1;
      for (int b = 0; b < bits; b++) segment[offset+1+b] = line[bits-1-b];
    end
  endfunction

  // ---------------------------------------------------------------- faults
  function int fresh_row(int m);
    int r;
    do r = env.rng.below(build.rows[m]);
    while (r inside {taken_rows[m]} || sram[m].row_entry[r] >= 0);
    taken_rows[m].push_back(r);
    return r;
  endfunction

  function int fresh_col(int m);
    int c;
    do c = env.rng.below(build.width[m] * build.cm[m]);
    while (c inside {taken_cols[m]} || sram[m].col_entry[c] >= 0);
    taken_cols[m].push_back(c);
    return c;
  endfunction

  // A stuck-at, transition or coupling fault on a main cell of a fresh row
  // and column
  function void random_cell(int m);
    int row = fresh_row(m);
    int col = fresh_col(m);
    case (env.rng.below(3))
      0: sram[m].stuck_at(AREA_MAIN, row, col, env.rng.next() [0]);
      1: sram[m].transition_at(AREA_MAIN, row, col, env.rng.next() [0]);
      default:
      sram[m].coupling(AREA_MAIN, row, col, AREA_MAIN, fresh_row(m), fresh_col(m),
                       env.rng.range(TRIGGER_ANY, TRIGGER_FALL), env.rng.next() [0],
                       env.rng.next() [0]);
    endcase
    faulty |= 1 << m;
  endfunction

  // Cells on distinct fresh lines, never more than the free entries, so any
  // assignment repairs them.
  function void place_repairable(int m, int most);
    int free = 0;
    int count;
    for (int e = 0; e < build.entries(m); e++) free += !enabled(m, e);
    if (free == 0) return;
    count = env.rng.range(1, free < most ? free : most);
    repeat (count) random_cell(m);
  endfunction

  function void list_faults();
    for (int m = 0; m < 4; m++)
      foreach (sram[m].faults[f])
        env.sb.note($sformatf("%s memory %0d fault %s", tag(), m,
                              sram[m].fault_text(sram[m].faults[f])));
  endfunction

  // ------------------------------------------------------------- prediction
  function void prepare_session();
    for (int m = 0; m < 4; m++) begin
      sram[m].fails.delete();
      sram[m].reads  = 0;
      sram[m].writes = 0;
      chain_before[m] = sram[m].shift_reg;
      fused_before[m] = fused[m];
    end
    expect_start   = data_start();
    expect_headers = headers_in_use();
    free_header    = lowest_free_header();
  endfunction

  function hb_ref_pkg::hb_ref_cfg ref_config();
    hb_ref_pkg::hb_ref_cfg cfg = new();
    cfg.Sr       = build.spare_rows;
    cfg.Sc       = build.spare_cols;
    cfg.R        = build.row_bits;
    cfg.C        = build.col_bits;
    cfg.memories = build.memories;
    for (int m = 0; m < build.memories; m++)
      cfg.set_memory(m, build.rows[m], build.cm[m], build.width[m], build.interleave[m] != 0,
                     build.sr_m[m], build.sc_m[m]);
    return cfg;
  endfunction

  // Replays the session's failing reads of memory m into its own model
  // instance, starting from the segment the capture rotation saw.
  function void predict(int m, output int state, output int reason, output bit after[]);
    hb_ref_pkg::hb_ref_memory model = new(ref_config(), m);
    hb_ref_pkg::hb_ref_check  soundness = new();
    bit           row_en[];
    int           row_addr[];
    bit           col_en[];
    int           col_addr[];

    sram[m].decode_segment(chain_before[m], row_en, row_addr, col_en, col_addr);
    model.begin_memory(row_en, row_addr, col_en, col_addr);
    foreach (sram[m].fails[k]) begin
      hb_fail_t fail = sram[m].fails[k];
      case (fail.kind)
        READ_SPARE_ROW: model.spare_row_read(fail.row, fail.mux, fail.failing);
        READ_SPARE_COL: model.spare_col_read(fail.row, 1'b0, fail.failing);
        READ_CROSS:     model.spare_col_read(fail.row, 1'b1, fail.failing);
        default:        model.array_read(fail.row, fail.mux, fail.failing);
      endcase
    end
    model.finish();

    soundness.check_memory(model);
    soundness.check_against(model, soundness.solver_for(model));
    void'(env.sb.check(soundness.checks > 0, "soundness checks ran"));
    foreach (soundness.errors[k])
      void'(env.sb.check(0, $sformatf("%s memory %0d soundness: %s", tag(), m, soundness.errors[k])));

    state  = model.state;
    reason = model.reason;
    if (state == RES_REPAIRED)
      sram[m].encode(model.row_en, model.row_addr, model.col_en, model.col_addr, after);
    else after = chain_before[m];
  endfunction

  // ------------------------------------------------------- session checks
  // Every enabled memory against its model, every segment bit for bit, and
  // the session registers, all read through the network.
  task check_session(int mask, bit [31:0] status);
    bit        after[4][];
    bit        any_unrepairable = 0;
    bit        analyzed = 0;
    int        widest = 0;
    bit [31:0] value;
    int        bound = env.choose(build.spare_rows + build.spare_cols, build.spare_rows) + 32;

    for (int m = 0; m < 4; m++) begin
      state[m]  = RES_NOT_RUN;
      reason[m] = WHY_NONE;
      after[m]  = chain_before[m];
      if (!mask[m]) begin
        void'(env.sb.compare(sram[m].reads + sram[m].writes, 0,
                             $sformatf("%s operations on disabled memory %0d", tag(), m)));
        env.read_reg(leaf, REG_RESULT + 12'(4 * m), value);
        void'(env.sb.compare(value[2:0], RES_NOT_RUN,
                             $sformatf("%s RESULT[%0d].STATE, disabled", tag(), m)));
        continue;
      end
      predict(m, state[m], reason[m], after[m]);
      check_result(m, after[m]);
      if (state[m] == RES_UNREPAIRABLE) any_unrepairable = 1;
      if (state[m] != RES_UNREPAIRABLE || reason[m] == WHY_NO_SOLUTION) analyzed = 1;
      foreach (sram[m].fails[k])
        if (sram[m].fails[k].kind == READ_ARRAY && $countones(sram[m].fails[k].failing) > widest)
          widest = $countones(sram[m].fails[k].failing);
    end

    for (int m = 0; m < 4; m++) begin
      void'(env.sb.check(env.same_bits(sram[m].shift_reg, after[m]),
                         $sformatf("%s memory %0d chain %s, expected %s", tag(), m,
                                   sram[m].chain_text(sram[m].shift_reg),
                                   sram[m].chain_text(after[m]))));
      void'(env.sb.check(env.same_bits(sram[m].active_reg, sram[m].shift_reg),
                         $sformatf("%s memory %0d active repair equals the chain", tag(), m)));
      check_distinct(m);
    end

    if (analyzed) begin
      env.read_reg(leaf, REG_LATENCY, value);
      void'(env.sb.check(value > 0 && value <= bound, $sformatf(
                         "%s LATENCY %0d within %0d cycles", tag(), value, bound)));
    end
    env.read_reg(leaf, REG_STALLS, value);
    if (widest <= 2)
      void'(env.sb.compare(value, 0, $sformatf("%s STALLS with at most two failing bits a word",
                                               tag())));
    void'(env.sb.compare(status[2], any_unrepairable, $sformatf("%s STATUS.ERROR", tag())));
  endtask

  task check_result(int m, bit after[]);
    bit [31:0] result;
    int        unfused = 0;
    env.read_reg(leaf, REG_RESULT + 12'(4 * m), result);
    env.sb.note($sformatf("%s memory %0d: %0d failing reads, RESULT 0x%05h, model %s/%s", tag(), m,
                          sram[m].fails.size(), result, hb_ref_pkg::state_name(state[m]),
                          hb_ref_pkg::reason_name(reason[m])));
    void'(env.sb.compare(result[2:0], state[m], $sformatf("%s RESULT[%0d].STATE", tag(), m)));
    void'(env.sb.compare(result[6:4], reason[m], $sformatf("%s RESULT[%0d].REASON", tag(), m)));
    void'(env.sb.compare(result[10:8], count_enabled(after, m, 1'b1),
                         $sformatf("%s RESULT[%0d].ROWS", tag(), m)));
    void'(env.sb.compare(result[14:12], count_enabled(after, m, 1'b0),
                         $sformatf("%s RESULT[%0d].COLS", tag(), m)));
    for (int e = 0; e < build.entries(m); e++)
      if (after[entry_offset(m, e)] && !fused_before[m][e]) unfused++;
    void'(env.sb.compare(result[19:16], unfused, $sformatf("%s RESULT[%0d].UNFUSED", tag(), m)));
    void'(env.sb.compare(result & ~RESULT_FIELDS, 0, $sformatf("%s RESULT[%0d] unlisted bits",
                                                               tag(), m)));

    // March C- reads and writes every address five times in each phase.
    if (state[m] == RES_PASS || state[m] == RES_REPAIRED) begin
      int addresses = build.rows[m] * build.cm[m];
      if (build.sr_m[m] > 0) addresses += build.sr_m[m] * build.cm[m];
      if (build.sc_m[m] > 0) addresses += build.rows[m] + build.sr_m[m];
      void'(env.sb.compare(sram[m].reads, 5 * addresses,
                           $sformatf("%s reads of memory %0d", tag(), m)));
      void'(env.sb.compare(sram[m].writes, 5 * addresses,
                           $sformatf("%s writes of memory %0d", tag(), m)));
    end
  endtask

  function void check_distinct(int m);
    bit row_en[];
    int row_addr[];
    bit col_en[];
    int col_addr[];
    sram[m].get_segment(1'b0, row_en, row_addr, col_en, col_addr);
    foreach (row_en[a])
      for (int b = a + 1; b < row_en.size(); b++)
        void'(env.sb.check(!(row_en[a] && row_en[b] && row_addr[a] == row_addr[b]), $sformatf(
                           "%s memory %0d row entries %0d and %0d repeat a row", tag(), m, a, b)));
    foreach (col_en[a])
      for (int b = a + 1; b < col_en.size(); b++)
        void'(env.sb.check(!(col_en[a] && col_en[b] && col_addr[a] == col_addr[b]), $sformatf(
                           "%s memory %0d column entries %0d and %0d repeat a column", tag(), m,
                           a, b)));
  endfunction

  function void expect_states(int mask, int want, string what);
    for (int m = 0; m < 4; m++)
      if (mask[m])
        void'(env.sb.compare(state[m], want, $sformatf("%s model state of memory %0d, %s", tag(),
                                                       m, what)));
  endfunction

  // ------------------------------------------------------------ programming
  // After a session with programming: status and directory fields, every
  // pulse inside the header and data span of the window, the window image
  // against the chain, and the new block against the unfused entries.
  task check_programming(bit expect_commit);
    bit [31:0] status;
    bit        image[4][];
    int        pulses = 0;

    env.read_reg(leaf, REG_FUSE_STATUS, status);
    env.sb.note($sformatf("%s FUSE_STATUS 0x%08h, headers 0x%08h 0x%08h 0x%08h 0x%08h", tag(),
                          status, word(0), word(1), word(2), word(3)));
    void'(env.sb.compare(status[2:0], expect_commit ? FST_COMMITTED : FST_NOTHING,
                         $sformatf("%s FUSE_STATUS.PROG", tag())));
    void'(env.sb.compare(status[7:4], expect_headers, $sformatf("%s FUSE_STATUS.HEADERS", tag())));
    void'(env.sb.compare(status[20:8], expect_start, $sformatf("%s FUSE_STATUS.BITS_USED", tag())));

    foreach (fuse_box.history[k]) begin
      int address = fuse_box.history[k].address - base;
      if (!fuse_box.history[k].pulse || address < 0 || address >= size) continue;
      pulses++;
      if (!expect_commit) continue;
      begin
        bit [31:0] header = word(free_header);
        int        offset = header[11:0];
        int        length = header[23:12];
        void'(env.sb.check(address / 32 == free_header ||
                           (address >= offset && address < offset + length), $sformatf(
                           "%s pulse on bit %0d inside header %0d and data %0d to %0d", tag(),
                           address, free_header, offset, offset + length - 1)));
      end
    end
    if (!expect_commit) void'(env.sb.compare(pulses, 0, $sformatf("%s pulses with nothing to add",
                                                                  tag())));
    else begin
      bit [31:0] header = word(free_header);
      bit        block[4][];
      void'(env.sb.check(pulses > 0, $sformatf("%s pulses for a committed block", tag())));
      void'(env.sb.check(header[31] && header_valid(header), $sformatf(
                         "%s header %0d, the lowest unused, valid and committed: 0x%08h", tag(),
                         free_header, header)));
      void'(env.sb.compare(header[11:0], expect_start, $sformatf(
                           "%s offset of block %0d, the data start", tag(), free_header)));
      decode(block, free_header);
      for (int m = 0; m < 4; m++) begin
        bit want[] = new[build.segment_bits(m)];
        for (int e = 0; e < build.entries(m); e++) begin
          int offset = entry_offset(m, e);
          int bits = e < build.sr_m[m] ? build.row_bits : build.col_bits;
          if (sram[m].shift_reg[offset] && !fused_before[m][e])
            for (int b = 0; b <= bits; b++) want[offset+b] = sram[m].shift_reg[offset+b];
        end
        void'(env.sb.check(env.same_bits(block[m], want), $sformatf(
                           "%s memory %0d in block %0d %s, unfused entries %s", tag(), m,
                           free_header, sram[m].chain_text(block[m]), sram[m].chain_text(want))));
      end
    end

    decode(image);
    for (int m = 0; m < 4; m++)
      void'(env.sb.check(env.same_bits(image[m], sram[m].shift_reg), $sformatf(
                         "%s memory %0d window image %s, chain %s", tag(), m,
                         sram[m].chain_text(image[m]), sram[m].chain_text(sram[m].shift_reg))));
    if (expect_commit) mark_fused();
  endtask

  // ------------------------------------------------------------------ reload
  // The chain equals want and the window's committed blocks, the repair is
  // applied, and the registers are back at their reset values.
  task check_reload(bit want[4][], string what);
    bit image[4][];
    decode(image);
    for (int m = 0; m < 4; m++) begin
      void'(env.sb.check(env.same_bits(sram[m].shift_reg, want[m]), $sformatf(
                         "%s %s: memory %0d chain after reload %s, expected %s", tag(), what, m,
                         sram[m].chain_text(sram[m].shift_reg), sram[m].chain_text(want[m]))));
      void'(env.sb.check(env.same_bits(sram[m].shift_reg, image[m]), $sformatf(
                         "%s %s: memory %0d chain equals the committed blocks", tag(), what, m)));
      void'(env.sb.check(env.same_bits(sram[m].active_reg, sram[m].shift_reg), $sformatf(
                         "%s %s: memory %0d repair applied", tag(), what, m)));
    end
    for (int m = 0; m < 4; m++) env.expect_reg(leaf, REG_RESULT + 12'(4 * m), 32'h0);
    env.expect_reg(leaf, REG_STATUS, STATUS_READY);
    mark_fused();
  endtask
endclass

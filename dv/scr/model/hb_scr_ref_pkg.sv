// =============================================================================
// hb_scr_ref_pkg.sv : scrub engine transaction-level reference model
// =============================================================================

package hb_scr_ref_pkg;

  // The shared header carries every code of the engine, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_scr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Fields are narrow vectors and the model keeps them in int.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  // One package holds every class of the model.
  /* verilator lint_off DECLFILENAME */
  // Members are read by the testbench through class handles.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */

  typedef bit [127:0] scr_word_t;

  // ecc classes
  localparam int CLASS_CLEAN     = 0;
  localparam int CLASS_CORRECTED = 1;
  localparam int CLASS_UNCORR    = 2;

  // spare kinds
  localparam int KIND_ROW    = 0;
  localparam int KIND_COLUMN = 1;

  // cell areas, numbered as in the macro model
  localparam int AREA_MAIN_CELL = 0;
  localparam int AREA_ROW_CELL  = 1;
  localparam int AREA_COL_CELL  = 2;
  localparam int AREA_CROSS_CELL = 3;

  // ==========================================================================
  // SEC-DED code
  // ==========================================================================
  int column_table [129][128];
  int syndrome_bit [129][256];
  bit column_built [129];

  function automatic int scr_check_bits(int width);
    int check = 1;
    while ((1 << (check - 1)) < width) check++;
    return check;
  endfunction

  function automatic int scr_data_bits(int width);
    return width - scr_check_bits(width);
  endfunction

  // Data columns are the odd weights of three and up, by weight and then by
  // value. Check bit i has the single column bit i.
  function automatic void scr_build_columns(int width);
    int check = scr_check_bits(width);
    int data  = width - check;
    int list[$];
    if (column_built[width]) return;
    for (int weight = 3; weight <= check; weight += 2)
      for (int value = 0; value < (1 << check); value++)
        if ($countones(value) == weight) list.push_back(value);
    for (int s = 0; s < 256; s++) syndrome_bit[width][s] = -1;
    for (int b = 0; b < width; b++) begin
      column_table[width][b] = b < data ? list[b] : 1 << (b - data);
      syndrome_bit[width][column_table[width][b]] = b;
    end
    column_built[width] = 1'b1;
  endfunction

  function automatic int scr_column(int width, int bit_index);
    scr_build_columns(width);
    return column_table[width][bit_index];
  endfunction

  function automatic scr_word_t scr_encode(int width, scr_word_t data);
    int        data_bits = scr_data_bits(width);
    int        check = 0;
    scr_word_t word = '0;
    scr_build_columns(width);
    for (int d = 0; d < data_bits; d++)
      if (data[d]) begin
        word[d] = 1'b1;
        check ^= column_table[width][d];
      end
    for (int i = 0; i < width - data_bits; i++) word[data_bits+i] = check[i];
    return word;
  endfunction

  function automatic int scr_syndrome(int width, scr_word_t word);
    int syndrome = 0;
    scr_build_columns(width);
    for (int b = 0; b < width; b++) if (word[b]) syndrome ^= column_table[width][b];
    return syndrome;
  endfunction

  typedef struct {
    int        kind;
    int        bit_index;
    int        syndrome;
    scr_word_t fixed;
  } scr_decode_t;

  // Bits above the width are ignored.
  function automatic scr_decode_t scr_decode(int width, scr_word_t word);
    scr_decode_t result;
    scr_word_t   mask = width >= 128 ? '1 : (scr_word_t'(1) << width) - 1;
    result.syndrome  = scr_syndrome(width, word);
    result.bit_index = -1;
    result.fixed     = word & mask;
    if (result.syndrome == 0) result.kind = CLASS_CLEAN;
    else if (syndrome_bit[width][result.syndrome] >= 0) begin
      result.kind      = CLASS_CORRECTED;
      result.bit_index = syndrome_bit[width][result.syndrome];
      result.fixed[result.bit_index] = !result.fixed[result.bit_index];
    end else result.kind = CLASS_UNCORR;
    return result;
  endfunction

  function automatic int scr_physical_column(int width, int cm, bit interleave, int mux,
                                             int bit_index);
    return interleave ? bit_index * cm + mux : mux * width + bit_index;
  endfunction

  // Log type of a fix from the first read and the reread of the same word.
  function automatic int scr_classify(scr_decode_t first, scr_decode_t reread);
    if (first.kind == CLASS_UNCORR || reread.kind == CLASS_UNCORR) return LOG_UNCORR;
    if (reread.kind == CLASS_CORRECTED && reread.bit_index == first.bit_index) return LOG_HARD;
    return LOG_SOFT;
  endfunction

  // ==========================================================================
  // Log entries
  // ==========================================================================
  typedef struct {
    int kind;
    int memory;
    int row;
    int column;
    int detail;
  } scr_log_t;

  function automatic scr_log_t scr_log(int kind, int memory, int row, int column, int detail);
    scr_log_t entry;
    entry.kind   = kind;
    entry.memory = memory;
    entry.row    = row;
    entry.column = column;
    entry.detail = detail;
    return entry;
  endfunction

  function automatic bit [31:0] scr_log_pack(scr_log_t entry);
    return {4'(entry.kind), 4'(entry.memory), 10'(entry.row), 10'(entry.column), 4'(entry.detail)};
  endfunction

  function automatic scr_log_t scr_log_unpack(bit [31:0] value);
    return scr_log(int'(value[31:28]), int'(value[27:24]), int'(value[23:14]), int'(value[13:4]),
                   int'(value[3:0]));
  endfunction

  function automatic string scr_log_name(int kind);
    case (kind)
      LOG_SOFT:       return "SOFT";
      LOG_HARD:       return "HARD";
      LOG_UNCORR:     return "UNCORR";
      LOG_REPAIR:     return "REPAIR";
      LOG_NO_SPARE:   return "NO_SPARE";
      LOG_SPARE_BAD:  return "SPARE_BAD";
      LOG_REFUSED:    return "REFUSED";
      LOG_ABORT:      return "ABORT";
      LOG_CHECK_FAIL: return "CHECK_FAIL";
      default:        return $sformatf("TYPE%0d", kind);
    endcase
  endfunction

  function automatic string scr_log_text(bit [31:0] value);
    scr_log_t entry = scr_log_unpack(value);
    return $sformatf("%s memory %0d row %0d column %0d detail %b", scr_log_name(entry.kind),
                     entry.memory, entry.row, entry.column, 4'(entry.detail));
  endfunction

  // ==========================================================================
  // Memory group
  // ==========================================================================
  class hb_scr_group;
    string name;
    int    memories;
    int    spare_rows;
    int    spare_cols;
    int    row_bits;
    int    col_bits;
    int    word_bits;
    int    addr_bits;
    int    mem_bits;
    int    rows      [16];
    int    cm        [16];
    int    width     [16];
    int    interleave[16];
    int    sr        [16];
    int    sc        [16];

    // Groups of the shipped wrappers, in their packed parameter form.
    function new(string name);
      this.name = name;
      case (name)
        "large": begin
          set_build(16, 5, 5, 10, 10, 128);
          set_packed(256'h0100_00C0_0080_0040_0100_00C0_0080_0040_0100_00C0_0080_0040_0400_0100_0200_0400,
                     64'h4321_4321_4321_1234, 128'h0818_1008_1810_0818_1008_1810_2080_4840,
                     16'hAAA5, 64'h4545_4545_4545_0455, 64'h5345_3453_4534_5355);
        end
        "formal": begin
          set_build(1, 1, 2, 3, 3, 4);
          set_packed(256'h0004, 64'h1, 128'h04, 16'h0, 64'h1, 64'h2);
        end
        default: begin
          set_build(4, 3, 3, 9, 9, 64);
          set_packed(256'h0040_0080_0100_0200, 64'h4123, 128'h0810_2840, 16'h5, 64'h0323,
                     64'h3133);
        end
      endcase
    endfunction

    function void set_build(int memories, int spare_rows, int spare_cols, int row_bits,
                            int col_bits, int word_bits);
      this.memories   = memories;
      this.spare_rows = spare_rows;
      this.spare_cols = spare_cols;
      this.row_bits   = row_bits;
      this.col_bits   = col_bits;
      this.word_bits  = word_bits;
      addr_bits       = row_bits + 4;
      mem_bits        = memories > 1 ? $clog2(memories) : 1;
    endfunction

    function void set_packed(bit [255:0] mem_rows, bit [63:0] mux_log2, bit [127:0] mem_width,
                             bit [15:0] mem_interleave, bit [63:0] mem_sr, bit [63:0] mem_sc);
      for (int m = 0; m < memories; m++) begin
        rows[m]       = int'(mem_rows[16*m+:16]);
        cm[m]         = 1 << mux_log2[4*m+:4];
        width[m]      = int'(mem_width[8*m+:8]);
        interleave[m] = int'(mem_interleave[m]);
        sr[m]         = int'(mem_sr[4*m+:4]);
        sc[m]         = int'(mem_sc[4*m+:4]);
      end
    endfunction

    function int words(int m);
      return rows[m] * cm[m];
    endfunction

    function int columns(int m);
      return width[m] * cm[m];
    endfunction

    function int column_of(int m, int mux, int bit_index);
      return scr_physical_column(width[m], cm[m], interleave[m], mux, bit_index);
    endfunction

    function int mux_of(int m, int column);
      return interleave[m] ? column % cm[m] : column / width[m];
    endfunction

    function int bit_of(int m, int column);
      return interleave[m] ? column / cm[m] : column % width[m];
    endfunction

    function int segment_bits(int m);
      return sr[m] * (1 + row_bits) + sc[m] * (1 + col_bits);
    endfunction

    function int chain_bits();
      int total = 0;
      for (int m = 0; m < memories; m++) total += segment_bits(m);
      return total;
    endfunction

    function int row_offset(int i);
      return i * (1 + row_bits);
    endfunction

    function int col_offset(int m, int j);
      return sr[m] * (1 + row_bits) + j * (1 + col_bits);
    endfunction

    function bit [31:0] word_address(int row, int mux);
      return (row << 4) | mux;
    endfunction
  endclass

  // ==========================================================================
  // Walk order
  // ==========================================================================
  typedef struct {
    int memory;
    int row;
    int mux;
  } scr_word_address_t;

  // One pass over the enabled memories, memory, then row, then mux select.
  function automatic void scr_walk_pass(hb_scr_group group, bit [15:0] mem_enable,
                                        ref scr_word_address_t order[$]);
    order.delete();
    for (int m = 0; m < group.memories; m++) begin
      if (!mem_enable[m]) continue;
      for (int row = 0; row < group.rows[m]; row++)
        for (int mux = 0; mux < group.cm[m]; mux++) order.push_back('{m, row, mux});
    end
  endfunction

  function automatic int scr_pass_words(hb_scr_group group, bit [15:0] mem_enable);
    int total = 0;
    for (int m = 0; m < group.memories; m++) if (mem_enable[m]) total += group.words(m);
    return total;
  endfunction

  // An event outside the group is dropped and counted.
  function automatic bit scr_event_valid(hb_scr_group group, int memory, int address);
    int row = address >> 4;
    int mux = address & 15;
    return memory < group.memories && row < group.rows[memory] && mux < group.cm[memory];
  endfunction

  // ==========================================================================
  // Repair latency on an idle port
  // ==========================================================================
  // Cycles with the chain request high for one repair with the grant tied
  // high, no mirror entry and a spare that passes its test. live_column is 1
  // when the memory has a spare column in use, mux_sum is Q and rows_above
  // is k of the formula.
  function automatic int scr_repair_latency(hb_scr_group group, int m, int kind, bit live_column,
                                            int mux_sum, int rows_above);
    int ring = group.chain_bits() + 1;
    int test;
    int copy;
    if (kind == KIND_ROW) begin
      test = 8 * group.cm[m] + 4 + 4 * live_column;
      copy = live_column ? 8 * group.cm[m] + 2 * group.spare_cols + mux_sum + 3 :
          8 * group.cm[m] + 1;
    end else begin
      test = 8 * group.rows[m] + group.spare_rows + 2 + (rows_above < 2 ? 2 - rows_above : 0);
      copy = 9 * group.rows[m] + 1;
    end
    return 2 * ring + 19 + test + (copy > ring + 1 ? copy - ring - 1 : 0);
  endfunction

  // ==========================================================================
  // Allocation, spare tests and chain contents
  // ==========================================================================
  typedef struct {
    int memory;
    int row;
    int column;
  } scr_cell_t;

  typedef struct {
    int memory;
    int area;
    int line;
    int position;
  } scr_spare_cell_t;

  typedef struct {
    int result;
    int memory;
    int kind;
    int entry;
    int line;
    int check_row;
    int check_mux;
  } scr_repair_t;

  class hb_scr_alloc_model;
    hb_scr_group     group;
    bit              repair_enable;

    // repair register of every memory, bit for bit as the macros hold it
    bit              segment    [16][];
    bit              bad_row    [16][8];
    bit              bad_col    [16][8];
    scr_cell_t       history    [$];
    scr_spare_cell_t spare_faults[$];
    scr_log_t        logs       [$];
    scr_repair_t     last;
    int              repairs;

    function new(hb_scr_group group);
      this.group = group;
      for (int m = 0; m < group.memories; m++) begin
        segment[m] = new[group.segment_bits(m)];
        foreach (segment[m][k]) segment[m][k] = 1'b0;
      end
      last.result = RESULT_NONE;
    endfunction

    // ---------------------------------------------------------- segments
    function void load_segment(int m, bit bits[]);
      segment[m] = new[bits.size()];
      foreach (bits[k]) segment[m][k] = bits[k];
    endfunction

    function int field(int m, int offset, int bits);
      int value = 0;
      for (int k = 0; k < bits; k++) value = (value << 1) | segment[m][offset+k];
      return value;
    endfunction

    function bit row_enabled(int m, int i);
      return segment[m][group.row_offset(i)];
    endfunction

    function int row_line(int m, int i);
      return field(m, group.row_offset(i) + 1, group.row_bits);
    endfunction

    function bit col_enabled(int m, int j);
      return segment[m][group.col_offset(m, j)];
    endfunction

    function int col_line(int m, int j);
      return field(m, group.col_offset(m, j) + 1, group.col_bits);
    endfunction

    function void set_entry(int m, int kind, int entry, bit enable, int line);
      int offset = kind == KIND_ROW ? group.row_offset(entry) : group.col_offset(m, entry);
      int bits = kind == KIND_ROW ? group.row_bits : group.col_bits;
      segment[m][offset] = enable;
      for (int k = 0; k < bits; k++) segment[m][offset+1+k] = line[bits-1-k];
    endfunction

    function bit row_repaired(int m, int row);
      for (int i = 0; i < group.sr[m]; i++) if (row_enabled(m, i) && row_line(m, i) == row) return 1;
      return 0;
    endfunction

    function bit col_repaired(int m, int column);
      for (int j = 0; j < group.sc[m]; j++)
        if (col_enabled(m, j) && col_line(m, j) == column) return 1;
      return 0;
    endfunction

    function int free_entry(int m, int kind);
      int count = kind == KIND_ROW ? group.sr[m] : group.sc[m];
      for (int e = 0; e < count; e++)
        if (kind == KIND_ROW ? !row_enabled(m, e) && !bad_row[m][e] :
                               !col_enabled(m, e) && !bad_col[m][e])
          return e;
      return -1;
    endfunction

    function int free_count(int m, int kind);
      int count = kind == KIND_ROW ? group.sr[m] : group.sc[m];
      int total = 0;
      for (int e = 0; e < count; e++)
        if (kind == KIND_ROW ? !row_enabled(m, e) && !bad_row[m][e] :
                               !col_enabled(m, e) && !bad_col[m][e])
          total++;
      return total;
    endfunction

    function bit [31:0] bad_spares(int m);
      bit [31:0] value = '0;
      for (int e = 0; e < 5; e++) begin
        value[e]   = bad_row[m][e];
        value[8+e] = bad_col[m][e];
      end
      return value;
    endfunction

    // --------------------------------------------------------- spare tests
    // Stuck and transition cells fail the march whatever their value.
    function bit spare_fails(int m, int kind, int entry);
      foreach (spare_faults[f]) begin
        scr_spare_cell_t spare = spare_faults[f];
        if (spare.memory != m) continue;
        if (kind == KIND_ROW) begin
          if (spare.area == AREA_ROW_CELL && spare.line == entry) return 1;
          if (spare.area == AREA_CROSS_CELL && spare.line == entry && spare.position < group.sc[m] &&
              col_enabled(m, spare.position))
            return 1;
        end else begin
          if (spare.area == AREA_COL_CELL && spare.position == entry && !row_repaired(m, spare.line))
            return 1;
          if (spare.area == AREA_CROSS_CELL && spare.position == entry && spare.line < group.sr[m] &&
              row_enabled(m, spare.line))
            return 1;
        end
      end
      return 0;
    endfunction

    // ------------------------------------------------------------- history
    function void history_flags(int m, int row, int column, output bit hist_row,
                                output bit hist_col);
      hist_row = 0;
      hist_col = 0;
      foreach (history[h]) begin
        if (history[h].memory != m) continue;
        if (history[h].row == row && history[h].column != column) hist_row = 1;
        if (history[h].column == column && history[h].row != row) hist_col = 1;
      end
    endfunction

    function void history_add(int m, int row, int column);
      history.push_back('{m, row, column});
      if (history.size() > SCR_HISTORY) void'(history.pop_front());
    endfunction

    // ---------------------------------------------------------- allocation
    function void log_line(int kind, int m, int spare_kind, int line, int detail);
      logs.push_back(scr_log(kind, m, spare_kind == KIND_ROW ? line : 0,
                             spare_kind == KIND_COLUMN ? line : 0, detail));
    endfunction

    // Steps 3 to 5. A spare that fails its test is marked bad and the whole
    // decision runs again with the same history flags, so a preference taken
    // from the free counts can change.
    function int preferred(int m, bit hist_row, bit hist_col);
      if (hist_col) return KIND_COLUMN;
      if (hist_row) return KIND_ROW;
      return free_count(m, KIND_ROW) >= free_count(m, KIND_COLUMN) ? KIND_ROW : KIND_COLUMN;
    endfunction

    // NO_SPARE reports the kind fixed or preferred by the last decision,
    // never the fallback kind, and the entry of the last spare that failed,
    // which can be of the other kind.
    function void allocate(int m, int fixed_kind, bit hist_row, bit hist_col, int row, int column,
                           bit software);
      int failed_entry = 0;
      forever begin
        int kind = fixed_kind >= 0 ? fixed_kind : preferred(m, hist_row, hist_col);
        int chosen = kind;
        int entry = free_entry(m, kind);
        int line;
        if (entry < 0 && fixed_kind < 0) begin
          chosen = kind == KIND_ROW ? KIND_COLUMN : KIND_ROW;
          entry  = free_entry(m, chosen);
        end
        if (entry < 0) begin
          logs.push_back(scr_log(LOG_NO_SPARE, m, row, column,
                                 (kind == KIND_COLUMN ? 8 : 0) | (software ? 2 : 0)));
          last.result = RESULT_NO_SPARE;
          last.kind   = kind;
          last.entry  = failed_entry;
          last.line   = kind == KIND_ROW ? row : column;
          return;
        end
        line = chosen == KIND_ROW ? row : column;
        if (spare_fails(m, chosen, entry)) begin
          if (chosen == KIND_ROW) bad_row[m][entry] = 1;
          else bad_col[m][entry] = 1;
          log_line(LOG_SPARE_BAD, m, chosen, line, (chosen == KIND_COLUMN ? 8 : 0) | entry);
          failed_entry = entry;
          continue;
        end
        set_entry(m, chosen, entry, 1'b1, line);
        log_line(LOG_REPAIR, m, chosen, line, (chosen == KIND_COLUMN ? 8 : 0) | entry);
        last.result = RESULT_REPAIRED;
        last.kind   = chosen;
        last.entry  = entry;
        last.line   = line;
        repairs++;
        return;
      end
    endfunction

    // Hard cell at (row, mux, bit): history flags are taken before the cell
    // enters the history. Returns 1 when a repair starts.
    function bit hard_cell(int m, int row, int mux, int bit_index, bit start_repair = 1'b1);
      int column = group.column_of(m, mux, bit_index);
      bit hist_row, hist_col;
      history_flags(m, row, column, hist_row, hist_col);
      history_add(m, row, column);
      if (!repair_enable || !start_repair) return 0;
      repair_cell(m, row, mux, column, hist_row, hist_col);
      return 1;
    endfunction

    function void repair_cell(int m, int row, int mux, int column, bit hist_row, bit hist_col);
      bit row_done = row_repaired(m, row);
      bit col_done = col_repaired(m, column);
      int kind;
      last.memory    = m;
      last.line      = 0;
      last.check_row = row;
      last.check_mux = mux;
      // A crossing cell chooses no spare and reports its row.
      if (row_done && col_done) begin
        logs.push_back(scr_log(LOG_NO_SPARE, m, row, column, 4));
        last.result = RESULT_NO_SPARE;
        last.kind   = KIND_ROW;
        last.entry  = 0;
        last.line   = row;
        return;
      end
      kind = row_done ? KIND_COLUMN : col_done ? KIND_ROW : -1;
      allocate(m, kind, hist_row, hist_col, row, column, 1'b0);
    endfunction

    // Software request of a row or column line.
    function void software_request(int m, bit column_kind, int line);
      int kind = column_kind ? KIND_COLUMN : KIND_ROW;
      int detail = column_kind ? 8 : 0;
      last.memory = m;
      last.kind   = kind;
      last.line   = line;
      last.entry  = 0;
      if (!repair_enable) begin
        log_line(LOG_REFUSED, m, kind, line, detail | WHY_REPAIR_OFF);
        last.result = RESULT_REFUSED;
        return;
      end
      if (m >= group.memories ||
          (column_kind ? line >= group.columns(m) : line >= group.rows[m])) begin
        log_line(LOG_REFUSED, m, kind, line, detail | WHY_OUT_OF_RANGE);
        last.result = RESULT_REFUSED;
        return;
      end
      if (column_kind ? col_repaired(m, line) : row_repaired(m, line)) begin
        log_line(LOG_REFUSED, m, kind, line, detail | WHY_ENTRY_EXISTS);
        last.result = RESULT_REFUSED;
        return;
      end
      last.check_row = column_kind ? 0 : line;
      last.check_mux = column_kind ? group.mux_of(m, line) : 0;
      allocate(m, kind, 1'b0, 1'b0, column_kind ? 0 : line, column_kind ? line : 0, 1'b1);
    endfunction

    // ----------------------------------------------------------- chain
    // Whole ring in shift order: the first bit out is memory MEMORIES-1's.
    function void chain_bits(output bit bits[$]);
      bits.delete();
      for (int m = group.memories - 1; m >= 0; m--) foreach (segment[m][k]) bits.push_back(segment[m][k]);
    endfunction

    function string segment_text(int m);
      string text = "";
      for (int i = 0; i < group.sr[m]; i++)
        text = {text, $sformatf(" R%0d:%0d/%0d", i, row_enabled(m, i), row_line(m, i))};
      for (int j = 0; j < group.sc[m]; j++)
        text = {text, $sformatf(" C%0d:%0d/%0d", j, col_enabled(m, j), col_line(m, j))};
      return text;
    endfunction
  endclass

endpackage
/* verilator lint_on VARHIDDEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */

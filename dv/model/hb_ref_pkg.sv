// =============================================================================
// hb_ref_pkg.sv : transaction-level reference model and optimal solver
// =============================================================================

package hb_ref_pkg;

  // The shared header carries the codes of every unit, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The codes are narrow vectors and the model keeps them in int.
  /* verilator lint_off WIDTHEXPAND */
  // One package holds every class of the model.
  /* verilator lint_off DECLFILENAME */
  // Result fields are read by the testbench through class handles, which
  // the lint pass does not follow.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int HB_REF_MEMORIES = 16;
  localparam int HB_REF_NO_SLOT = -1;

  // Ways in which a spill of the walk meets a shared line
  localparam int HB_REF_SHARE_COLUMN = 0;  // row spill on a column a row spill took
  localparam int HB_REF_SHARE_ROW = 1;  // column spill on a row a column spill took
  localparam int HB_REF_SHARE_CROSS_COLUMN = 2;  // column spill on a column a row spill took
  localparam int HB_REF_SHARE_CROSS_ROW = 3;  // column spill on a row a row spill took
  localparam int HB_REF_SHARE_EXHAUSTED = 4;  // spill takes the other kind though it shares
  localparam int HB_REF_SHARES = 5;

  function automatic string share_name(int share);
    case (share)
      HB_REF_SHARE_COLUMN:       return "column";
      HB_REF_SHARE_ROW:          return "row";
      HB_REF_SHARE_CROSS_COLUMN: return "cross column";
      HB_REF_SHARE_CROSS_ROW:    return "cross row";
      HB_REF_SHARE_EXHAUSTED:    return "exhausted";
      default:                   return $sformatf("SHARE%0d", share);
    endcase
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      KIND_EMPTY:   return "EMPTY";
      KIND_PIVOT:   return "PIVOT";
      KIND_PIVOT_R: return "PIVOT_R";
      KIND_PIVOT_C: return "PIVOT_C";
      KIND_LINE_R:  return "LINE_R";
      KIND_LINE_C:  return "LINE_C";
      KIND_FUSED_R: return "FUSED_R";
      KIND_FUSED_C: return "FUSED_C";
      KIND_NONE_R:  return "NONE_R";
      KIND_NONE_C:  return "NONE_C";
      KIND_WEAK_R:  return "WEAK_R";
      KIND_WEAK_C:  return "WEAK_C";
      default:      return $sformatf("KIND%0d", kind);
    endcase
  endfunction

  function automatic string reason_name(int reason);
    case (reason)
      WHY_NONE:        return "NONE";
      WHY_OVERFLOW:    return "OVERFLOW";
      WHY_EXHAUSTED:   return "EXHAUSTED";
      WHY_IN_USE:      return "IN_USE";
      WHY_BAD_IN_USE:  return "BAD_IN_USE";
      WHY_NO_SOLUTION: return "NO_SOLUTION";
      default:         return $sformatf("WHY%0d", reason);
    endcase
  endfunction

  function automatic string state_name(int state);
    case (state)
      RES_NOT_RUN:      return "NOT_RUN";
      RES_PASS:         return "PASS";
      RES_REPAIRED:     return "REPAIRED";
      RES_UNREPAIRABLE: return "UNREPAIRABLE";
      RES_ABORTED:      return "ABORTED";
      RES_FAILED:       return "FAILED";
      default:          return $sformatf("STATE%0d", state);
    endcase
  endfunction

  // Kind groups
  function automatic bit kind_fixes_row(int kind);
    return kind == KIND_PIVOT_R || kind == KIND_LINE_R || kind == KIND_FUSED_R ||
        kind == KIND_NONE_R;
  endfunction

  function automatic bit kind_fixes_col(int kind);
    return kind == KIND_PIVOT_C || kind == KIND_LINE_C || kind == KIND_FUSED_C ||
        kind == KIND_NONE_C;
  endfunction

  function automatic bit kind_row_pivot(int kind);
    return kind == KIND_PIVOT || kind == KIND_PIVOT_C || kind == KIND_WEAK_C;
  endfunction

  function automatic bit kind_col_pivot(int kind);
    return kind == KIND_PIVOT || kind == KIND_PIVOT_R || kind == KIND_WEAK_R;
  endfunction

  // Kinds whose row (column) field carries a value worth comparing
  function automatic bit kind_uses_row(int kind);
    return kind == KIND_PIVOT || kind == KIND_PIVOT_R || kind == KIND_PIVOT_C ||
        kind == KIND_LINE_R || kind == KIND_FUSED_R || kind == KIND_NONE_R ||
        kind == KIND_WEAK_R || kind == KIND_WEAK_C;
  endfunction

  function automatic bit kind_uses_col(int kind);
    return kind == KIND_PIVOT || kind == KIND_PIVOT_R || kind == KIND_PIVOT_C ||
        kind == KIND_LINE_C || kind == KIND_FUSED_C || kind == KIND_NONE_C ||
        kind == KIND_WEAK_R || kind == KIND_WEAK_C;
  endfunction

  // ===========================================================================
  // Build and group geometry
  // ===========================================================================
  class hb_ref_cfg;
    int Sr;
    int Sc;
    int R;
    int C;
    int memories;
    int rows      [HB_REF_MEMORIES];
    int cm        [HB_REF_MEMORIES];
    int width     [HB_REF_MEMORIES];
    bit interleave[HB_REF_MEMORIES];
    int sr_m      [HB_REF_MEMORIES];
    int sc_m      [HB_REF_MEMORIES];

    // The large build with its default group
    function new();
      Sr       = 5;
      Sc       = 5;
      R        = 10;
      C        = 10;
      memories = 16;
      set_memory(0, 1024, 16, 64, 1'b1, 5, 5);
      set_memory(1, 512, 8, 72, 1'b0, 5, 5);
      set_memory(2, 256, 4, 128, 1'b1, 4, 3);
      set_memory(3, 1024, 2, 32, 1'b0, 0, 5);
      for (int m = 4; m < 16; m++)
        set_memory(m, 64 * (m % 4 + 1), 2 << (m % 4), 8 * (m % 3 + 1), m % 2 == 1, 5 - m % 2,
                   5 - m % 3);
    endfunction

    function void set_memory(int m, int main_rows, int mux, int bits, bit interleaved,
                             int spare_rows, int spare_cols);
      rows[m]       = main_rows;
      cm[m]         = mux;
      width[m]      = bits;
      interleave[m] = interleaved;
      sr_m[m]       = spare_rows;
      sc_m[m]       = spare_cols;
    endfunction

    static function hb_ref_cfg large_build();
      hb_ref_cfg cfg = new();
      return cfg;
    endfunction

    static function hb_ref_cfg small_build();
      hb_ref_cfg cfg = new();
      cfg.Sr       = 3;
      cfg.Sc       = 3;
      cfg.R        = 9;
      cfg.C        = 9;
      cfg.memories = 4;
      cfg.set_memory(0, 512, 8, 64, 1'b1, 3, 3);
      cfg.set_memory(1, 256, 4, 40, 1'b0, 2, 3);
      cfg.set_memory(2, 128, 2, 16, 1'b1, 3, 1);
      cfg.set_memory(3, 64, 16, 8, 1'b0, 0, 3);
      return cfg;
    endfunction

    // The formal build has no listed group, so both memories take the full size.
    static function hb_ref_cfg formal_build();
      hb_ref_cfg cfg = new();
      cfg.Sr       = 2;
      cfg.Sc       = 2;
      cfg.R        = 3;
      cfg.C        = 3;
      cfg.memories = 2;
      cfg.set_memory(0, 8, 2, 4, 1'b1, 2, 2);
      cfg.set_memory(1, 8, 2, 4, 1'b0, 2, 2);
      return cfg;
    endfunction

    function int columns(int m);
      return width[m] * cm[m];
    endfunction

    // Physical column of bit b at mux select s
    function int column_of(int m, int s, int b);
      if (interleave[m]) return b * cm[m] + s;
      return s * width[m] + b;
    endfunction
  endclass

  // ===========================================================================
  // March program
  // ===========================================================================
  class hb_ref_program;
    int elements;
    bit down  [HB_MCODE_WORDS];
    int count [HB_MCODE_WORDS];
    bit write [HB_MCODE_WORDS][6];
    bit invert[HB_MCODE_WORDS][6];
    int reads;
    int writes;

    // March C-, the program after reset
    function new();
      bit [31:0] words[HB_MCODE_WORDS] = '{32'h0012, 32'h00C4, 32'h0064, 32'h00C5, 32'h0065,
                                            32'h0002, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
      decode(words);
    endfunction

    // The first element with count 0 ends the program, and the words after
    // it are never read. Count 7 runs six operations.
    function void decode(bit [31:0] words[HB_MCODE_WORDS]);
      elements = 0;
      reads    = 0;
      writes   = 0;
      foreach (words[e]) begin
        int operations = int'(words[e][MC_COUNT_LSB+:3]);
        if (operations == 0) break;
        if (operations == 7) operations = 6;
        down[e]  = words[e][MC_DOWN];
        count[e] = operations;
        for (int k = 0; k < 6; k++) begin
          write[e][k]  = k < operations && words[e][MC_OPS_LSB+2*k];
          invert[e][k] = k < operations && words[e][MC_OPS_LSB+2*k+1];
          if (k < operations && write[e][k]) writes++;
          else if (k < operations) reads++;
        end
        elements++;
      end
    endfunction

    function bit empty();
      return elements == 0;
    endfunction

    // Addresses of one phase of memory m, zero for a skipped phase
    function int phase_addresses(hb_ref_cfg cfg, int m, int phase);
      case (phase)
        PHASE_SPARE_ROW: return cfg.sr_m[m] * cfg.cm[m];
        PHASE_SPARE_COL: return cfg.sc_m[m] > 0 ? cfg.rows[m] + cfg.sr_m[m] : 0;
        default:         return cfg.rows[m] * cfg.cm[m];
      endcase
    endfunction

    // Addresses that every element visits in one session of memory m. A
    // test-only session runs the array phase alone.
    function int session_addresses(hb_ref_cfg cfg, int m, bit test_only);
      int total = phase_addresses(cfg, m, PHASE_ARRAY);
      if (!test_only) begin
        total += phase_addresses(cfg, m, PHASE_SPARE_ROW);
        total += phase_addresses(cfg, m, PHASE_SPARE_COL);
      end
      return total;
    endfunction

    function longint session_operations(hb_ref_cfg cfg, int m, bit test_only);
      return longint'(reads + writes) * session_addresses(cfg, m, test_only);
    endfunction

    function string to_string();
      string text = "";
      for (int e = 0; e < elements; e++) begin
        text = {text, e > 0 ? "; " : "", down[e] ? "down(" : "up("};
        for (int k = 0; k < count[e]; k++)
          text = {text, k > 0 ? "," : "", write[e][k] ? "w" : "r", invert[e][k] ? "1" : "0"};
        text = {text, ")"};
      end
      return {"{", text, "}"};
    endfunction
  endclass

  // ===========================================================================
  // Spare test log
  // ===========================================================================
  class hb_ref_spare_log;
    int Sr;
    int Sc;
    bit row_fail  [];
    bit row_multi [];
    int row_line  [];
    bit col_fail  [];
    bit col_multi [];
    int col_line  [];
    bit cross_fail[];

    function new(int spare_rows, int spare_cols);
      Sr         = spare_rows;
      Sc         = spare_cols;
      row_fail   = new[Sr];
      row_multi  = new[Sr];
      row_line   = new[Sr];
      col_fail   = new[Sc];
      col_multi  = new[Sc];
      col_line   = new[Sc];
      cross_fail = new[Sr * Sc];
      clear();
    endfunction

    function void clear();
      foreach (row_fail[i]) begin
        row_fail[i]  = 1'b0;
        row_multi[i] = 1'b0;
        row_line[i]  = 0;
      end
      foreach (col_fail[j]) begin
        col_fail[j]  = 1'b0;
        col_multi[j] = 1'b0;
        col_line[j]  = 0;
      end
      foreach (cross_fail[k]) cross_fail[k] = 1'b0;
    endfunction

    // Cells of one word go in ascending column order, so a second column of
    // the same word sets multi.
    function void row_cell(int i, int column);
      if (!row_fail[i]) begin
        row_fail[i] = 1'b1;
        row_line[i] = column;
      end else if (row_line[i] != column) row_multi[i] = 1'b1;
    endfunction

    function void col_cell(int j, int row);
      if (!col_fail[j]) begin
        col_fail[j] = 1'b1;
        col_line[j] = row;
      end else if (col_line[j] != row) col_multi[j] = 1'b1;
    endfunction

    function void cross_cell(int i, int j);
      cross_fail[i*Sc+j] = 1'b1;
    endfunction

    function bit get_cross(int i, int j);
      return cross_fail[i*Sc+j];
    endfunction

    function bit row_bad(int i, bit row_enabled[]);
      if (row_multi[i]) return 1'b1;
      if (!row_enabled[i]) for (int j = 0; j < Sc; j++) if (get_cross(i, j)) return 1'b1;
      return 1'b0;
    endfunction

    function bit col_bad(int j, bit row_enabled[]);
      if (col_multi[j]) return 1'b1;
      for (int i = 0; i < Sr; i++) if (get_cross(i, j) && row_enabled[i]) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  // ===========================================================================
  // Fault collector
  // ===========================================================================
  class hb_ref_collector;
    int Sr;
    int Sc;
    int slots;

    int slot_kind       [];
    int slot_row        [];
    int slot_col        [];
    bit rspill_valid    [];
    int rspill_col      [];
    bit rspill_ptr_valid[];
    int rspill_ptr      [];
    bit cspill_valid    [];
    int cspill_row      [];
    bit cspill_ptr_valid[];
    int cspill_ptr      [];

    bit aborted;
    int reason;
    int words;
    int singles;

    function new(int spare_rows, int spare_cols);
      Sr               = spare_rows;
      Sc               = spare_cols;
      slots            = Sr + Sc;
      slot_kind        = new[slots];
      slot_row         = new[slots];
      slot_col         = new[slots];
      rspill_valid     = new[slots];
      rspill_col       = new[slots];
      rspill_ptr_valid = new[slots];
      rspill_ptr       = new[slots];
      cspill_valid     = new[slots];
      cspill_row       = new[slots];
      cspill_ptr_valid = new[slots];
      cspill_ptr       = new[slots];
      clear();
    endfunction

    function void clear();
      for (int k = 0; k < slots; k++) begin
        slot_kind[k]        = KIND_EMPTY;
        slot_row[k]         = 0;
        slot_col[k]         = 0;
        rspill_valid[k]     = 1'b0;
        rspill_col[k]       = 0;
        rspill_ptr_valid[k] = 1'b0;
        rspill_ptr[k]       = 0;
        cspill_valid[k]     = 1'b0;
        cspill_row[k]       = 0;
        cspill_ptr_valid[k] = 1'b0;
        cspill_ptr[k]       = 0;
      end
      aborted = 1'b0;
      reason  = WHY_NONE;
      words   = 0;
      singles = 0;
    endfunction

    function hb_ref_collector copy();
      hb_ref_collector other = new(Sr, Sc);
      for (int k = 0; k < slots; k++) begin
        other.load_slot(k, slot_kind[k], slot_row[k], slot_col[k], rspill_valid[k], rspill_col[k],
                        rspill_ptr_valid[k], rspill_ptr[k], cspill_valid[k], cspill_row[k],
                        cspill_ptr_valid[k], cspill_ptr[k]);
      end
      other.aborted = aborted;
      other.reason  = reason;
      other.words   = words;
      other.singles = singles;
      return other;
    endfunction

    // Fills one slot, for a testbench that rebuilds the state from the RTL
    function void load_slot(int k, int kind, int row, int col, bit rs_valid, int rs_col,
                            bit rs_ptr_valid, int rs_ptr, bit cs_valid, int cs_row,
                            bit cs_ptr_valid, int cs_ptr);
      slot_kind[k]        = kind;
      slot_row[k]         = row;
      slot_col[k]         = col;
      rspill_valid[k]     = rs_valid;
      rspill_col[k]       = rs_col;
      rspill_ptr_valid[k] = rs_ptr_valid;
      rspill_ptr[k]       = rs_ptr;
      cspill_valid[k]     = cs_valid;
      cspill_row[k]       = cs_row;
      cspill_ptr_valid[k] = cs_ptr_valid;
      cspill_ptr[k]       = cs_ptr;
    endfunction

    // ------------------------------------------------------------- queries
    function int rows_left();
      int n = Sr;
      for (int k = 0; k < slots; k++) if (kind_fixes_row(slot_kind[k])) n--;
      return n;
    endfunction

    function int cols_left();
      int n = Sc;
      for (int k = 0; k < slots; k++) if (kind_fixes_col(slot_kind[k])) n--;
      return n;
    endfunction

    function bit row_covered(int r);
      for (int k = 0; k < slots; k++) begin
        if ((slot_kind[k] == KIND_PIVOT_R || slot_kind[k] == KIND_LINE_R) && slot_row[k] == r)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit col_covered(int c);
      for (int k = 0; k < slots; k++) begin
        if ((slot_kind[k] == KIND_PIVOT_C || slot_kind[k] == KIND_LINE_C) && slot_col[k] == c)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit row_in_use(int r);
      for (int k = 0; k < slots; k++) begin
        if (slot_kind[k] == KIND_FUSED_R && slot_row[k] == r) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit col_in_use(int c);
      for (int k = 0; k < slots; k++) begin
        if (slot_kind[k] == KIND_FUSED_C && slot_col[k] == c) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int lowest_empty();
      for (int k = 0; k < slots; k++) if (slot_kind[k] == KIND_EMPTY) return k;
      return HB_REF_NO_SLOT;
    endfunction

    function int find_slot(int kind, bit by_row, int value);
      for (int k = 0; k < slots; k++) begin
        if (slot_kind[k] == kind && (by_row ? slot_row[k] : slot_col[k]) == value) return k;
      end
      return HB_REF_NO_SLOT;
    endfunction

    function int row_pivot_slot(int r);
      for (int k = 0; k < slots; k++) begin
        if (kind_row_pivot(slot_kind[k]) && slot_row[k] == r) return k;
      end
      return HB_REF_NO_SLOT;
    endfunction

    function int col_pivot_slot(int c);
      for (int k = 0; k < slots; k++) begin
        if (kind_col_pivot(slot_kind[k]) && slot_col[k] == c) return k;
      end
      return HB_REF_NO_SLOT;
    endfunction

    // --------------------------------------------------------- slot updates
    function void abort(int why);
      if (aborted) return;
      aborted = 1'b1;
      reason  = why;
    endfunction

    function bit new_slot(int kind, int row, int col);
      int k = lowest_empty();
      if (k == HB_REF_NO_SLOT) return 1'b0;
      slot_kind[k]        = kind;
      slot_row[k]         = row;
      slot_col[k]         = col;
      rspill_valid[k]     = 1'b0;
      rspill_ptr_valid[k] = 1'b0;
      cspill_valid[k]     = 1'b0;
      cspill_ptr_valid[k] = 1'b0;
      return 1'b1;
    endfunction

    function void release_row(int r);
      for (int k = 0; k < slots; k++) begin
        if (rspill_valid[k] && slot_row[k] == r) begin
          rspill_valid[k]     = 1'b0;
          rspill_ptr_valid[k] = 1'b0;
        end
        if (cspill_valid[k] && cspill_row[k] == r) begin
          cspill_valid[k]     = 1'b0;
          cspill_ptr_valid[k] = 1'b0;
        end
      end
    endfunction

    function void release_col(int c);
      for (int k = 0; k < slots; k++) begin
        if (rspill_valid[k] && rspill_col[k] == c) begin
          rspill_valid[k]     = 1'b0;
          rspill_ptr_valid[k] = 1'b0;
        end
        if (cspill_valid[k] && slot_col[k] == c) begin
          cspill_valid[k]     = 1'b0;
          cspill_ptr_valid[k] = 1'b0;
        end
      end
    endfunction

    // Returns WHY_NONE on success, else the reason the allocation failed.
    // HB_REF_NO_SLOT stands for the missing EMPTY slot.
    function int try_alloc_row(int r);
      int k;
      if (rows_left() <= 0) return WHY_EXHAUSTED;
      if (row_in_use(r)) return WHY_IN_USE;
      k = find_slot(KIND_PIVOT, 1'b1, r);
      if (k != HB_REF_NO_SLOT) slot_kind[k] = KIND_PIVOT_R;
      else begin
        k = find_slot(KIND_WEAK_C, 1'b1, r);
        if (k != HB_REF_NO_SLOT) slot_kind[k] = KIND_LINE_R;
        else if (!new_slot(KIND_LINE_R, r, 0)) return HB_REF_NO_SLOT;
      end
      release_row(r);
      return WHY_NONE;
    endfunction

    function int try_alloc_col(int c);
      int k;
      if (cols_left() <= 0) return WHY_EXHAUSTED;
      if (col_in_use(c)) return WHY_IN_USE;
      k = find_slot(KIND_PIVOT, 1'b0, c);
      if (k != HB_REF_NO_SLOT) slot_kind[k] = KIND_PIVOT_C;
      else begin
        k = find_slot(KIND_WEAK_R, 1'b0, c);
        if (k != HB_REF_NO_SLOT) slot_kind[k] = KIND_LINE_C;
        else if (!new_slot(KIND_LINE_C, 0, c)) return HB_REF_NO_SLOT;
      end
      release_col(c);
      return WHY_NONE;
    endfunction

    function void forced_row(int r);
      int why = try_alloc_row(r);
      if (why == HB_REF_NO_SLOT) abort(WHY_EXHAUSTED);
      else if (why != WHY_NONE) abort(why);
    endfunction

    function void forced_col(int c);
      int why = try_alloc_col(c);
      if (why == HB_REF_NO_SLOT) abort(WHY_EXHAUSTED);
      else if (why != WHY_NONE) abort(why);
    endfunction

    // An early allocation falls back only when its kind is exhausted. A
    // missing EMPTY slot with spares left is a failed allocation.
    function void early_row(int r, int c);
      if (rows_left() <= 0) forced_col(c);
      else forced_row(r);
    endfunction

    function void early_col(int c, int r);
      if (cols_left() <= 0) forced_row(r);
      else forced_col(c);
    endfunction

    // ---------------------------------------------------------------- seeding
    function void seed(int sr_m, int sc_m, bit row_en[], int row_addr[], bit col_en[],
                       int col_addr[], hb_ref_spare_log log);
      bit row_enabled[];
      bit col_enabled[];
      int why;

      clear();
      row_enabled = new[Sr];
      col_enabled = new[Sc];
      for (int i = 0; i < Sr; i++) row_enabled[i] = i < sr_m && i < row_en.size() && row_en[i];
      for (int j = 0; j < Sc; j++) col_enabled[j] = j < sc_m && j < col_en.size() && col_en[j];

      // in use
      for (int i = 0; i < Sr; i++) begin
        if (row_enabled[i]) void'(new_slot(KIND_FUSED_R, row_addr[i], 0));
      end
      for (int j = 0; j < Sc; j++) begin
        if (col_enabled[j]) void'(new_slot(KIND_FUSED_C, 0, col_addr[j]));
      end

      // absent
      for (int i = sr_m; i < Sr; i++) void'(new_slot(KIND_NONE_R, i, 0));
      for (int j = sc_m; j < Sc; j++) void'(new_slot(KIND_NONE_C, 0, j));

      // bad
      for (int i = 0; i < sr_m; i++) begin
        if (log.row_bad(i, row_enabled)) begin
          if (row_enabled[i]) begin
            abort(WHY_BAD_IN_USE);
            return;
          end
          void'(new_slot(KIND_NONE_R, i, 0));
        end
      end
      for (int j = 0; j < sc_m; j++) begin
        if (log.col_bad(j, row_enabled)) begin
          if (col_enabled[j]) begin
            abort(WHY_BAD_IN_USE);
            return;
          end
          void'(new_slot(KIND_NONE_C, 0, j));
        end
      end

      // one line, rows
      for (int i = 0; i < sr_m; i++) begin
        int c;
        if (!log.row_fail[i] || log.row_bad(i, row_enabled)) continue;
        c = log.row_line[i];
        if (col_covered(c) || col_in_use(c)) continue;
        if (row_enabled[i]) begin
          why = try_alloc_col(c);
          if (why == WHY_EXHAUSTED) abort(WHY_BAD_IN_USE);
          else if (why == HB_REF_NO_SLOT) abort(WHY_EXHAUSTED);
          else if (why != WHY_NONE) abort(why);
        end else if (find_slot(KIND_WEAK_R, 1'b0, c) != HB_REF_NO_SLOT) begin
          if (cols_left() > 0) void'(try_alloc_col(c));
          else if (!new_slot(KIND_NONE_R, i, 0)) abort(WHY_OVERFLOW);
        end else if (!new_slot(KIND_WEAK_R, i, c)) abort(WHY_OVERFLOW);
        if (aborted) return;
      end

      // one line, columns
      for (int j = 0; j < sc_m; j++) begin
        int r;
        if (!log.col_fail[j] || log.col_bad(j, row_enabled)) continue;
        r = log.col_line[j];
        if (row_covered(r) || row_in_use(r)) continue;
        if (col_enabled[j]) begin
          why = try_alloc_row(r);
          if (why == WHY_EXHAUSTED) abort(WHY_BAD_IN_USE);
          else if (why == HB_REF_NO_SLOT) abort(WHY_EXHAUSTED);
          else if (why != WHY_NONE) abort(why);
        end else if (find_slot(KIND_WEAK_C, 1'b1, r) != HB_REF_NO_SLOT) begin
          if (rows_left() > 0) void'(try_alloc_row(r));
          else if (!new_slot(KIND_NONE_C, 0, j)) abort(WHY_OVERFLOW);
        end else if (!new_slot(KIND_WEAK_C, r, j)) abort(WHY_OVERFLOW);
        if (aborted) return;
      end
    endfunction

    // ------------------------------------------------------------ fault words
    // n is the failing-bit count saturated at Sc+1, cols the failing columns
    // in ascending order when n <= Sc.
    function void fault_word(int row, int n, int cols[$]);
      int uncovered;
      if (aborted || n == 0) return;
      words++;
      if (row_covered(row)) return;

      if (n > Sc) uncovered = n;
      else begin
        uncovered = 0;
        foreach (cols[k]) if (!col_covered(cols[k])) uncovered++;
      end

      if (uncovered > cols_left()) begin
        forced_row(row);
        return;
      end

      if (n <= Sc)
        foreach (cols[k]) begin
          if (aborted) return;
          single_fault(row, cols[k]);
        end
    endfunction

    function void single_fault(int r, int c);
      int i;
      int j;
      if (aborted) return;
      singles++;

      // rule 1, covered
      if (row_covered(r) || col_covered(c)) return;

      // rule 2, in use
      if (row_in_use(r) && col_in_use(c)) begin
        abort(WHY_IN_USE);
        return;
      end
      if (row_in_use(r)) begin
        forced_col(c);
        return;
      end
      if (col_in_use(c)) begin
        forced_row(r);
        return;
      end

      // rule 3, already stored
      for (int k = 0; k < slots; k++) begin
        if (slot_kind[k] == KIND_PIVOT && slot_row[k] == r && slot_col[k] == c) return;
        if (rspill_valid[k] && slot_row[k] == r && rspill_col[k] == c) return;
        if (cspill_valid[k] && cspill_row[k] == r && slot_col[k] == c) return;
      end

      i = row_pivot_slot(r);
      j = col_pivot_slot(c);

      // rule 4, row spill
      if (i != HB_REF_NO_SLOT && !rspill_valid[i]) begin
        rspill_valid[i] = 1'b1;
        rspill_col[i] = c;
        rspill_ptr_valid[i] = j != HB_REF_NO_SLOT;
        rspill_ptr[i] = rspill_ptr_valid[i] ? j : 0;
        return;
      end

      // rule 5, column spill
      if (j != HB_REF_NO_SLOT && !cspill_valid[j]) begin
        cspill_valid[j] = 1'b1;
        cspill_row[j] = r;
        cspill_ptr_valid[j] = i != HB_REF_NO_SLOT;
        cspill_ptr[j] = cspill_ptr_valid[j] ? i : 0;
        return;
      end

      // rules 6 and 7, spill collision
      if (i != HB_REF_NO_SLOT) begin
        early_row(r, c);
        return;
      end
      if (j != HB_REF_NO_SLOT) begin
        early_col(c, r);
        return;
      end

      // rule 8, new pivot
      j = lowest_empty();
      if (j == HB_REF_NO_SLOT) begin
        abort(WHY_OVERFLOW);
        return;
      end
      void'(new_slot(KIND_PIVOT, r, c));
      for (int k = 0; k < slots; k++) begin
        if (rspill_valid[k] && rspill_col[k] == c) begin
          rspill_ptr_valid[k] = 1'b1;
          rspill_ptr[k]       = j;
        end
        if (cspill_valid[k] && cspill_row[k] == r) begin
          cspill_ptr_valid[k] = 1'b1;
          cspill_ptr[k]       = j;
        end
      end
    endfunction

    // ------------------------------------------------------------- reporting
    function string slot_text(int k);
      string text;
      int    kind = slot_kind[k];
      int    row = slot_row[k];
      int    col = slot_col[k];
      case (kind)
        KIND_EMPTY:   text = "-";
        KIND_PIVOT:   text = $sformatf("P(%0d,%0d)", row, col);
        KIND_PIVOT_R: text = $sformatf("PR(%0d,%0d)", row, col);
        KIND_PIVOT_C: text = $sformatf("PC(%0d,%0d)", row, col);
        KIND_LINE_R:  text = $sformatf("LR(%0d)", row);
        KIND_LINE_C:  text = $sformatf("LC(%0d)", col);
        KIND_FUSED_R: text = $sformatf("FR(%0d)", row);
        KIND_FUSED_C: text = $sformatf("FC(%0d)", col);
        KIND_NONE_R:  text = $sformatf("NR(%0d)", row);
        KIND_NONE_C:  text = $sformatf("NC(%0d)", col);
        KIND_WEAK_R:  text = $sformatf("WR(%0d,%0d)", row, col);
        KIND_WEAK_C:  text = $sformatf("WC(%0d,%0d)", row, col);
        default:      text = $sformatf("?%0d(%0d,%0d)", kind, row, col);
      endcase
      if (rspill_valid[k]) begin
        text = {text, $sformatf(" rs=%0d", rspill_col[k])};
        if (rspill_ptr_valid[k]) text = {text, $sformatf("@%0d", rspill_ptr[k])};
      end
      if (cspill_valid[k]) begin
        text = {text, $sformatf(" cs=%0d", cspill_row[k])};
        if (cspill_ptr_valid[k]) text = {text, $sformatf("@%0d", cspill_ptr[k])};
      end
      return text;
    endfunction

    // Slots joined by " | ", then " ! REASON" after an abort
    function string to_string();
      string text = "";
      for (int k = 0; k < slots; k++) text = {text, k == 0 ? "" : " | ", slot_text(k)};
      if (aborted) text = {text, " ! ", reason_name(reason)};
      return text;
    endfunction

    // Empty when both states agree on every field that the kind gives meaning
    function string diff(hb_ref_collector other);
      string text = "";
      string mine = reason_name(reason);
      string theirs = reason_name(other.reason);
      if (other.aborted != aborted || (aborted && other.reason != reason))
        text = $sformatf("abort %0d/%s vs %0d/%s; ", aborted, mine, other.aborted, theirs);
      for (int k = 0; k < slots; k++) begin
        bit same = slot_kind[k] == other.slot_kind[k];
        if (same && kind_uses_row(slot_kind[k])) same = slot_row[k] == other.slot_row[k];
        if (same && kind_uses_col(slot_kind[k])) same = slot_col[k] == other.slot_col[k];
        same = same && rspill_valid[k] == other.rspill_valid[k];
        if (same && rspill_valid[k])
          same = rspill_col[k] == other.rspill_col[k] &&
              rspill_ptr_valid[k] == other.rspill_ptr_valid[k] &&
              (!rspill_ptr_valid[k] || rspill_ptr[k] == other.rspill_ptr[k]);
        same = same && cspill_valid[k] == other.cspill_valid[k];
        if (same && cspill_valid[k])
          same = cspill_row[k] == other.cspill_row[k] &&
              cspill_ptr_valid[k] == other.cspill_ptr_valid[k] &&
              (!cspill_ptr_valid[k] || cspill_ptr[k] == other.cspill_ptr[k]);
        if (!same)
          text = {text, $sformatf("slot %0d: %s vs %s; ", k, slot_text(k), other.slot_text(k))};
      end
      return text;
    endfunction
  endclass

  // ===========================================================================
  // Optimal repair by branch and bound
  // ===========================================================================
  // Cells given on a line that is already repaired were observed through the
  // repair, so they need the other line. Such a line is never taken again.
  class hb_ref_bnb;
    int cell_row[$];
    int cell_col[$];
    bit used_row[int];
    bit used_col[int];
    int rows_free;
    int cols_free;
    int node_limit = 2000000;

    bit repairable;
    bit complete;
    int best_count;
    int best_rows[$];
    int best_cols[$];
    int nodes;

    function void clear();
      cell_row.delete();
      cell_col.delete();
      used_row.delete();
      used_col.delete();
      rows_free = 0;
      cols_free = 0;
    endfunction

    function void add_cell(int r, int c);
      foreach (cell_row[k]) if (cell_row[k] == r && cell_col[k] == c) return;
      cell_row.push_back(r);
      cell_col.push_back(c);
    endfunction

    function void add_used_row(int r);
      used_row[r] = 1'b1;
    endfunction

    function void add_used_col(int c);
      used_col[c] = 1'b1;
    endfunction

    function string to_string();
      string text = $sformatf("%0d rows %0d cols, cells", rows_free, cols_free);
      foreach (cell_row[k]) text = {text, $sformatf(" (%0d,%0d)", cell_row[k], cell_col[k])};
      foreach (used_row[r]) text = {text, $sformatf(", row %0d in use", r)};
      foreach (used_col[c]) text = {text, $sformatf(", column %0d in use", c)};
      return text;
    endfunction

    function void set_spares(int rows, int cols);
      rows_free = rows;
      cols_free = cols;
    endfunction

    function bit find_repair();
      int depth;
      int max_depth = rows_free + cols_free;
      int pick_row                          [];
      int pick_col                          [];
      int option                            [];
      bit take_row                          [];
      int line                              [];
      bit chosen_row                        [int];
      bit chosen_col                        [int];
      int used_rows;
      int used_cols;

      pick_row   = new[max_depth + 1];
      pick_col   = new[max_depth + 1];
      option     = new[max_depth + 1];
      take_row   = new[max_depth + 1];
      line       = new[max_depth + 1];
      repairable = 1'b0;
      complete   = 1'b1;
      best_count = max_depth + 1;
      best_rows.delete();
      best_cols.delete();
      nodes     = 0;
      used_rows = 0;
      used_cols = 0;
      depth     = 0;
      option[0] = -1;

      while (depth >= 0) begin
        if (option[depth] < 0) begin
          int row_count[int];
          int col_count[int];
          int first;
          int bound;
          bit dead;
          bit seen_row [int];
          bit seen_col [int];

          row_count.delete();
          col_count.delete();
          seen_row.delete();
          seen_col.delete();
          nodes++;
          if (nodes > node_limit) begin
            complete = 1'b0;
            break;
          end

          // uncovered cells
          first = -1;
          dead  = 1'b0;
          bound = 0;
          foreach (cell_row[k]) begin
            int r = cell_row[k];
            int c = cell_col[k];
            if (chosen_row.exists(r) || chosen_col.exists(c)) continue;
            if (first < 0) first = k;
            if (row_count.exists(r)) row_count[r]++;
            else row_count[r] = 1;
            if (col_count.exists(c)) col_count[c]++;
            else col_count[c] = 1;
            if (!seen_row.exists(r) && !seen_col.exists(c)) begin
              seen_row[r] = 1'b1;
              seen_col[c] = 1'b1;
              bound++;
            end
          end

          if (first < 0) begin
            if (used_rows + used_cols < best_count) begin
              best_count = used_rows + used_cols;
              repairable = 1'b1;
              best_rows.delete();
              best_cols.delete();
              foreach (chosen_row[r]) best_rows.push_back(r);
              foreach (chosen_col[c]) best_cols.push_back(c);
            end
            dead = 1'b1;
          end else if (used_rows + used_cols + bound >= best_count ||
                       bound > rows_free - used_rows + cols_free - used_cols)
            dead = 1'b1;

          // Branch on a must-repair line when there is one, else on the
          // first uncovered cell. A cell with neither line open is dead.
          if (!dead) begin
            int branch;
            branch = first;
            foreach (cell_row[k]) begin
              int r = cell_row[k];
              int c = cell_col[k];
              if (chosen_row.exists(r) || chosen_col.exists(c)) continue;
              if (row_count[r] > cols_free - used_cols ||
                  col_count[c] > rows_free - used_rows) begin
                branch = k;
                break;
              end
            end
            pick_row[depth] = cell_row[branch];
            pick_col[depth] = cell_col[branch];
            option[depth]   = 0;
          end

          if (dead) begin
            depth--;
            if (depth >= 0) begin
              if (take_row[depth]) begin
                chosen_row.delete(line[depth]);
                used_rows--;
              end else begin
                chosen_col.delete(line[depth]);
                used_cols--;
              end
              option[depth]++;
            end
            continue;
          end
        end

        // next option of this node: 0 takes the row, 1 the column
        begin
          int r;
          int c;
          bit row_ok;
          bit col_ok;
          int row_load;
          int col_load;
          r        = pick_row[depth];
          c        = pick_col[depth];
          row_ok   = used_rows < rows_free && !used_row.exists(r);
          col_ok   = used_cols < cols_free && !used_col.exists(c);
          row_load = 0;
          col_load = 0;
          foreach (cell_row[k]) begin
            if (chosen_row.exists(cell_row[k]) || chosen_col.exists(cell_col[k])) continue;
            if (cell_row[k] == r) row_load++;
            if (cell_col[k] == c) col_load++;
          end
          // A line with more cells than the other kind has spares left must
          // be taken, and taking it first loses nothing.
          if (col_load > rows_free - used_rows) row_ok = 1'b0;
          else if (row_load > cols_free - used_cols) col_ok = 1'b0;
          if (option[depth] == 0 && !row_ok) option[depth] = 1;
          if (option[depth] == 1 && !col_ok) option[depth] = 2;
          if (option[depth] >= 2) begin
            depth--;
            if (depth >= 0) begin
              if (take_row[depth]) begin
                chosen_row.delete(line[depth]);
                used_rows--;
              end else begin
                chosen_col.delete(line[depth]);
                used_cols--;
              end
              option[depth]++;
            end
            continue;
          end
          take_row[depth] = option[depth] == 0;
          line[depth]     = take_row[depth] ? r : c;
          if (take_row[depth]) begin
            chosen_row[r] = 1'b1;
            used_rows++;
          end else begin
            chosen_col[c] = 1'b1;
            used_cols++;
          end
          depth++;
          option[depth] = -1;
        end
      end
      return repairable;
    endfunction
  endclass

  // ===========================================================================
  // Redundancy analyzer
  // ===========================================================================
  class hb_ref_analyzer;
    int Sr;
    int Sc;
    int slots;

    bit found;
    int assignment;
    int visited;
    int form_mismatches;  // assignments on which the closed form and the walk differ

    // lines the walk placed in EMPTY slots, and whether a row spill took it
    bit walk_taken[];
    bit walk_row[];
    int walk_addr[];
    bit walk_by_row_spill[];

    // spills of the last walk that met a shared line, by HB_REF_SHARE code
    int shared[HB_REF_SHARES];

    bit final_valid[];
    bit final_row[];
    int final_addr[];

    bit line_row[$];
    int line_addr[$];
    int line_slot[$];

    bit [15:0] unusable_row;
    bit [15:0] unusable_col;

    // Segment after the write
    bit row_en[];
    int row_addr[];
    bit col_en[];
    int col_addr[];

    function new(int spare_rows, int spare_cols);
      Sr          = spare_rows;
      Sc          = spare_cols;
      slots       = Sr + Sc;
      final_valid = new[slots];
      final_row   = new[slots];
      final_addr  = new[slots];
      walk_taken  = new[slots];
      walk_row    = new[slots];
      walk_addr   = new[slots];
      walk_by_row_spill = new[slots];
    endfunction

    function bit rejected(hb_ref_collector fc, int a);
      if ($countones(a) != Sr) return 1'b1;
      for (int k = 0; k < slots; k++) begin
        if (kind_fixes_row(fc.slot_kind[k]) && !a[k]) return 1'b1;
        if (kind_fixes_col(fc.slot_kind[k]) && a[k]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit rspill_covered(hb_ref_collector fc, int a, int k);
      return a[k] || (fc.rspill_ptr_valid[k] && !a[fc.rspill_ptr[k]]);
    endfunction

    function bit cspill_covered(hb_ref_collector fc, int a, int k);
      return !a[k] || (fc.cspill_ptr_valid[k] && a[fc.cspill_ptr[k]]);
    endfunction

    // ------------------------------------------------------------------ walk
    // Row spills of every slot, then column spills. A spill on a line the
    // walk already took is skipped. A row spill takes a free column at its
    // column, else a free row at its row, and a column spill the reverse.
    // Returns 0 when a spill finds neither.
    function bit walk(hb_ref_collector fc, int a);
      for (int k = 0; k < slots; k++) walk_taken[k] = 1'b0;
      foreach (shared[n]) shared[n] = 0;
      for (int pass = 0; pass < 2; pass++) begin
        for (int k = 0; k < slots; k++) begin
          int r;
          int c;
          int skip;
          int take;
          skip = -1;
          take = HB_REF_NO_SLOT;
          if (pass == 0) begin
            if (!fc.rspill_valid[k] || rspill_covered(fc, a, k)) continue;
            r = fc.slot_row[k];
            c = fc.rspill_col[k];
          end else begin
            if (!fc.cspill_valid[k] || cspill_covered(fc, a, k)) continue;
            r = fc.cspill_row[k];
            c = fc.slot_col[k];
          end
          for (int t = 0; t < slots; t++) begin
            if (walk_taken[t] && (walk_row[t] ? walk_addr[t] == r : walk_addr[t] == c)) skip = t;
          end
          if (skip >= 0) begin
            if (pass == 0) shared[HB_REF_SHARE_COLUMN]++;
            else if (!walk_by_row_spill[skip])
              shared[HB_REF_SHARE_ROW]++;
            else if (walk_row[skip]) shared[HB_REF_SHARE_CROSS_ROW]++;
            else shared[HB_REF_SHARE_CROSS_COLUMN]++;
            continue;
          end

          for (int attempt = 0; attempt < 2 && take == HB_REF_NO_SLOT; attempt++) begin
            bit as_row = (pass == 1) ^ (attempt == 1);
            for (int t = 0; t < slots; t++) begin
              if (fc.slot_kind[t] == KIND_EMPTY && !walk_taken[t] && a[t] == as_row) begin
                take = t;
                break;
              end
            end
            if (take != HB_REF_NO_SLOT) begin
              walk_taken[take]        = 1'b1;
              walk_row[take]          = as_row;
              walk_addr[take]         = as_row ? r : c;
              walk_by_row_spill[take] = pass == 0;
              if (attempt == 1 && shares_own_line(fc, a, pass == 0, k))
                shared[HB_REF_SHARE_EXHAUSTED]++;
            end
          end
          if (take == HB_REF_NO_SLOT) return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // Another uncovered spill of the same kind lies on the line that this
    // spill would take first.
    function bit shares_own_line(hb_ref_collector fc, int a, bit row_spill, int k);
      for (int m = 0; m < slots; m++) begin
        if (m == k) continue;
        if (row_spill && fc.rspill_valid[m] && !rspill_covered(fc, a, m) &&
            fc.rspill_col[m] == fc.rspill_col[k])
          return 1'b1;
        if (!row_spill && fc.cspill_valid[m] && !cspill_covered(fc, a, m) &&
            fc.cspill_row[m] == fc.cspill_row[k])
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // ----------------------------------------------------------- closed form
    // The row and column steps, evaluated the way the hardware does: spills
    // of one kind meet by address, and a row spill meets a column spill only
    // through a pointer.
    function bit closed_form(hb_ref_collector fc, int a);
      int free_rows = 0;
      int free_cols = 0;
      int row_group [];  // group of each uncovered row spill, -1 for none
      int col_group [];
      bit group_col [];  // row-spill group takes a column
      bit settled   [];
      int groups = 0;
      int rows_used = 0;
      int cols_used;
      int rows_left;

      row_group = new[slots];
      col_group = new[slots];
      group_col = new[slots];
      settled   = new[slots];
      for (int k = 0; k < slots; k++) begin
        if (fc.slot_kind[k] == KIND_EMPTY) begin
          if (a[k]) free_rows++;
          else free_cols++;
        end
      end

      // row step
      for (int k = 0; k < slots; k++) begin
        row_group[k] = -1;
        if (!fc.rspill_valid[k] || rspill_covered(fc, a, k)) continue;
        for (int m = 0; m < k && row_group[k] < 0; m++) begin
          if (row_group[m] >= 0 && fc.rspill_col[m] == fc.rspill_col[k])
            row_group[k] = row_group[m];
        end
        if (row_group[k] < 0) begin
          row_group[k]      = groups;
          group_col[groups] = groups < free_cols;
          groups++;
        end
        if (!group_col[row_group[k]]) rows_used++;
      end
      if (rows_used > free_rows) return 1'b0;
      cols_used = groups < free_cols ? groups : free_cols;

      // column step
      for (int j = 0; j < slots; j++) begin
        settled[j] = 1'b0;
        if (!fc.cspill_valid[j] || cspill_covered(fc, a, j)) continue;
        for (int i = 0; i < slots; i++) begin
          if (row_group[i] < 0) continue;
          if (group_col[row_group[i]] && fc.rspill_ptr_valid[i] && fc.rspill_ptr[i] == j)
            settled[j] = 1'b1;
          if (!group_col[row_group[i]] && fc.cspill_ptr_valid[j] && fc.cspill_ptr[j] == i)
            settled[j] = 1'b1;
        end
      end
      groups    = 0;
      rows_left = free_rows - rows_used;
      for (int j = 0; j < slots; j++) begin
        col_group[j] = -1;
        if (!fc.cspill_valid[j] || cspill_covered(fc, a, j) || settled[j]) continue;
        for (int m = 0; m < j && col_group[j] < 0; m++) begin
          if (col_group[m] >= 0 && fc.cspill_row[m] == fc.cspill_row[j])
            col_group[j] = col_group[m];
        end
        if (col_group[j] < 0) begin
          col_group[j] = groups;
          groups++;
        end
        if (col_group[j] >= rows_left) cols_used++;
      end
      return cols_used <= free_cols;
    endfunction

    function void run(hb_ref_collector fc);
      found           = 1'b0;
      assignment      = 0;
      visited         = 0;
      form_mismatches = 0;
      line_row.delete();
      line_addr.delete();
      line_slot.delete();
      unusable_row = '0;
      unusable_col = '0;
      for (int k = 0; k < slots; k++) final_valid[k] = 1'b0;

      // search
      for (int a = 0; a < (1 << slots); a++) begin
        bit by_walk;
        if ($countones(a) != Sr) continue;
        visited++;
        if (rejected(fc, a)) continue;
        by_walk = walk(fc, a);
        if (by_walk != closed_form(fc, a)) form_mismatches++;
        if (by_walk) begin
          found      = 1'b1;
          assignment = a;
          break;
        end
      end
      if (!found) return;

      // final lines
      for (int k = 0; k < slots; k++) begin
        bit as_row = assignment[k];
        case (fc.slot_kind[k])
          KIND_PIVOT, KIND_PIVOT_R, KIND_PIVOT_C, KIND_LINE_R, KIND_LINE_C: begin
            final_valid[k] = 1'b1;
            final_row[k]   = as_row;
            final_addr[k]  = as_row ? fc.slot_row[k] : fc.slot_col[k];
          end
          KIND_WEAK_R: begin
            if (as_row) unusable_row[fc.slot_row[k]] = 1'b1;
            else begin
              final_valid[k] = 1'b1;
              final_row[k]   = 1'b0;
              final_addr[k]  = fc.slot_col[k];
            end
          end
          KIND_WEAK_C: begin
            if (!as_row) unusable_col[fc.slot_col[k]] = 1'b1;
            else begin
              final_valid[k] = 1'b1;
              final_row[k]   = 1'b1;
              final_addr[k]  = fc.slot_row[k];
            end
          end
          KIND_EMPTY: begin
            if (walk_taken[k]) begin
              final_valid[k] = 1'b1;
              final_row[k]   = walk_row[k];
              final_addr[k]  = walk_addr[k];
            end
          end
          KIND_NONE_R: unusable_row[fc.slot_row[k]] = 1'b1;
          KIND_NONE_C: unusable_col[fc.slot_col[k]] = 1'b1;
          default: ;
        endcase
        if (final_valid[k]) begin
          line_row.push_back(final_row[k]);
          line_addr.push_back(final_addr[k]);
          line_slot.push_back(k);
        end
      end
    endfunction

    // Places the new lines into the free usable entries of the captured
    // segment. Returns 0 when an entry is missing.
    function bit write(int sr_m, int sc_m, bit row_en_in[], int row_addr_in[], bit col_en_in[],
                       int col_addr_in[]);
      int next_row = 0;
      int next_col = 0;
      bit ok = 1'b1;

      row_en   = new[sr_m];
      row_addr = new[sr_m];
      col_en   = new[sc_m];
      col_addr = new[sc_m];
      for (int i = 0; i < sr_m; i++) begin
        row_en[i]   = i < row_en_in.size() && row_en_in[i];
        row_addr[i] = i < row_addr_in.size() ? row_addr_in[i] : 0;
      end
      for (int j = 0; j < sc_m; j++) begin
        col_en[j]   = j < col_en_in.size() && col_en_in[j];
        col_addr[j] = j < col_addr_in.size() ? col_addr_in[j] : 0;
      end

      foreach (line_row[n]) begin
        if (line_row[n]) begin
          while (next_row < sr_m && (row_en[next_row] || unusable_row[next_row])) next_row++;
          if (next_row >= sr_m) ok = 1'b0;
          else begin
            row_en[next_row]   = 1'b1;
            row_addr[next_row] = line_addr[n];
          end
        end else begin
          while (next_col < sc_m && (col_en[next_col] || unusable_col[next_col])) next_col++;
          if (next_col >= sc_m) ok = 1'b0;
          else begin
            col_en[next_col]   = 1'b1;
            col_addr[next_col] = line_addr[n];
          end
        end
      end
      return ok;
    endfunction

    // Statistic only: the search again, with the walk replaced by an
    // exact cover of the uncovered spill cells by the free rows and columns.
    function bit found_by_lines(hb_ref_collector fc);
      for (int a = 0; a < (1 << slots); a++) begin
        hb_ref_bnb bnb;
        int        free_rows;
        int        free_cols;
        if (rejected(fc, a)) continue;
        free_rows = 0;
        free_cols = 0;
        bnb = new();
        for (int k = 0; k < slots; k++) begin
          if (fc.slot_kind[k] == KIND_EMPTY) begin
            if (a[k]) free_rows++;
            else free_cols++;
          end
          if (fc.rspill_valid[k] && !rspill_covered(fc, a, k))
            bnb.add_cell(fc.slot_row[k], fc.rspill_col[k]);
          if (fc.cspill_valid[k] && !cspill_covered(fc, a, k))
            bnb.add_cell(fc.cspill_row[k], fc.slot_col[k]);
        end
        bnb.set_spares(free_rows, free_cols);
        if (bnb.find_repair()) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // ===========================================================================
  // Session predictor of one memory
  // ===========================================================================
  class hb_ref_memory;
    hb_ref_cfg              cfg;
    int                     memory;
    int                     Sr;
    int                     Sc;
    int                     sr_m;
    int                     sc_m;

    hb_ref_spare_log        log;
    hb_ref_collector        fc;
    hb_ref_analyzer         ra;

    // Captured segment
    bit                     cap_row_en    [];
    int                     cap_row_addr  [];
    bit                     cap_col_en    [];
    int                     cap_col_addr  [];

    // Observed failing cells of the array phase, in issue order
    int                     seen_row      [$ ];
    int                     seen_col      [$ ];

    bit                     seeded;
    bit                     finished;
    string                  errors        [$ ];

    // Results after finish()
    int                     state;
    int                     reason;
    bit                     line_row      [$ ];
    int                     line_addr     [$ ];
    bit              [15:0] unusable_row;
    bit              [15:0] unusable_col;
    bit                     row_en        [];
    int                     row_addr      [];
    bit                     col_en        [];
    int                     col_addr      [];
    int                     failing_words;
    int                     rows_enabled;
    int                     cols_enabled;

    /* verilator lint_off VARHIDDEN */
    // The argument names are the interface the testbench was written against.
    function new(hb_ref_cfg cfg, int memory);
      this.cfg    = cfg;
      this.memory = memory;
      Sr          = cfg.Sr;
      Sc          = cfg.Sc;
      sr_m        = cfg.sr_m[memory];
      sc_m        = cfg.sc_m[memory];
      log         = new(Sr, Sc);
      fc          = new(Sr, Sc);
      ra          = new(Sr, Sc);
      begin
        bit no_en  [];
        int no_addr[];
        begin_memory(no_en, no_addr, no_en, no_addr);
      end
    endfunction

    function void begin_memory(bit row_en[], int row_addr[], bit col_en[], int col_addr[]);
      cap_row_en   = new[sr_m];
      cap_row_addr = new[sr_m];
      cap_col_en   = new[sc_m];
      cap_col_addr = new[sc_m];
      for (int i = 0; i < sr_m; i++) begin
        cap_row_en[i]   = i < row_en.size() && row_en[i];
        cap_row_addr[i] = i < row_addr.size() ? row_addr[i] : 0;
      end
      for (int j = 0; j < sc_m; j++) begin
        cap_col_en[j]   = j < col_en.size() && col_en[j];
        cap_col_addr[j] = j < col_addr.size() ? col_addr[j] : 0;
      end
      for (int i = sr_m; i < row_en.size(); i++) begin
        if (row_en[i]) errors.push_back($sformatf("row entry %0d enabled past Sr(m)", i));
      end
      for (int j = sc_m; j < col_en.size(); j++) begin
        if (col_en[j]) errors.push_back($sformatf("column entry %0d enabled past Sc(m)", j));
      end

      log.clear();
      fc.clear();
      seen_row.delete();
      seen_col.delete();
      seeded        = 1'b0;
      finished      = 1'b0;
      this.row_en   = cap_row_en;
      this.row_addr = cap_row_addr;
      this.col_en   = cap_col_en;
      this.col_addr = cap_col_addr;
      state         = RES_NOT_RUN;
      reason        = WHY_NONE;
      failing_words = 0;
      line_row.delete();
      line_addr.delete();
      unusable_row = '0;
      unusable_col = '0;
      count_enabled();
    endfunction
    /* verilator lint_on VARHIDDEN */

    function void count_enabled();
      rows_enabled = 0;
      cols_enabled = 0;
      foreach (row_en[i]) if (row_en[i]) rows_enabled++;
      foreach (col_en[j]) if (col_en[j]) cols_enabled++;
    endfunction

    function void spare_row_read(int spare_index, int mux, bit [127:0] failing);
      if (seeded) begin
        errors.push_back("spare-row read after the array phase began");
        return;
      end
      if (spare_index >= sr_m || mux >= cfg.cm[memory]) begin
        errors.push_back($sformatf("spare-row read %0d/%0d out of range", spare_index, mux));
        return;
      end
      for (int b = 0; b < cfg.width[memory]; b++) begin
        if (failing[b]) log.row_cell(spare_index, cfg.column_of(memory, mux, b));
      end
    endfunction

    // Bits past Sc(m) are not spare cells and are ignored.
    function void spare_col_read(int row, bit crossing, bit [127:0] failing);
      if (seeded) begin
        errors.push_back("spare-column read after the array phase began");
        return;
      end
      if (crossing ? row >= sr_m : row >= cfg.rows[memory]) begin
        errors.push_back($sformatf("spare-column read of row %0d out of range", row));
        return;
      end
      for (int j = 0; j < sc_m; j++) begin
        if (failing[j]) begin
          if (crossing) log.cross_cell(row, j);
          else log.col_cell(j, row);
        end
      end
    endfunction

    function void seed();
      if (seeded) return;
      seeded = 1'b1;
      fc.seed(sr_m, sc_m, cap_row_en, cap_row_addr, cap_col_en, cap_col_addr, log);
    endfunction

    function void array_read(int row, int mux, bit [127:0] failing);
      int cols  [$];
      int n = 0;
      failing_words++;
      seed();
      for (int b = 0; b < cfg.width[memory]; b++) begin
        if (failing[b]) begin
          int c = cfg.column_of(memory, mux, b);
          n++;
          cols.push_back(c);
          seen_row.push_back(row);
          seen_col.push_back(c);
        end
      end
      if (n > Sc) begin
        n = Sc + 1;
        cols.delete();
      end
      fc.fault_word(row, n, cols);
    endfunction

    function void finish();
      if (finished) return;
      finished = 1'b1;
      seed();
      if (fc.aborted) begin
        state  = RES_UNREPAIRABLE;
        reason = fc.reason;
        return;
      end
      ra.run(fc);
      if (ra.form_mismatches > 0)
        errors.push_back($sformatf("closed form and walk differ on %0d assignments",
                                   ra.form_mismatches));
      if (!ra.found) begin
        state  = RES_UNREPAIRABLE;
        reason = WHY_NO_SOLUTION;
        return;
      end
      if (!ra.write(sr_m, sc_m, cap_row_en, cap_row_addr, cap_col_en, cap_col_addr))
        errors.push_back("new lines exceed the free usable entries");
      line_row     = ra.line_row;
      line_addr    = ra.line_addr;
      unusable_row = ra.unusable_row;
      unusable_col = ra.unusable_col;
      row_en       = ra.row_en;
      row_addr     = ra.row_addr;
      col_en       = ra.col_en;
      col_addr     = ra.col_addr;
      count_enabled();
      state  = line_row.size() > 0 ? RES_REPAIRED : RES_PASS;
      reason = WHY_NONE;
    endfunction

    // Test-only mode counts failing words and nothing else.
    function void finish_test_only();
      finished = 1'b1;
      state    = failing_words > 0 ? RES_FAILED : RES_PASS;
      reason   = WHY_NONE;
    endfunction

    function string result_text();
      string text = $sformatf("%s", state_name(state));
      if (state == RES_UNREPAIRABLE) text = {text, "/", reason_name(reason)};
      foreach (line_row[n]) begin
        text = {text, $sformatf(" %s%0d", line_row[n] ? "r" : "c", line_addr[n])};
      end
      return text;
    endfunction

    function string segment_text();
      string text = "rows";
      foreach (row_en[i]) text = {text, row_en[i] ? $sformatf(" %0d", row_addr[i]) : " -"};
      text = {text, " cols"};
      foreach (col_en[j]) text = {text, col_en[j] ? $sformatf(" %0d", col_addr[j]) : " -"};
      return text;
    endfunction
  endclass

  // ===========================================================================
  // Soundness checks
  // ===========================================================================
  class hb_ref_check;
    int    checks;
    string errors[$];

    function void check(bit ok, string what);
      checks++;
      if (!ok) errors.push_back(what);
    endfunction

    function int failures();
      return errors.size();
    endfunction

    // Every rule below holds whatever the fault pattern.
    function void check_memory(hb_ref_memory mem);
      string tag = $sformatf("memory %0d: ", mem.memory);
      bit    repaired = mem.state == RES_REPAIRED || mem.state == RES_PASS;
      int    added = 0;

      check(mem.errors.size() == 0, {
            tag, "model error: ", mem.errors.size() > 0 ? mem.errors[0] : ""});
      check(mem.state == RES_PASS || mem.state == RES_REPAIRED || mem.state == RES_UNREPAIRABLE, {
            tag, "state ", state_name(mem.state)});
      check((mem.state == RES_UNREPAIRABLE) == (mem.reason != WHY_NONE), {
            tag, "reason ", reason_name(mem.reason), " with ", state_name(mem.state)});

      // segment shape
      check(
          mem.row_en.size() == mem.sr_m && mem.row_addr.size() == mem.sr_m &&
                 mem.col_en.size() == mem.sc_m && mem.col_addr.size() == mem.sc_m,
          {tag, "segment size"});
      if (mem.row_en.size() != mem.sr_m || mem.col_en.size() != mem.sc_m) return;

      // captured entries kept, new ones only where free and usable
      for (int i = 0; i < mem.sr_m; i++) begin
        if (mem.cap_row_en[i])
          check(mem.row_en[i] && mem.row_addr[i] == mem.cap_row_addr[i], {
                tag, $sformatf("row entry %0d changed", i)});
        else if (mem.row_en[i]) begin
          added++;
          check(!mem.unusable_row[i], {tag, $sformatf("unusable row entry %0d used", i)});
          check(mem.row_addr[i] < mem.cfg.rows[mem.memory], {
                tag, $sformatf("row entry %0d address %0d", i, mem.row_addr[i])});
        end
      end
      for (int j = 0; j < mem.sc_m; j++) begin
        if (mem.cap_col_en[j])
          check(mem.col_en[j] && mem.col_addr[j] == mem.cap_col_addr[j], {
                tag, $sformatf("column entry %0d changed", j)});
        else if (mem.col_en[j]) begin
          added++;
          check(!mem.unusable_col[j], {tag, $sformatf("unusable column entry %0d used", j)});
          check(mem.col_addr[j] < mem.cfg.columns(mem.memory), {
                tag, $sformatf("column entry %0d address %0d", j, mem.col_addr[j])});
        end
      end
      if (mem.state == RES_REPAIRED)
        check(added > 0 && added == mem.line_row.size(), {tag, "REPAIRED without a matching write"
              });
      else check(added == 0, {tag, "segment changed without REPAIRED"});

      // no line twice
      for (int i = 0; i < mem.sr_m; i++) begin
        for (int k = i + 1; k < mem.sr_m; k++) begin
          check(!(mem.row_en[i] && mem.row_en[k] && mem.row_addr[i] == mem.row_addr[k]), {
                tag, $sformatf("row %0d enabled twice", mem.row_addr[i])});
        end
      end
      for (int j = 0; j < mem.sc_m; j++) begin
        for (int k = j + 1; k < mem.sc_m; k++) begin
          check(!(mem.col_en[j] && mem.col_en[k] && mem.col_addr[j] == mem.col_addr[k]), {
                tag, $sformatf("column %0d enabled twice", mem.col_addr[j])});
        end
      end

      if (repaired) begin
        check_cells(mem, tag);
        check_spares(mem, tag);
      end
    endfunction

    function bit has_row(bit en[], int addr[], int r);
      foreach (en[i]) if (en[i] && addr[i] == r) return 1'b1;
      return 1'b0;
    endfunction

    // A cell seen on a line that was repaired at capture lies in that
    // line's spare, so only the other line can cover it.
    function void check_cells(hb_ref_memory mem, string tag);
      foreach (mem.seen_row[n]) begin
        int r = mem.seen_row[n];
        int c = mem.seen_col[n];
        bit old_row = has_row(mem.cap_row_en, mem.cap_row_addr, r);
        bit old_col = has_row(mem.cap_col_en, mem.cap_col_addr, c);
        bit new_row = !old_row && has_row(mem.row_en, mem.row_addr, r);
        bit new_col = !old_col && has_row(mem.col_en, mem.col_addr, c);
        check(new_row || new_col, {tag, $sformatf("cell (%0d,%0d) not covered", r, c)});
      end
    endfunction

    function void check_spares(hb_ref_memory mem, string tag);
      for (int i = 0; i < mem.sr_m; i++) begin
        if (!mem.row_en[i]) continue;
        check(!mem.log.row_multi[i], {tag, $sformatf("spare row %0d used but bad", i)});
        if (mem.log.row_fail[i])
          check(has_row(mem.col_en, mem.col_addr, mem.log.row_line[i]), {
                tag,
                $sformatf("spare row %0d failing cell in column %0d used", i, mem.log.row_line[i])
                });
        for (int j = 0; j < mem.sc_m; j++) begin
          check(!(mem.col_en[j] && mem.log.get_cross(i, j)), {
                tag, $sformatf("crossing cell (%0d,%0d) used", i, j)});
        end
      end
      for (int j = 0; j < mem.sc_m; j++) begin
        if (!mem.col_en[j]) continue;
        check(!mem.log.col_multi[j], {tag, $sformatf("spare column %0d used but bad", j)});
        if (mem.log.col_fail[j])
          check(has_row(mem.row_en, mem.row_addr, mem.log.col_line[j]), {
                tag,
                $sformatf("spare column %0d failing cell in row %0d used", j, mem.log.col_line[j])
                });
      end
    endfunction

    // The solver sees the observed cells, the lines in use and the spares
    // that are free. It is exact only when no spare failed.
    function hb_ref_bnb solver_for(hb_ref_memory mem);
      hb_ref_bnb bnb = new();
      int        rows = 0;
      int        cols = 0;
      foreach (mem.seen_row[n]) bnb.add_cell(mem.seen_row[n], mem.seen_col[n]);
      for (int i = 0; i < mem.sr_m; i++) begin
        if (mem.cap_row_en[i]) bnb.add_used_row(mem.cap_row_addr[i]);
        else if (!mem.log.row_fail[i]) rows++;
      end
      for (int j = 0; j < mem.sc_m; j++) begin
        if (mem.cap_col_en[j]) bnb.add_used_col(mem.cap_col_addr[j]);
        else if (!mem.log.col_fail[j]) cols++;
      end
      bnb.set_spares(rows, cols);
      return bnb;
    endfunction

    // Unrepairable by the solver must never come back repaired. The solver
    // is exact only when no spare failed its own test, so the check is made
    // only then.
    function void check_against(hb_ref_memory mem, hb_ref_bnb bnb);
      for (int i = 0; i < mem.sr_m; i++) if (mem.log.row_fail[i]) return;
      for (int j = 0; j < mem.sc_m; j++) if (mem.log.col_fail[j]) return;
      void'(bnb.find_repair());
      check(bnb.complete, $sformatf("memory %0d: solver finished within its node limit",
                                    mem.memory));
      if (bnb.complete && !bnb.repairable)
        check(mem.state == RES_UNREPAIRABLE, $sformatf(
              "memory %0d: %s but the solver finds no repair", mem.memory, state_name(mem.state)));
    endfunction
  endclass

  // ===========================================================================
  // Directed shared-line patterns
  // ===========================================================================
  // Failing cells for Sr = Sc = S (3 or 5) in the order in which a
  // column-fast read meets them: rows ascending, and within a row the column
  // index ascending. A bench maps the index 0 to 15 onto physical columns
  // that keep this order. Every pattern is repairable, and the walk of the
  // taken assignment meets a shared line of the pattern's kind.
  class hb_ref_shared_case;
    int    kind;
    int    S;
    int    cell_row[$];
    int    cell_col[$];

    localparam int WIDE_FIRST = 8;  // columns of a full row, S+1 of them

    function void add(int row, int column);
      cell_row.push_back(row);
      cell_col.push_back(column);
    endfunction

    // more failing bits in one word than there are spare columns
    function void full_row(int row);
      for (int b = 0; b <= S; b++) add(row, WIDE_FIRST + b);
    endfunction

    // pivot, column spill, then an early allocation of the column
    function void early_column(int row, int column);
      for (int k = 0; k < 3; k++) add(row + k, column);
    endfunction

    // Physical column of index 0 to 15 in memory m. Indices below 8 fall in
    // ascending read order, and 8 to 15 in one word read after them. An
    // interleaved memory needs CM(m) = 8 or more, and a plain one W(m) = 8
    // and CM(m) >= 2.
    static function int column(hb_ref_cfg cfg, int m, int index);
      if (cfg.interleave[m]) return index < 8 ? cfg.column_of(m, index, 0) :
          cfg.column_of(m, 7, index - 7);
      return cfg.column_of(m, index / 8, index % 8);
    endfunction

    static function hb_ref_shared_case make(int kind, int S);
      hb_ref_shared_case p = new();
      p.kind = kind;
      p.S    = S;
      case (kind)
        // Rows exhausted, two pivots with row spills on column 7 and one
        // free column.
        HB_REF_SHARE_COLUMN: begin
          for (int r = 0; r < S; r++) p.full_row(r);
          p.add(S, 0);
          p.add(S, 7);
          p.add(S + 1, 1);
          p.add(S + 1, 7);
          for (int k = 0; k < S - 3; k++) p.add(S + 2 + k, 2 + k);
        end
        // Two pivots with column spills on row S, one in each word of the
        // row, then S-1 early columns. The free slots give one free row
        // and one free column.
        HB_REF_SHARE_ROW: begin
          p.add(0, 0);
          p.add(1, 8);
          for (int k = 1; k < S - 2; k++) p.add(1 + k, k);
          p.add(S, 0);
          p.add(S, 8);
          for (int k = 0; k < S - 1; k++) p.early_column(S + 1 + 3 * k, 9 + k);
        end
        // The row spill of pivot (S,0) lies on the column of pivot (S-1,1),
        // which also holds a column spill. With S-1 full rows and S-2 early
        // columns, one free column covers both.
        HB_REF_SHARE_CROSS_COLUMN: begin
          for (int r = 0; r < S - 1; r++) p.full_row(r);
          p.add(S - 1, 1);
          p.add(S, 0);
          p.add(S, 1);
          p.add(S + 1, 1);
          for (int k = 0; k < S - 2; k++) p.early_column(S + 2 + 3 * k, 2 + k);
        end
        // Pivots (0,3), (2,2) and (3,0), the last made a column early. The
        // column spill of (2,2) lies on row 3 and points to slot 2. The row
        // spill of (0,3) takes the free column, so the row spill of (3,0)
        // takes row 3, on which the column spill lies.
        HB_REF_SHARE_CROSS_ROW: begin
          p.add(0, 3);
          p.add(0, 4);
          p.add(1, 3);
          p.add(2, 2);
          p.add(2, 4);
          p.add(3, 0);
          p.add(3, 1);
          p.add(3, 2);
          p.add(4, 0);
          p.add(5, 0);
          p.add(6, 5);
          for (int k = 0; k < S - 3; k++) p.full_row(7 + k);
          for (int k = 0; k < S - 3; k++) p.early_column(7 + S - 3 + 3 * k, 6 + k);
        end
        // S-2 full rows and two pivots with column spills on row S. No free
        // row is left, so each spill takes a column of its own.
        HB_REF_SHARE_EXHAUSTED: begin
          for (int r = 0; r < S - 2; r++) p.full_row(r);
          p.add(S - 2, 0);
          p.add(S - 1, 1);
          p.add(S, 0);
          p.add(S, 1);
        end
        default: ;
      endcase
      return p;
    endfunction
  endclass

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHEXPAND */

endpackage

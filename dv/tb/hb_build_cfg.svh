// =============================================================================
// hb_build_cfg.svh : build parameters and default memory groups
// =============================================================================

// ------------------------------------------------------------ geometry fields
localparam int GEOM_ROWS       = 0;
localparam int GEOM_MUX_LOG2   = 1;
localparam int GEOM_WIDTH      = 2;
localparam int GEOM_INTERLEAVE = 3;
localparam int GEOM_SPARE_ROWS = 4;
localparam int GEOM_SPARE_COLS = 5;

// Default group of the large (is_large = 1) or small build, field by field.
function automatic int hb_geometry(bit is_large, int field, int memory);
  int rows, mux_log2, width, interleave, spare_rows, spare_cols;
  if (is_large) begin
    case (memory)
      0: begin rows = 1024; mux_log2 = 4; width = 64;  interleave = 1; spare_rows = 5; spare_cols = 5; end
      1: begin rows = 512;  mux_log2 = 3; width = 72;  interleave = 0; spare_rows = 5; spare_cols = 5; end
      2: begin rows = 256;  mux_log2 = 2; width = 128; interleave = 1; spare_rows = 4; spare_cols = 3; end
      3: begin rows = 1024; mux_log2 = 1; width = 32;  interleave = 0; spare_rows = 0; spare_cols = 5; end
      default: begin
        rows       = 64 * (memory % 4 + 1);
        mux_log2   = memory % 4 + 1;
        width      = 8 * (memory % 3 + 1);
        interleave = memory % 2;
        spare_rows = 5 - memory % 2;
        spare_cols = 5 - memory % 3;
      end
    endcase
  end else begin
    case (memory)
      0:       begin rows = 512; mux_log2 = 3; width = 64; interleave = 1; spare_rows = 3; spare_cols = 3; end
      1:       begin rows = 256; mux_log2 = 2; width = 40; interleave = 0; spare_rows = 2; spare_cols = 3; end
      2:       begin rows = 128; mux_log2 = 1; width = 16; interleave = 1; spare_rows = 3; spare_cols = 1; end
      default: begin rows = 64;  mux_log2 = 4; width = 8;  interleave = 0; spare_rows = 0; spare_cols = 3; end
    endcase
  end
  case (field)
    GEOM_ROWS:       return rows;
    GEOM_MUX_LOG2:   return mux_log2;
    GEOM_WIDTH:      return width;
    GEOM_INTERLEAVE: return interleave;
    GEOM_SPARE_ROWS: return spare_rows;
    default:         return spare_cols;
  endcase
endfunction

class hb_build_cfg;
  string name;
  bit    is_large;
  bit    fuse_wait;
  int    spare_rows;
  int    spare_cols;
  int    memories;
  int    row_bits;
  int    col_bits;
  int    word_bits;
  int    fuse_bits;
  int    fuse_blocks;
  int    mem_bits;
  int    rows      [16];
  int    cm        [16];
  int    width     [16];
  int    interleave[16];
  int    sr_m      [16];
  int    sc_m      [16];

  // The net build is the small one with the fuse wait brought out.
  function new(bit is_large, bit fuse_wait = 1'b0);
    this.is_large  = is_large;
    this.fuse_wait = fuse_wait;
    name       = fuse_wait ? "net" : is_large ? "large" : "small";
    spare_rows = is_large ? 5 : 3;
    spare_cols = is_large ? 5 : 3;
    memories   = is_large ? 16 : 4;
    row_bits   = is_large ? 10 : 9;
    col_bits   = is_large ? 10 : 9;
    word_bits  = is_large ? 128 : 64;
    fuse_bits  = is_large ? 4096 : 1024;
    fuse_blocks = 4;
    mem_bits   = $clog2(memories);
    for (int m = 0; m < memories; m++) begin
      rows[m]       = hb_geometry(is_large, GEOM_ROWS, m);
      cm[m]         = 1 << hb_geometry(is_large, GEOM_MUX_LOG2, m);
      width[m]      = hb_geometry(is_large, GEOM_WIDTH, m);
      interleave[m] = hb_geometry(is_large, GEOM_INTERLEAVE, m);
      sr_m[m]       = hb_geometry(is_large, GEOM_SPARE_ROWS, m);
      sc_m[m]       = hb_geometry(is_large, GEOM_SPARE_COLS, m);
    end
  endfunction

  function int segment_bits(int m);
    return sr_m[m] * (1 + row_bits) + sc_m[m] * (1 + col_bits);
  endfunction

  function int chain_bits();
    int total = 0;
    for (int m = 0; m < memories; m++) total += segment_bits(m);
    return total;
  endfunction

  function int entries(int m);
    return sr_m[m] + sc_m[m];
  endfunction
endclass

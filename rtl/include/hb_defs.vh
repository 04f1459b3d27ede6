// =============================================================================
// hb_defs.vh : shared codes and field layouts
// =============================================================================
// Included inside module bodies. Holds no parameters that depend on the build.

// ---------------------------------------------------------------- fixed widths
localparam integer HB_MUX_BITS      = 4;   // word-address mux field (CM <= 16)
localparam integer HB_KIND_BITS     = 4;
localparam integer HB_ENTRY_BITS    = 3;   // spare entry index (<= 5 per kind)
localparam integer HB_MCODE_WORDS   = 16;
localparam integer HB_MCODE_BITS    = 16;  // one march element
localparam integer HB_FUSE_WORD     = 32;
localparam integer HB_HDR_FIELD     = 12;  // header offset and length fields
localparam integer HB_READ_RELOAD   = 16;  // fuse read cycles used by the reload

// ------------------------------------------------------------------ slot kinds
localparam [3:0] KIND_EMPTY   = 4'd0;
localparam [3:0] KIND_PIVOT   = 4'd1;
localparam [3:0] KIND_PIVOT_R = 4'd2;
localparam [3:0] KIND_PIVOT_C = 4'd3;
localparam [3:0] KIND_LINE_R  = 4'd4;
localparam [3:0] KIND_LINE_C  = 4'd5;
localparam [3:0] KIND_FUSED_R = 4'd6;
localparam [3:0] KIND_FUSED_C = 4'd7;
localparam [3:0] KIND_NONE_R  = 4'd8;
localparam [3:0] KIND_NONE_C  = 4'd9;
localparam [3:0] KIND_WEAK_R  = 4'd10;
localparam [3:0] KIND_WEAK_C  = 4'd11;

// ----------------------------------------------------------------- op phases
localparam [1:0] PHASE_SPARE_ROW = 2'd0;
localparam [1:0] PHASE_SPARE_COL = 2'd1;
localparam [1:0] PHASE_ARRAY     = 2'd2;

// --------------------------------------------------------------- backgrounds
localparam [1:0] BG_SOLID   = 2'd0;
localparam [1:0] BG_CHECKER = 2'd1;
localparam [1:0] BG_ROW     = 2'd2;
localparam [1:0] BG_COLUMN  = 2'd3;

// ---------------------------------------------------------- march element word
// [0] direction (1 = descending), [3:1] operation count (0 ends the program),
// [4+2k] operation k writes, [5+2k] operation k uses inverted data.
localparam integer MC_DOWN      = 0;
localparam integer MC_COUNT_LSB = 1;
localparam integer MC_OPS_LSB   = 4;

// ------------------------------------------------------------ result states
localparam [2:0] RES_NOT_RUN      = 3'd0;
localparam [2:0] RES_PASS         = 3'd1;
localparam [2:0] RES_REPAIRED     = 3'd2;
localparam [2:0] RES_UNREPAIRABLE = 3'd3;
localparam [2:0] RES_ABORTED      = 3'd4;
localparam [2:0] RES_FAILED       = 3'd5;

// ------------------------------------------------------- unrepairable reasons
localparam [2:0] WHY_NONE        = 3'd0;
localparam [2:0] WHY_OVERFLOW    = 3'd1;  // pivot store full
localparam [2:0] WHY_EXHAUSTED   = 3'd2;  // forced allocation without a spare
localparam [2:0] WHY_IN_USE      = 3'd3;  // allocation of an in-use line
localparam [2:0] WHY_BAD_IN_USE  = 3'd4;  // a spare in use failed its test
localparam [2:0] WHY_NO_SOLUTION = 3'd5;  // every assignment rejected

// -------------------------------------------------------------- ring modes
localparam [1:0] RING_READ  = 2'd0;  // chain unchanged
localparam [1:0] RING_LOAD  = 2'd1;  // chain bit replaced by the fuse bit
localparam [1:0] RING_MERGE = 2'd2;  // chain bit ORed with the fuse bit

// ---------------------------------------------------------- repair commands
localparam CMD_CAPTURE = 1'b0;
localparam CMD_WRITE   = 1'b1;

// ------------------------------------------------------- fuse program status
localparam [2:0] FST_IDLE      = 3'd0;
localparam [2:0] FST_COMMITTED = 3'd1;
localparam [2:0] FST_NOTHING   = 3'd2;  // no entry waited for a fuse
localparam [2:0] FST_VERIFY    = 3'd3;  // read-back mismatch, left uncommitted
localparam [2:0] FST_FULL      = 3'd4;  // no header or data space left
localparam [2:0] FST_ABORTED   = 3'd5;

// ------------------------------------------------------------ fuse header word
localparam integer HDR_OFFSET_LSB = 0;
localparam integer HDR_LENGTH_LSB = 12;
localparam integer HDR_BERGER_LSB = 24;  // count of zeros in bits [23:0]
localparam integer HDR_COMMIT     = 31;

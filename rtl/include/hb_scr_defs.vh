// =============================================================================
// hb_scr_defs.vh : scrub engine codes and field layouts
// =============================================================================
// Included inside module bodies. Holds no parameters that depend on the build.

// ---------------------------------------------------------------- fixed sizes
localparam integer SCR_MUX_BITS    = 4;   // word-address mux field (CM <= 16)
localparam integer SCR_TAG_BITS    = 3;
localparam integer SCR_BIT_BITS    = 7;   // bit index within a word
localparam integer SCR_FIX_SLOTS   = 2;
localparam integer SCR_HISTORY     = 8;   // hard cells kept
localparam integer SCR_COUNT_BITS  = 16;  // saturating event counters
localparam integer SCR_LINE_FIELD  = 10;  // row and column fields of a log entry

// ----------------------------------------------------------------- access tags
localparam [2:0] TAG_WALK   = 3'd0;
localparam [2:0] TAG_EVENT  = 3'd1;
localparam [2:0] TAG_WBACK  = 3'd2;
localparam [2:0] TAG_REREAD = 3'd3;
localparam [2:0] TAG_MIG    = 3'd4;

// ---------------------------------------------------------------- ecc classes
localparam [1:0] CLS_CLEAN     = 2'd0;
localparam [1:0] CLS_CORRECTED = 2'd1;
localparam [1:0] CLS_UNCORR    = 2'd2;

// ------------------------------------------------------------------ log entry
localparam integer LOG_TYPE_LSB   = 28;
localparam integer LOG_MEMORY_LSB = 24;
localparam integer LOG_ROW_LSB    = 14;
localparam integer LOG_COLUMN_LSB = 4;
localparam integer LOG_DETAIL_LSB = 0;

localparam [3:0] LOG_SOFT       = 4'd0;
localparam [3:0] LOG_HARD       = 4'd1;
localparam [3:0] LOG_UNCORR     = 4'd2;
localparam [3:0] LOG_REPAIR     = 4'd3;
localparam [3:0] LOG_NO_SPARE   = 4'd4;
localparam [3:0] LOG_SPARE_BAD  = 4'd5;
localparam [3:0] LOG_REFUSED    = 4'd6;
localparam [3:0] LOG_ABORT      = 4'd7;
localparam [3:0] LOG_CHECK_FAIL = 4'd8;

// refusal and abort reasons, DETAIL[2:0]
localparam [2:0] WHY_ENTRY_EXISTS = 3'd1;
localparam [2:0] WHY_REPAIR_OFF   = 3'd2;
localparam [2:0] WHY_OUT_OF_RANGE = 3'd3;
localparam [2:0] WHY_COPY_UNCORR  = 3'd1;
localparam [2:0] WHY_GRANT_LOST   = 3'd3;

// ------------------------------------------------------------- repair results
localparam [3:0] RESULT_NONE     = 4'd0;
localparam [3:0] RESULT_REPAIRED = 4'd1;
localparam [3:0] RESULT_NO_SPARE = 4'd2;
localparam [3:0] RESULT_REFUSED  = 4'd3;
localparam [3:0] RESULT_ABORTED  = 4'd4;

// -------------------------------------------------------------- repair phases
localparam [3:0] PHASE_IDLE    = 4'd0;
localparam [3:0] PHASE_REQUEST = 4'd1;
localparam [3:0] PHASE_CAPTURE = 4'd2;
localparam [3:0] PHASE_DECIDE  = 4'd3;
localparam [3:0] PHASE_TEST    = 4'd4;
localparam [3:0] PHASE_COPY    = 4'd5;
localparam [3:0] PHASE_WINDOW  = 4'd6;
localparam [3:0] PHASE_CHECK   = 4'd7;
localparam [3:0] PHASE_RESTORE = 4'd8;
localparam [3:0] PHASE_INIT    = 4'd9;

// ------------------------------------------------------------------ registers
localparam [11:0] SCR_REG_ID            = 12'h000;
localparam [11:0] SCR_REG_CTRL          = 12'h004;
localparam [11:0] SCR_REG_STATUS        = 12'h008;
localparam [11:0] SCR_REG_RATE          = 12'h00C;
localparam [11:0] SCR_REG_STEAL         = 12'h010;
localparam [11:0] SCR_REG_MEM_ENABLE    = 12'h014;
localparam [11:0] SCR_REG_IRQ_STATUS    = 12'h018;
localparam [11:0] SCR_REG_IRQ_ENABLE    = 12'h01C;
localparam [11:0] SCR_REG_LOG_DATA      = 12'h020;
localparam [11:0] SCR_REG_LOG_COUNT     = 12'h024;
localparam [11:0] SCR_REG_REPAIR_REQ    = 12'h028;
localparam [11:0] SCR_REG_REPAIR_RESULT = 12'h02C;
localparam [11:0] SCR_REG_SOFT_COUNT    = 12'h030;
localparam [11:0] SCR_REG_HARD_COUNT    = 12'h034;
localparam [11:0] SCR_REG_UNCORR_COUNT  = 12'h038;
localparam [11:0] SCR_REG_REPAIR_COUNT  = 12'h03C;
localparam [11:0] SCR_REG_CANCEL_COUNT  = 12'h040;
localparam [11:0] SCR_REG_FIX_DROPS     = 12'h044;
localparam [11:0] SCR_REG_EVENT_DROPS   = 12'h048;
localparam [11:0] SCR_REG_LOG_DROPS     = 12'h04C;
localparam [11:0] SCR_REG_PASS_COUNT    = 12'h050;
localparam [11:0] SCR_REG_WALK_POSITION = 12'h054;
localparam [11:0] SCR_REG_BAD_SPARES    = 12'h080;  // plus 4 per memory

localparam [31:0] SCR_ID_VALUE = 32'h4842_5331;
localparam [15:0] SCR_STEAL_RESET = 16'd64;

// CTRL bits
localparam integer CTRL_SCRUB_EN   = 0;
localparam integer CTRL_REPAIR_EN  = 1;
localparam integer CTRL_INIT_CHAIN = 2;
localparam integer CTRL_CLEAR      = 3;

// IRQ_STATUS bits
localparam integer IRQ_UNCORR      = 0;
localparam integer IRQ_HARD        = 1;
localparam integer IRQ_REPAIRED    = 2;
localparam integer IRQ_REPAIR_FAIL = 3;
localparam integer IRQ_DROP        = 4;
localparam integer IRQ_PASS        = 5;
localparam integer IRQ_INIT_DONE   = 6;
localparam integer IRQ_SPARE_BAD   = 7;
localparam integer IRQ_BITS        = 8;

// =============================================================================
// hb_tan_defs.vh : access network packet and register codes
// =============================================================================
// Included inside module bodies of the access network.

// ---------------------------------------------------------------- sizes
localparam integer TAN_FLIT_BITS   = 8;
localparam integer TAN_PKT_FLITS   = 8;
localparam integer TAN_PKT_BITS    = TAN_FLIT_BITS * TAN_PKT_FLITS;
localparam integer TAN_REQ_BITS    = 4 * TAN_FLIT_BITS;  // FUSE_REQ buffer
localparam integer TAN_RSP_BITS    = 6 * TAN_FLIT_BITS;  // REG_RSP buffer
localparam integer TAN_INDEX_BITS  = 3;
localparam integer TAN_ID_BITS     = 8;
localparam integer TAN_FADDR_BITS  = 16;
localparam integer TAN_CLASSES     = 2;

// ---------------------------------------------------------------- identifiers
localparam [7:0] TAN_ID_BROADCAST = 8'd254;
localparam [7:0] TAN_ID_ROOT      = 8'd255;

// ---------------------------------------------------------------- packet types
// Bit 1 set marks an up packet, and bit 0 is then its credit class.
localparam [1:0] TAN_REG_REQ  = 2'd0;
localparam [1:0] TAN_FUSE_RSP = 2'd1;
localparam [1:0] TAN_FUSE_REQ = 2'd2;
localparam [1:0] TAN_REG_RSP  = 2'd3;

localparam integer TAN_CLASS_REQ = 0;
localparam integer TAN_CLASS_RSP = 1;

// ---------------------------------------------------------------- packet fields
// Flit k of a packet sits at bits 8k+7:8k, and flit 0 is sent first.
localparam integer TAN_PKT_ID_LSB     = 0;   // 8 bits
localparam integer TAN_PKT_TYPE_LSB   = 8;   // 2 bits
localparam integer TAN_PKT_FLAG       = 10;  // write, refused, program or error
localparam integer TAN_PKT_OFFSET_LSB = 16;  // 12 bits, REG_REQ
localparam integer TAN_PKT_STRB_LSB   = 28;  // 4 bits, REG_REQ
localparam integer TAN_PKT_WDATA_LSB  = 32;  // 32 bits, REG_REQ write
localparam integer TAN_PKT_RDATA_LSB  = 16;  // 32 bits, FUSE_RSP and REG_RSP
localparam integer TAN_PKT_FADDR_LSB  = 16;  // 16 bits, FUSE_REQ

// ---------------------------------------------------------------- packet lengths
localparam [3:0] TAN_LEN_REG_READ  = 4'd4;
localparam [3:0] TAN_LEN_REG_WRITE = 4'd8;
localparam [3:0] TAN_LEN_FUSE_RSP  = 4'd6;
localparam [3:0] TAN_LEN_FUSE_REQ  = 4'd4;
localparam [3:0] TAN_LEN_REG_RSP   = 4'd6;

// ---------------------------------------------------------------- root registers
localparam [11:0] TAN_REG_LEAVES      = 12'h000;
localparam [11:0] TAN_REG_FUSE_BITS   = 12'h004;
localparam [11:0] TAN_REG_FUSE_TIMING = 12'h008;
localparam [11:0] TAN_REG_FUSE_READS  = 12'h00C;
localparam [11:0] TAN_REG_FUSE_PULSES = 12'h010;
localparam [11:0] TAN_REG_REFUSED     = 12'h014;
localparam [11:0] TAN_REG_REFUSED_ID  = 12'h018;
localparam [11:0] TAN_REG_IRQ_STATUS  = 12'h01C;
localparam [11:0] TAN_REG_IRQ_ENABLE  = 12'h020;
localparam [11:0] TAN_REG_READY       = 12'h024;

// interrupt bits
localparam integer TAN_IRQ_REFUSED = 0;
localparam integer TAN_IRQ_LEAF    = 1;

// =============================================================================
// hb_fuse_reload.v : fuse reload sequencer after reset
// =============================================================================

module hb_fuse_reload #(
    parameter integer FUSE_WORD_BITS = 7,
    parameter integer FUSE_BLOCKS    = 4,
    parameter integer POS_BITS       = 13
) (
    input wire clk,
    input wire rst_n,

    // status
    output wire ready,

    // read port
    output wire                      read_req,
    output wire [FUSE_WORD_BITS-1:0] read_addr,
    input  wire                      read_busy,
    input  wire                      read_done,

    // directory
    output wire                scan_word,
    output wire                publish,
    input  wire                stored_valid,
    input  wire                stored_committed,
    input  wire [POS_BITS-1:0] stored_offset,
    input  wire [POS_BITS-1:0] stored_end,

    // window
    output wire                window_load,
    output wire [POS_BITS-1:0] window_start,
    output wire [POS_BITS-1:0] window_stop,
    output wire                window_fetch,
    input  wire                window_full,
    input  wire                window_pending,

    // rotation
    output wire       rotate_go,
    output wire [1:0] rotate_mode,
    output wire       rotate_last,
    output wire       rotate_stop,
    output wire       decoder_restart,
    output wire       decoder_advance,
    input  wire       ring_valid,
    input  wire       steps_over,
    input  wire       ring_finished
);

  // verilator lint_off UNUSEDPARAM
  // Shared codes, only the ring modes and the reload read time are used.
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SLOT_BITS = (FUSE_BLOCKS > 1) ? $clog2(FUSE_BLOCKS) : 1;
  localparam integer SLOT_LAST_INT = FUSE_BLOCKS - 1;
  localparam [SLOT_BITS-1:0] SLOT_LAST = SLOT_LAST_INT[SLOT_BITS-1:0];
  localparam [SLOT_BITS-1:0] SLOT_ONE = 1;

  // The reload waits this long after its last step for a prefetch read
  // started in that cycle, which keeps its length fixed with the wait low.
  localparam integer DRAIN_CYCLES_INT = HB_READ_RELOAD + 2;
  localparam [4:0] DRAIN_CYCLES = DRAIN_CYCLES_INT[4:0];

  // --------------------------------------------------------------- states
  localparam [2:0] ST_DIRECTORY = 3'd0;
  localparam [2:0] ST_HEADER = 3'd1;
  localparam [2:0] ST_FETCH = 3'd2;
  localparam [2:0] ST_ROTATE = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;
  localparam [2:0] ST_READY = 3'd5;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg ready_reg;
  reg ready_next;
  reg [SLOT_BITS-1:0] slot_reg;
  reg [SLOT_BITS-1:0] slot_next;
  reg [4:0] count_reg;
  reg [4:0] count_next;

  wire slot_last = (slot_reg == SLOT_LAST);
  wire reading = (state_reg == ST_DIRECTORY) || (state_reg == ST_HEADER);
  wire block_valid = stored_valid && stored_committed;
  wire drain_over = (count_reg == DRAIN_CYCLES) && ring_finished && !read_busy && !window_pending;

  // ------------------------------------------------------------ sequence
  // Each slot reads its header again, prefetches two words and rotates
  // once, whatever the header holds, so every slot takes the same time.
  always @* begin
    state_next = state_reg;
    ready_next = ready_reg;
    slot_next  = slot_reg;
    count_next = count_reg;

    case (state_reg)
      ST_DIRECTORY: begin
        if (read_done) begin
          slot_next = slot_last ? {SLOT_BITS{1'b0}} : slot_reg + SLOT_ONE;
          if (slot_last) begin
            state_next = ST_HEADER;
          end
        end
      end

      ST_HEADER: begin
        if (read_done) begin
          state_next = ST_FETCH;
        end
      end

      ST_FETCH: begin
        if (window_full) begin
          state_next = ST_ROTATE;
        end
      end

      ST_ROTATE: begin
        if (steps_over) begin
          state_next = ST_DRAIN;
        end
      end

      ST_DRAIN: begin
        if (count_reg != DRAIN_CYCLES) begin
          count_next = count_reg + 5'd1;
        end else if (drain_over) begin
          if (slot_last) begin
            ready_next = 1'b1;
            state_next = ST_READY;
          end else begin
            slot_next  = slot_reg + SLOT_ONE;
            state_next = ST_HEADER;
          end
        end
      end

      default: begin
        state_next = ST_READY;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_DIRECTORY;
      ready_reg <= 1'b0;
      slot_reg  <= {SLOT_BITS{1'b0}};
    end else begin
      state_reg <= state_next;
      ready_reg <= ready_next;
      slot_reg  <= slot_next;
    end
  end

  // drain count, zero outside the drain
  always @(posedge clk) begin
    count_reg <= (state_reg == ST_DRAIN) ? count_next : 5'd0;
  end

  // -------------------------------------------------------------- outputs
  // A read is requested while none is in flight or just done.
  assign ready           = ready_reg;
  assign read_req        = reading && !read_busy && !read_done;
  assign read_addr       = {{(FUSE_WORD_BITS - SLOT_BITS) {1'b0}}, slot_reg};
  assign scan_word       = read_done && (state_reg == ST_DIRECTORY);
  assign publish         = (state_reg == ST_HEADER);

  assign window_load     = read_done && (state_reg == ST_HEADER);
  assign window_start    = block_valid ? stored_offset : {POS_BITS{1'b0}};
  assign window_stop     = block_valid ? stored_end : {POS_BITS{1'b0}};
  assign window_fetch    = (state_reg == ST_FETCH) || (state_reg == ST_ROTATE);

  assign rotate_go       = window_full && (state_reg == ST_FETCH);
  assign rotate_mode     = (slot_reg == {SLOT_BITS{1'b0}}) ? RING_LOAD : RING_MERGE;
  assign rotate_last     = slot_last;
  assign rotate_stop     = drain_over && (state_reg == ST_DRAIN);
  assign decoder_restart = rotate_go;
  assign decoder_advance = ring_valid && (state_reg == ST_ROTATE);

endmodule

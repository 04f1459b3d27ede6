// =============================================================================
// hb_rep_ring.v : repair chain rotation engine and fused bits
// =============================================================================

module hb_rep_ring #(
    parameter integer                  MEMORIES       = 16,
    parameter integer                  ROW_BITS       = 10,
    parameter integer                  COL_BITS       = 10,
    parameter         [MEMORIES*4-1:0] MEM_SPARE_ROWS = {16{4'd5}},
    parameter         [MEMORIES*4-1:0] MEM_SPARE_COLS = {16{4'd5}}
) (
    input wire clk,
    input wire rst_n,

    // rotation request
    input wire       rotate_start,
    input wire       rotate_fuse,
    input wire [1:0] rotate_mode,
    input wire       rotate_set_fused,
    input wire       rotate_update,
    input wire       rotate_step,
    input wire       rotate_in,

    // segment override of a write rotation
    input wire                                               write_enable,
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] write_memory,
    input wire                                               write_bit,

    // position of the bit at the chain output
    output wire                                               position_shift,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] position_memory,
    output wire                                               position_col,
    output wire [                                        2:0] position_entry,
    output wire                                               position_enable,
    output wire                                               position_last,
    output wire                                               chain_bit,

    // completion; ring_fused is the fused bit of the entry at the position
    output wire ring_valid,
    output wire ring_fused,
    output wire ring_done,
    output wire command_done,

    // chain port
    output wire m_chain_shift,
    output wire m_chain_si,
    output wire m_chain_update,
    input  wire s_chain_so
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer LINE_BITS = (ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS;
  localparam integer BIT_INDEX_BITS = $clog2(LINE_BITS + 1);

  // ------------------------------------------------------------ geometry
  function integer rows_of;
    input integer memory;
    begin
      rows_of = {28'd0, MEM_SPARE_ROWS[memory*4+:4]};
    end
  endfunction

  function integer cols_of;
    input integer memory;
    begin
      cols_of = {28'd0, MEM_SPARE_COLS[memory*4+:4]};
    end
  endfunction

  // highest memory below the given one that has a segment, 0 when none
  function [MEM_BITS-1:0] next_memory;
    input integer memory;
    integer other;
    begin
      next_memory = {MEM_BITS{1'b0}};
      for (other = 0; other < memory; other = other + 1) begin
        if (rows_of(other) + cols_of(other) != 0) begin
          next_memory = other[MEM_BITS-1:0];
        end
      end
    end
  endfunction

  function [MEMORIES*MEM_BITS-1:0] next_table;
    input integer unused;
    integer memory;
    begin
      next_table = {(MEMORIES * MEM_BITS) {1'b0}};
      for (memory = 0; memory < MEMORIES; memory = memory + 1) begin
        next_table[memory*MEM_BITS+:MEM_BITS] = next_memory(memory);
      end
    end
  endfunction

  // entries of the whole chain
  function integer entry_total;
    input integer unused;
    integer memory;
    begin
      entry_total = 0;
      for (memory = 0; memory < MEMORIES; memory = memory + 1) begin
        entry_total = entry_total + rows_of(memory) + cols_of(memory);
      end
    end
  endfunction

  function integer first_memory;
    input integer unused;
    integer memory;
    begin
      first_memory = 0;
      for (memory = 0; memory < MEMORIES; memory = memory + 1) begin
        if (rows_of(memory) + cols_of(memory) != 0) begin
          first_memory = memory;
        end
      end
    end
  endfunction

  function integer last_memory;
    input integer unused;
    integer memory;
    begin
      last_memory = 0;
      for (memory = MEMORIES - 1; memory >= 0; memory = memory - 1) begin
        if (rows_of(memory) + cols_of(memory) != 0) begin
          last_memory = memory;
        end
      end
    end
  endfunction

  localparam [MEMORIES*MEM_BITS-1:0] NEXT_TABLE = next_table(0);
  localparam integer ENTRIES = entry_total(0);
  localparam integer FIRST_MEMORY = first_memory(0);
  localparam integer LAST_MEMORY = last_memory(0);
  localparam FIRST_COL = (rows_of(FIRST_MEMORY) == 0);
  localparam LAST_COL = (cols_of(LAST_MEMORY) != 0);
  localparam integer LAST_ENTRY = LAST_COL ? cols_of(LAST_MEMORY) - 1 : rows_of(LAST_MEMORY) - 1;
  localparam integer LAST_BIT = LAST_COL ? COL_BITS : ROW_BITS;
  localparam FIRST_IS_LAST = (FIRST_MEMORY == LAST_MEMORY) && (FIRST_COL == LAST_COL)
                           && (LAST_ENTRY == 0) && (LAST_BIT == 0);

  localparam [MEM_BITS-1:0] FIRST_MEMORY_CODE = FIRST_MEMORY[MEM_BITS-1:0];
  localparam [MEM_BITS-1:0] LAST_MEMORY_CODE = LAST_MEMORY[MEM_BITS-1:0];
  localparam [2:0] LAST_ENTRY_CODE = LAST_ENTRY[2:0];
  localparam [BIT_INDEX_BITS-1:0] LAST_BIT_CODE = LAST_BIT[BIT_INDEX_BITS-1:0];
  localparam [BIT_INDEX_BITS-1:0] ROW_BIT_CODE = ROW_BITS[BIT_INDEX_BITS-1:0];
  localparam [BIT_INDEX_BITS-1:0] COL_BIT_CODE = COL_BITS[BIT_INDEX_BITS-1:0];

  // ------------------------------------------------------------ rotation state
  reg                       busy_reg;
  reg                       fuse_reg;
  reg  [               1:0] mode_reg;
  reg                       set_fused_reg;
  reg                       update_reg;
  reg                       requested_reg;
  reg                       shift_reg;
  reg                       realign_reg;
  reg                       strobe_reg;
  reg                       ring_done_reg;
  reg                       command_done_reg;
  reg                       chain_shift_reg;
  reg                       chain_si_reg;
  reg                       ring_valid_reg;

  reg  [      MEM_BITS-1:0] memory_reg;
  reg                       col_reg;
  reg  [               2:0] entry_reg;
  reg  [BIT_INDEX_BITS-1:0] bit_reg;
  reg                       enable_reg;
  reg                       last_reg;

  // ------------------------------------------------------------ next position
  reg  [      MEM_BITS-1:0] memory_next;
  reg                       col_next;
  reg  [               2:0] entry_next;
  reg  [BIT_INDEX_BITS-1:0] bit_next;
  reg                       last_next;
  reg  [               3:0] entry_count;
  reg  [               3:0] col_count;
  reg  [               3:0] next_rows;

  wire                      entry_end = (bit_reg == (col_reg ? COL_BIT_CODE : ROW_BIT_CODE));

  always @* begin
    memory_next = memory_reg;
    col_next    = col_reg;
    entry_next  = entry_reg;
    bit_next    = bit_reg + {{(BIT_INDEX_BITS - 1) {1'b0}}, 1'b1};
    entry_count = col_reg ? MEM_SPARE_COLS[memory_reg*4+:4] : MEM_SPARE_ROWS[memory_reg*4+:4];
    col_count   = MEM_SPARE_COLS[memory_reg*4+:4];
    next_rows   = MEM_SPARE_ROWS[NEXT_TABLE[memory_reg*MEM_BITS+:MEM_BITS]*4+:4];

    if (entry_end) begin
      bit_next = {BIT_INDEX_BITS{1'b0}};
      if ({1'b0, entry_reg} + 4'd1 < entry_count) begin
        entry_next = entry_reg + 3'd1;
      end else if (!col_reg && col_count != 4'd0) begin
        col_next   = 1'b1;
        entry_next = 3'd0;
      end else begin
        memory_next = NEXT_TABLE[memory_reg*MEM_BITS+:MEM_BITS];
        col_next    = (next_rows == 4'd0);
        entry_next  = 3'd0;
      end
    end

    last_next = (memory_next == LAST_MEMORY_CODE) && (col_next == LAST_COL)
              && (entry_next == LAST_ENTRY_CODE) && (bit_next == LAST_BIT_CODE);
  end

  // ------------------------------------------------------------ steps
  // A step names the bit that is at the chain output when its shift happens,
  // so a step in a shift cycle names the following position.
  wire step_request = rotate_start ? (rotate_step || !rotate_fuse) : (rotate_step || !fuse_reg);
  wire target_last = rotate_start ? FIRST_IS_LAST : (shift_reg ? last_next : last_reg);
  wire accept = step_request && (rotate_start || (busy_reg && !requested_reg));
  wire realign_next = shift_reg && last_reg;
  wire strobe_next = realign_reg && update_reg;
  wire finish_next = (realign_reg && !update_reg) || strobe_reg;

  // ------------------------------------------------------------ bit written back
  reg  in_bit;

  always @* begin
    if (fuse_reg) begin
      case (mode_reg)
        RING_LOAD:  in_bit = rotate_in;
        RING_MERGE: in_bit = s_chain_so | rotate_in;
        default:    in_bit = s_chain_so;
      endcase
    end else if (write_enable && (memory_reg == write_memory)) begin
      in_bit = write_bit;
    end else begin
      in_bit = s_chain_so;
    end
  end

  // ------------------------------------------------------------ fused bits
  // One fused bit per entry, held in chain order and turned by one entry at
  // the end of every entry that is shifted. Every rotation shifts the whole
  // chain, so the first entry is back at bit 0 when the next one starts and
  // bit 0 always belongs to the entry at the position.
  reg  [ENTRIES-1:0] fused_reg;
  wire               fused_write = shift_reg && fuse_reg && set_fused_reg && enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fused_reg <= {ENTRIES{1'b0}};
    end else if (shift_reg && entry_end) begin
      fused_reg <= {fused_reg[0], fused_reg[ENTRIES-1:1]};
    end else if (fused_write) begin
      fused_reg[0] <= in_bit;
    end
  end

  // ------------------------------------------------------------ registers
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg         <= 1'b0;
      shift_reg        <= 1'b0;
      realign_reg      <= 1'b0;
      strobe_reg       <= 1'b0;
      ring_done_reg    <= 1'b0;
      command_done_reg <= 1'b0;
      chain_shift_reg  <= 1'b0;
      ring_valid_reg   <= 1'b0;
    end else begin
      if (rotate_start) begin
        busy_reg <= 1'b1;
      end else if (finish_next) begin
        busy_reg <= 1'b0;
      end
      shift_reg        <= accept;
      realign_reg      <= realign_next;
      strobe_reg       <= strobe_next;
      ring_done_reg    <= finish_next && fuse_reg;
      command_done_reg <= finish_next && !fuse_reg;
      chain_shift_reg  <= accept || realign_next;
      ring_valid_reg   <= accept && (rotate_start ? rotate_fuse : fuse_reg);
    end
  end

  // rotation settings, the serial input and the position, set by every
  // start and used only while busy
  always @(posedge clk) begin
    if (rotate_start) begin
      fuse_reg      <= rotate_fuse;
      mode_reg      <= rotate_mode;
      set_fused_reg <= rotate_set_fused;
      update_reg    <= rotate_update;
      requested_reg <= accept && target_last;
    end else if (accept && target_last) begin
      requested_reg <= 1'b1;
    end

    if (shift_reg) begin
      chain_si_reg <= in_bit;
    end else if (realign_reg) begin
      chain_si_reg <= s_chain_so;
    end

    if (rotate_start) begin
      memory_reg <= FIRST_MEMORY_CODE;
      col_reg    <= FIRST_COL;
      entry_reg  <= 3'd0;
      bit_reg    <= {BIT_INDEX_BITS{1'b0}};
      enable_reg <= 1'b1;
      last_reg   <= FIRST_IS_LAST;
    end else if (shift_reg) begin
      memory_reg <= memory_next;
      col_reg    <= col_next;
      entry_reg  <= entry_next;
      bit_reg    <= bit_next;
      enable_reg <= (bit_next == {BIT_INDEX_BITS{1'b0}});
      last_reg   <= last_next;
    end
  end

  // ------------------------------------------------------------ outputs
  assign position_shift  = shift_reg;
  assign position_memory = memory_reg;
  assign position_col    = col_reg;
  assign position_entry  = entry_reg;
  assign position_enable = enable_reg;
  assign position_last   = last_reg;
  assign chain_bit       = s_chain_so;

  assign ring_valid      = ring_valid_reg;
  assign ring_fused      = fused_reg[0];
  assign ring_done       = ring_done_reg;
  assign command_done    = command_done_reg;

  // The reset is synchronous, so a strobe register still holds its value in
  // the first cycle of reset. Gating with rst_n keeps the macros still for
  // the whole reset.
  assign m_chain_shift   = chain_shift_reg && rst_n;
  assign m_chain_si      = chain_si_reg;
  assign m_chain_update  = strobe_reg && rst_n;

endmodule

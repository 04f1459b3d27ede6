// =============================================================================
// hb_scr_walk.v : scrub address walk and scrub read requests
// =============================================================================

module hb_scr_walk #(
    parameter integer                   MEMORIES     = 16,
    parameter integer                   ROW_BITS     = 10,
    parameter integer                   WORD_BITS    = 128,
    parameter         [MEMORIES*16-1:0] MEM_ROWS     = {16{16'd1024}},
    parameter         [ MEMORIES*4-1:0] MEM_MUX_LOG2 = {16{4'd2}}
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire                scrub_enable,
    input wire [MEMORIES-1:0] mem_enable,
    input wire [        15:0] rate,

    // event queue
    input  wire                                               head_valid,
    input  wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] head_memory,
    input  wire [                               ROW_BITS+3:0] head_addr,
    input  wire                                               second_valid,
    input  wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] second_memory,
    input  wire [                               ROW_BITS+3:0] second_addr,
    output wire                                               event_pop,

    // fix state
    input wire scrub_quiet,
    input wire fix_full,

    // scrub read request
    output wire                                               walk_req_valid,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] walk_req_memory,
    output wire                                               walk_req_write,
    output wire [                               ROW_BITS+3:0] walk_req_addr,
    output wire [                              WORD_BITS-1:0] walk_req_wdata,
    output wire                                               walk_req_spare_row,
    output wire                                               walk_req_spare_col,
    output wire [                                        2:0] walk_req_tag,
    input  wire                                               walk_req_taken,

    // walk state
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] scrub_memory,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] walk_memory,
    output wire [                               ROW_BITS+3:0] walk_addr,
    output wire                                               pass_done
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_scr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer ADDR_BITS = ROW_BITS + SCR_MUX_BITS;

  // ------------------------------------------------------------ geometry
  // Rows never exceed 2^ROW_BITS and CM never exceeds 16, so the upper bits
  // of the constant arithmetic are always 0.
  // verilator lint_off UNUSEDSIGNAL
  function [MEMORIES*ROW_BITS-1:0] last_row_table;
    input integer unused;
    integer memory;
    reg [15:0] last;
    begin
      for (memory = 0; memory < MEMORIES; memory = memory + 1) begin
        last = MEM_ROWS[memory*16+:16] - 16'd1;
        last_row_table[memory*ROW_BITS+:ROW_BITS] = last[ROW_BITS-1:0];
      end
    end
  endfunction

  function [MEMORIES*4-1:0] last_mux_table;
    input integer unused;
    integer memory;
    reg [4:0] last;
    begin
      for (memory = 0; memory < MEMORIES; memory = memory + 1) begin
        last = (5'd1 << MEM_MUX_LOG2[memory*4+:4]) - 5'd1;
        last_mux_table[memory*4+:4] = last[3:0];
      end
    end
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  localparam [MEMORIES*ROW_BITS-1:0] LAST_ROW = last_row_table(0);
  localparam [MEMORIES*4-1:0] LAST_MUX = last_mux_table(0);

  // ------------------------------------------------------------ state
  reg                     req_valid_reg;
  reg                     req_event_reg;
  reg     [ MEM_BITS-1:0] req_memory_reg;
  reg     [ADDR_BITS-1:0] req_addr_reg;
  reg     [ MEM_BITS-1:0] scrub_memory_reg;
  reg     [ MEM_BITS-1:0] pos_memory_reg;
  reg     [ ROW_BITS-1:0] pos_row_reg;
  reg     [          3:0] pos_mux_reg;
  reg     [         15:0] gap_reg;
  reg                     pass_reg;

  // ------------------------------------------------------------ enabled memories
  // first enabled memory above the walk's memory, else the first one overall
  reg     [ MEM_BITS-1:0] next_memory;
  reg                     next_wraps;
  reg                     any_enabled;
  reg                     seen_above;
  reg                     seen_any;
  reg     [ MEM_BITS-1:0] first_above;
  reg     [ MEM_BITS-1:0] first_any;
  integer                 memory;

  always @* begin
    seen_above  = 1'b0;
    seen_any    = 1'b0;
    first_above = {MEM_BITS{1'b0}};
    first_any   = {MEM_BITS{1'b0}};
    for (memory = 0; memory < MEMORIES; memory = memory + 1) begin
      if (mem_enable[memory] && !seen_any) begin
        first_any = memory[MEM_BITS-1:0];
      end
      if (mem_enable[memory] && !seen_above && memory[MEM_BITS-1:0] > pos_memory_reg) begin
        first_above = memory[MEM_BITS-1:0];
      end
      seen_any   = seen_any | mem_enable[memory];
      seen_above = seen_above | (mem_enable[memory] & (memory[MEM_BITS-1:0] > pos_memory_reg));
    end
    any_enabled = seen_any;
    next_wraps  = !seen_above;
    next_memory = seen_above ? first_above : first_any;
  end

  // ------------------------------------------------------------ successor word
  wire                pos_enabled = mem_enable[pos_memory_reg];
  wire                last_mux = (pos_mux_reg == LAST_MUX[pos_memory_reg*4+:4]);
  wire                last_row = (pos_row_reg == LAST_ROW[pos_memory_reg*ROW_BITS+:ROW_BITS]);
  wire                last_word = last_mux && last_row;

  reg  [MEM_BITS-1:0] after_memory;
  reg  [ROW_BITS-1:0] after_row;
  reg  [         3:0] after_mux;

  always @* begin
    after_memory = pos_memory_reg;
    after_row    = pos_row_reg;
    after_mux    = pos_mux_reg + 4'd1;
    if (last_mux) begin
      after_mux = 4'd0;
      after_row = pos_row_reg + {{(ROW_BITS - 1) {1'b0}}, 1'b1};
      if (last_row) begin
        after_row    = {ROW_BITS{1'b0}};
        after_memory = next_memory;
      end
    end
  end


  // ------------------------------------------------------------ next request
  // Both candidates are built from flops, and the late taken signal only
  // picks one of them at the end.
  wire taken_event = walk_req_taken && req_event_reg;
  wire taken_walk = walk_req_taken && !req_event_reg;

  // after a take: the event behind a taken event, else the head event, else
  // the walk word
  wire taken_use_event = req_event_reg ? second_valid : head_valid;
  wire [MEM_BITS-1:0] taken_event_memory = req_event_reg ? second_memory : head_memory;
  wire [ADDR_BITS-1:0] taken_event_addr = req_event_reg ? second_addr : head_addr;

  // A presented walk read is always of the scrub memory, so its successor
  // stays there unless it crosses into another enabled memory.
  wire walk_stays = !last_word || (next_memory == pos_memory_reg);
  wire after_valid = last_word ? any_enabled : pos_enabled;

  wire taken_valid = taken_use_event || (req_event_reg ? pos_enabled : after_valid);
  wire                 taken_same = taken_use_event ? (taken_event_memory == scrub_memory_reg)
                                  : (req_event_reg ? (pos_memory_reg == scrub_memory_reg) : walk_stays);
  wire [ MEM_BITS-1:0] taken_memory = taken_use_event ? taken_event_memory
                                    : (req_event_reg ? pos_memory_reg : after_memory);
  wire [ADDR_BITS-1:0] taken_addr = taken_use_event ? taken_event_addr
                                  : (req_event_reg ? {pos_row_reg, pos_mux_reg} : {after_row, after_mux});

  // with nothing presented: the head event, else the walk word
  wire idle_valid = head_valid || pos_enabled;
  wire [MEM_BITS-1:0] idle_memory = head_valid ? head_memory : pos_memory_reg;
  wire [ADDR_BITS-1:0] idle_addr = head_valid ? head_addr : {pos_row_reg, pos_mux_reg};

  wire allowed = scrub_enable && !fix_full;
  wire idle_same = (idle_memory == scrub_memory_reg);
  wire taken_load = allowed && (rate == 16'd0) && taken_valid && taken_same;
  wire idle_load = allowed && (gap_reg == 16'd0) && !req_valid_reg && idle_valid;

  // A change of scrub memory needs every earlier scrub read and fix finished,
  // so it is only made with no request presented and none taken.
  wire switch_memory = !walk_req_taken && idle_load && !idle_same && scrub_quiet;
  wire load = walk_req_taken ? taken_load : idle_load && (idle_same || scrub_quiet);

  wire next_event = walk_req_taken ? taken_use_event : head_valid;
  wire [MEM_BITS-1:0] next_request_memory = walk_req_taken ? taken_memory : idle_memory;
  wire [ADDR_BITS-1:0] next_request_addr = walk_req_taken ? taken_addr : idle_addr;

  // ------------------------------------------------------------ registers
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg    <= 1'b0;
      req_event_reg    <= 1'b0;
      req_memory_reg   <= {MEM_BITS{1'b0}};
      req_addr_reg     <= {ADDR_BITS{1'b0}};
      scrub_memory_reg <= {MEM_BITS{1'b0}};
      pos_memory_reg   <= {MEM_BITS{1'b0}};
      pos_row_reg      <= {ROW_BITS{1'b0}};
      pos_mux_reg      <= 4'd0;
      gap_reg          <= 16'd0;
      pass_reg         <= 1'b0;
    end else begin
      if (load) begin
        req_valid_reg  <= 1'b1;
        req_event_reg  <= next_event;
        req_memory_reg <= next_request_memory;
        req_addr_reg   <= next_request_addr;
      end else if (walk_req_taken || !scrub_enable) begin
        req_valid_reg <= 1'b0;
      end

      if (switch_memory) begin
        scrub_memory_reg <= next_request_memory;
      end

      if (taken_walk) begin
        pos_memory_reg <= after_memory;
        pos_row_reg    <= after_row;
        pos_mux_reg    <= after_mux;
      end else if (!pos_enabled && any_enabled && !(req_valid_reg && !req_event_reg)) begin
        pos_memory_reg <= next_memory;
        pos_row_reg    <= {ROW_BITS{1'b0}};
        pos_mux_reg    <= 4'd0;
      end

      if (walk_req_taken) begin
        gap_reg <= (rate == 16'd0) ? 16'd0 : rate - 16'd1;
      end else if (gap_reg != 16'd0) begin
        gap_reg <= gap_reg - 16'd1;
      end

      pass_reg <= taken_walk && last_word && next_wraps;
    end
  end

  // ------------------------------------------------------------ outputs
  assign walk_req_valid     = req_valid_reg && scrub_enable && !fix_full;
  assign walk_req_memory    = req_memory_reg;
  assign walk_req_write     = 1'b0;
  assign walk_req_addr      = req_addr_reg;
  assign walk_req_wdata     = {WORD_BITS{1'b0}};
  assign walk_req_spare_row = 1'b0;
  assign walk_req_spare_col = 1'b0;
  assign walk_req_tag       = req_event_reg ? TAG_EVENT : TAG_WALK;

  assign event_pop          = taken_event;
  assign scrub_memory       = scrub_memory_reg;
  assign walk_memory        = pos_memory_reg;
  assign walk_addr          = {pos_row_reg, pos_mux_reg};
  assign pass_done          = pass_reg;

endmodule

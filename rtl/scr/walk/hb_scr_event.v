// =============================================================================
// hb_scr_event.v : corrected-error event queue
// =============================================================================

module hb_scr_event #(
    parameter integer                   MEMORIES     = 16,
    parameter integer                   ROW_BITS     = 10,
    parameter integer                   EVENT_DEPTH  = 4,
    parameter         [MEMORIES*16-1:0] MEM_ROWS     = {16{16'd1024}},
    parameter         [ MEMORIES*4-1:0] MEM_MUX_LOG2 = {16{4'd2}}
) (
    input wire clk,
    input wire rst_n,

    // event port
    input wire                                               s_event_valid,
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] s_event_memory,
    input wire [                               ROW_BITS+3:0] s_event_addr,

    // head and the entry behind it
    output wire                                               head_valid,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] head_memory,
    output wire [                               ROW_BITS+3:0] head_addr,
    output wire                                               second_valid,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] second_memory,
    output wire [                               ROW_BITS+3:0] second_addr,
    input  wire                                               pop,

    // rejected or lost event
    output wire event_drop
);

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer ADDR_BITS = ROW_BITS + 4;
  localparam integer ENTRY_BITS = MEM_BITS + ADDR_BITS;
  localparam integer COUNT_BITS = $clog2(EVENT_DEPTH + 1);
  localparam [COUNT_BITS-1:0] FULL = EVENT_DEPTH[COUNT_BITS-1:0];
  localparam [COUNT_BITS-1:0] ONE = {{(COUNT_BITS - 1) {1'b0}}, 1'b1};

  // ------------------------------------------------------------ range check
  function [MEMORIES*(ROW_BITS+1)-1:0] rows_table;
    input integer unused;
    integer memory;
    begin
      for (memory = 0; memory < MEMORIES; memory = memory + 1) begin
        rows_table[memory*(ROW_BITS+1)+:ROW_BITS+1] = MEM_ROWS[memory*16+:ROW_BITS+1];
      end
    end
  endfunction

  localparam [MEMORIES*(ROW_BITS+1)-1:0] ROWS_TABLE = rows_table(0);

  reg in_range;
  reg row_ok;
  reg mux_ok;
  integer memory;

  always @* begin
    in_range = 1'b0;
    for (memory = 0; memory < MEMORIES; memory = memory + 1) begin
      row_ok   = {1'b0, s_event_addr[ADDR_BITS-1:4]} < ROWS_TABLE[memory*(ROW_BITS+1)+:ROW_BITS+1];
      mux_ok   = {1'b0, s_event_addr[3:0]} < (5'd1 << MEM_MUX_LOG2[memory*4+:4]);
      in_range = in_range | ((s_event_memory == memory[MEM_BITS-1:0]) & row_ok & mux_ok);
    end
  end

  // ------------------------------------------------------------ queue
  // Entries shift toward the head, so the head and second entries are plain
  // flops for the walk's next-request logic.
  reg [ENTRY_BITS-1:0] entry_reg[0:EVENT_DEPTH-1];
  reg [COUNT_BITS-1:0] count_reg;
  reg drop_reg;

  wire full = (count_reg == FULL);
  wire push = s_event_valid && in_range && !full;
  wire popped = pop && (count_reg != {COUNT_BITS{1'b0}});
  wire [COUNT_BITS-1:0] count_next = count_reg + (push ? ONE : {COUNT_BITS{1'b0}})
                                   - (popped ? ONE : {COUNT_BITS{1'b0}});
  wire [COUNT_BITS-1:0] slot = popped ? count_reg - ONE : count_reg;

  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_BITS{1'b0}};
      drop_reg  <= 1'b0;
    end else begin
      count_reg <= count_next;
      drop_reg  <= s_event_valid && !push;
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < EVENT_DEPTH; index = index + 1) begin
      if (push && slot == index[COUNT_BITS-1:0]) begin
        entry_reg[index] <= {s_event_memory, s_event_addr};
      end else if (popped && index < EVENT_DEPTH - 1) begin
        entry_reg[index] <= entry_reg[index+1];
      end
    end
  end

  // ------------------------------------------------------------ outputs
  assign head_valid    = (count_reg != {COUNT_BITS{1'b0}});
  assign head_memory   = entry_reg[0][ADDR_BITS+:MEM_BITS];
  assign head_addr     = entry_reg[0][ADDR_BITS-1:0];
  assign second_valid  = (count_reg > ONE);
  assign second_memory = entry_reg[1][ADDR_BITS+:MEM_BITS];
  assign second_addr   = entry_reg[1][ADDR_BITS-1:0];
  assign event_drop    = drop_reg;

endmodule

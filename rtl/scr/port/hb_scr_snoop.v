// =============================================================================
// hb_scr_snoop.v : functional write select for scrub and repair
// =============================================================================

module hb_scr_snoop #(
    parameter integer                  MEMORIES  = 16,
    parameter integer                  ROW_BITS  = 10,
    parameter integer                  WORD_BITS = 128,
    parameter         [MEMORIES*8-1:0] MEM_WIDTH = {16{8'd128}}
) (
    // taken functional writes
    input wire [             MEMORIES-1:0] fn_write_taken,
    input wire [MEMORIES*(ROW_BITS+4)-1:0] s_fn_addr,
    input wire [   MEMORIES*WORD_BITS-1:0] s_fn_wdata,

    // memories followed
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] scrub_memory,
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] repair_memory,

    // scrub memory writes
    output wire                scr_snoop_valid,
    output wire [ROW_BITS+3:0] scr_snoop_addr,

    // repair memory writes
    output wire                 rep_snoop_valid,
    output wire [ ROW_BITS+3:0] rep_snoop_addr,
    output wire [WORD_BITS-1:0] rep_snoop_wdata
);

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer ADDR_BITS = ROW_BITS + 4;

  function integer width_of;
    input integer memory;
    begin
      width_of = {24'd0, MEM_WIDTH[memory*8+:8]};
    end
  endfunction

  // ------------------------------------------------------------ one-hot selects
  // AND-OR selects keep the trees balanced, and the data bits above a
  // memory's width drop out of the repair select.
  reg                     scrub_valid;
  reg     [ADDR_BITS-1:0] scrub_addr;
  reg                     repair_valid;
  reg     [ADDR_BITS-1:0] repair_addr;
  reg     [WORD_BITS-1:0] repair_wdata;
  reg                     scrub_hit;
  reg                     repair_hit;
  integer                 memory;

  always @* begin
    scrub_valid  = 1'b0;
    scrub_addr   = {ADDR_BITS{1'b0}};
    repair_valid = 1'b0;
    repair_addr  = {ADDR_BITS{1'b0}};
    repair_wdata = {WORD_BITS{1'b0}};
    for (memory = 0; memory < MEMORIES; memory = memory + 1) begin
      scrub_hit = (scrub_memory == memory[MEM_BITS-1:0]);
      repair_hit = (repair_memory == memory[MEM_BITS-1:0]);
      scrub_valid = scrub_valid | (fn_write_taken[memory] & scrub_hit);
      scrub_addr = scrub_addr | (s_fn_addr[memory*ADDR_BITS+:ADDR_BITS] & {ADDR_BITS{scrub_hit}});
      repair_valid = repair_valid | (fn_write_taken[memory] & repair_hit);
      repair_addr  = repair_addr | (s_fn_addr[memory*ADDR_BITS+:ADDR_BITS] & {ADDR_BITS{repair_hit}});
      repair_wdata = repair_wdata | (s_fn_wdata[memory*WORD_BITS+:WORD_BITS]
                     & ({WORD_BITS{1'b1}} >> (WORD_BITS - width_of(memory))) &
          {WORD_BITS{repair_hit}});
    end
  end

  assign scr_snoop_valid = scrub_valid;
  assign scr_snoop_addr  = scrub_addr;
  assign rep_snoop_valid = repair_valid;
  assign rep_snoop_addr  = repair_addr;
  assign rep_snoop_wdata = repair_wdata;

endmodule

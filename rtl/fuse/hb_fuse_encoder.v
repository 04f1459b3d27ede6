// =============================================================================
// hb_fuse_encoder.v : fuse block encoder and length count
// =============================================================================

module hb_fuse_encoder #(
    parameter integer                  MEMORIES       = 16,
    parameter integer                  ROW_BITS       = 10,
    parameter integer                  COL_BITS       = 10,
    parameter integer                  POS_BITS       = 13,
    parameter         [MEMORIES*4-1:0] MEM_SPARE_ROWS = {16{4'd5}},
    parameter         [MEMORIES*4-1:0] MEM_SPARE_COLS = {16{4'd5}}
) (
    input wire clk,
    input wire rst_n,

    // rotation
    input wire restart,
    input wire clear,
    input wire measure,
    input wire paced,
    input wire summarize,

    // chain bits from the ring
    input wire                                               ring_valid,
    input wire                                               ring_bit,
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] ring_memory,
    input wire                                               ring_entry_row,
    input wire                                               ring_enable,
    input wire                                               segment_first,
    input wire                                               ring_fused,

    // fuse bits of the block, first bit at token_bit
    output wire token_bit,
    output wire token_any,
    input  wire token_shift,
    output wire busy,

    // block summary after a measuring rotation
    output wire                add_any,
    output wire [POS_BITS-1:0] block_length
);

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer SPARE_FIELD = 4;
  localparam integer RUN_BITS = 1 + MEM_BITS;
  localparam integer TOKEN_BITS = (RUN_BITS > 2) ? RUN_BITS : 2;
  localparam integer TOKEN_COUNT_BITS = $clog2(TOKEN_BITS + 1);
  localparam [MEM_BITS-1:0] MEM_ONE = 1;
  localparam [TOKEN_COUNT_BITS-1:0] TOKEN_ONE = 1;
  localparam [TOKEN_COUNT_BITS-1:0] TOKEN_TWO = 2;
  localparam [TOKEN_COUNT_BITS-1:0] TOKEN_RUN = RUN_BITS[TOKEN_COUNT_BITS-1:0];
  // Bits added by one chain bit fit in PART_BITS, so the length takes one
  // narrow addend per cycle.
  localparam integer PART_BITS = 8;
  localparam [PART_BITS-1:0] ROW_COST = ROW_BITS[PART_BITS-1:0];
  localparam [PART_BITS-1:0] COL_COST = COL_BITS[PART_BITS-1:0];
  localparam [PART_BITS-1:0] RUN_COST = RUN_BITS[PART_BITS-1:0];

  // ------------------------------------------------------------ chain layout
  function integer rows_of(input integer memory);
    rows_of = {28'd0, MEM_SPARE_ROWS[memory*SPARE_FIELD+:SPARE_FIELD]};
  endfunction

  function integer cols_of(input integer memory);
    cols_of = {28'd0, MEM_SPARE_COLS[memory*SPARE_FIELD+:SPARE_FIELD]};
  endfunction


  // next memory with a segment in chain order, item m at [m*MEM_BITS]
  function [MEMORIES*MEM_BITS-1:0] next_table(input integer memories);
    integer m;
    integer j;
    reg [MEM_BITS-1:0] found;
    begin
      next_table = {MEMORIES * MEM_BITS{1'b0}};
      for (m = 0; m < memories; m = m + 1) begin
        found = m[MEM_BITS-1:0];
        for (j = 0; j < m; j = j + 1) begin
          if (rows_of(j) + cols_of(j) > 0) found = j[MEM_BITS-1:0];
        end
        next_table[m*MEM_BITS+:MEM_BITS] = found;
      end
    end
  endfunction

  function integer last_memory(input integer memories);
    integer m;
    begin
      last_memory = 0;
      for (m = memories - 1; m >= 0; m = m - 1) begin
        if (rows_of(m) + cols_of(m) > 0) last_memory = m;
      end
    end
  endfunction

  // record code bit and one enable bit per entry, item m at [m*PART_BITS]
  function [MEMORIES*PART_BITS-1:0] record_table(input integer memories);
    integer m;
    begin
      record_table = {MEMORIES * PART_BITS{1'b0}};
      for (m = 0; m < memories; m = m + 1) begin
        record_table[m*PART_BITS+:PART_BITS] = {{(PART_BITS - 1) {1'b0}}, 1'b1} +
            {{(PART_BITS - SPARE_FIELD) {1'b0}}, MEM_SPARE_ROWS[m*SPARE_FIELD+:SPARE_FIELD]} +
            {{(PART_BITS - SPARE_FIELD) {1'b0}}, MEM_SPARE_COLS[m*SPARE_FIELD+:SPARE_FIELD]};
      end
    end
  endfunction

  localparam [MEMORIES*PART_BITS-1:0] RECORD_COST = record_table(MEMORIES);
  localparam [MEMORIES*MEM_BITS-1:0] NEXT_MEMORY = next_table(MEMORIES);
  localparam integer LAST_MEMORY = last_memory(MEMORIES);


  // ----------------------------------------------------------- registers
  reg [MEMORIES-1:0] add_reg;
  reg [MEMORIES-1:0] add_next;
  reg [POS_BITS-1:0] length_reg;
  reg [POS_BITS-1:0] length_next;
  reg record_reg;
  reg record_next;
  reg entry_on_reg;
  reg entry_on_next;
  reg skipped_reg;
  reg skipped_next;
  reg scan_reg;
  reg scan_next;
  reg [MEM_BITS-1:0] scan_memory_reg;
  reg [MEM_BITS-1:0] scan_memory_next;
  reg [MEM_BITS-1:0] scan_count_reg;
  reg [MEM_BITS-1:0] scan_count_next;
  reg [TOKEN_BITS-1:0] token_reg;
  reg [TOKEN_BITS-1:0] token_next;
  reg [TOKEN_COUNT_BITS-1:0] token_count_reg;
  reg [TOKEN_COUNT_BITS-1:0] token_count_next;

  // ------------------------------------------------------- chain position
  wire entry_new = ring_enable && ring_bit && !ring_fused;
  wire memory_adds = add_reg[ring_memory];
  wire [PART_BITS-1:0] record_cost = RECORD_COST[ring_memory*PART_BITS+:PART_BITS];
  wire [PART_BITS-1:0] entry_cost = ring_entry_row ? ROW_COST : COL_COST;

  // ------------------------------------------------------------- run scan
  wire scan_adds = add_reg[scan_memory_reg];
  wire [MEM_BITS-1:0] scan_count_after = scan_adds ? scan_count_reg : scan_count_reg + MEM_ONE;
  wire scan_end = scan_adds || (scan_memory_reg == LAST_MEMORY[MEM_BITS-1:0]);
  reg [TOKEN_BITS-1:0] run_token;
  integer i;

  // run code: a zero, then k-1 most significant bit first
  always @* begin
    run_token = {TOKEN_BITS{1'b0}};
    for (i = 0; i < MEM_BITS; i = i + 1) begin
      run_token[1+i] = scan_count_after[MEM_BITS-1-i];
    end
  end

  // ---------------------------------------------------------- run count
  // A run starts at a memory that adds nothing when the memory before it
  // in chain order adds (or there is none). It is counted when the next
  // segment starts, and for the last memory on summarize.
  reg segment_adds_reg;
  reg segment_adds_next;
  reg before_adds_reg;
  reg before_adds_next;
  reg seen_reg;
  reg seen_next;
  wire                run_closes = seen_reg && !segment_adds_reg && before_adds_reg &&
                                   ((measure && ring_valid && segment_first) || summarize);
  wire [PART_BITS-1:0] record_part = !entry_new ? {PART_BITS{1'b0}} :
                                     entry_cost + (memory_adds ? {PART_BITS{1'b0}} : record_cost);
  wire [PART_BITS-1:0] run_part = run_closes ? RUN_COST : {PART_BITS{1'b0}};
  wire [PART_BITS-1:0] length_part = record_part + run_part;

  // ----------------------------------------------------------- next state
  always @* begin
    add_next          = add_reg;
    length_next       = length_reg;
    record_next       = record_reg;
    entry_on_next     = entry_on_reg;
    skipped_next      = skipped_reg;
    scan_next         = scan_reg;
    scan_memory_next  = scan_memory_reg;
    scan_count_next   = scan_count_reg;
    token_next        = token_reg;
    token_count_next  = token_count_reg;
    segment_adds_next = segment_adds_reg;
    before_adds_next  = before_adds_reg;
    seen_next         = seen_reg;

    if (token_shift) begin
      token_next       = token_reg >> 1;
      token_count_next = token_count_reg - TOKEN_ONE;
    end

    if (clear) begin
      add_next          = {MEMORIES{1'b0}};
      length_next       = {POS_BITS{1'b0}};
      segment_adds_next = 1'b0;
      before_adds_next  = 1'b1;
      seen_next         = 1'b0;
    end

    if (restart) begin
      record_next      = 1'b0;
      entry_on_next    = 1'b0;
      skipped_next     = 1'b0;
      scan_next        = 1'b0;
      token_count_next = {TOKEN_COUNT_BITS{1'b0}};
    end else if (measure && ring_valid) begin
      // record code and enable bits once per memory, address bits per entry
      length_next = length_reg + {{(POS_BITS - PART_BITS) {1'b0}}, length_part};
      if (segment_first) begin
        seen_next         = 1'b1;
        before_adds_next  = segment_adds_reg || !seen_reg;
        segment_adds_next = entry_new;
      end else if (entry_new) begin
        segment_adds_next = 1'b1;
      end
      if (entry_new) begin
        add_next[ring_memory] = 1'b1;
      end
    end else if (summarize) begin
      length_next = length_reg + {{(POS_BITS - PART_BITS) {1'b0}}, run_part};
    end else if (scan_reg) begin
      scan_count_next  = scan_count_after;
      scan_memory_next = NEXT_MEMORY[scan_memory_reg*MEM_BITS+:MEM_BITS];
      if (scan_end) begin
        scan_next        = 1'b0;
        token_next       = run_token;
        token_count_next = TOKEN_RUN;
      end
    end else if (paced && ring_valid) begin
      if (segment_first) begin
        skipped_next  = !memory_adds;
        record_next   = memory_adds;
        entry_on_next = memory_adds && entry_new;
        if (memory_adds) begin
          token_next       = {{(TOKEN_BITS - 2) {1'b0}}, entry_new, 1'b1};
          token_count_next = TOKEN_TWO;
        end else if (!skipped_reg) begin
          scan_next        = 1'b1;
          scan_memory_next = ring_memory;
          scan_count_next  = {MEM_BITS{1'b1}};
        end
      end else if (record_reg && ring_enable) begin
        entry_on_next    = entry_new;
        token_next       = {{(TOKEN_BITS - 1) {1'b0}}, entry_new};
        token_count_next = TOKEN_ONE;
      end else if (record_reg && entry_on_reg) begin
        token_next       = {{(TOKEN_BITS - 1) {1'b0}}, ring_bit};
        token_count_next = TOKEN_ONE;
      end
    end
  end

  // The scan and token count gate every rotation's end, so they are reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      scan_reg        <= 1'b0;
      token_count_reg <= {TOKEN_COUNT_BITS{1'b0}};
    end else begin
      scan_reg        <= scan_next;
      token_count_reg <= token_count_next;
    end
  end

  // measure, record and datapath state, set by the clear and restart
  // before use
  always @(posedge clk) begin
    add_reg          <= add_next;
    record_reg       <= record_next;
    entry_on_reg     <= entry_on_next;
    skipped_reg      <= skipped_next;
    segment_adds_reg <= segment_adds_next;
    before_adds_reg  <= before_adds_next;
    seen_reg         <= seen_next;
    length_reg       <= length_next;
    token_reg        <= token_next;
    scan_memory_reg  <= scan_memory_next;
    scan_count_reg   <= scan_count_next;
  end

  assign token_bit    = token_reg[0];
  assign token_any    = (token_count_reg != {TOKEN_COUNT_BITS{1'b0}});
  assign busy         = scan_reg;
  assign add_any      = |add_reg;
  assign block_length = length_reg;

endmodule

// =============================================================================
// hb_fuse_decoder.v : fuse block decoder for the reload
// =============================================================================

module hb_fuse_decoder #(
    parameter integer                  MEMORIES       = 16,
    parameter integer                  ROW_BITS       = 10,
    parameter integer                  COL_BITS       = 10,
    parameter         [MEMORIES*4-1:0] MEM_SPARE_ROWS = {16{4'd5}},
    parameter         [MEMORIES*4-1:0] MEM_SPARE_COLS = {16{4'd5}}
) (
    input wire clk,

    // rotation
    input  wire restart,
    input  wire advance,
    output wire chain_bit,
    output wire starved,

    // window
    input  wire bit_first,
    input  wire bit_second,
    input  wire have_first,
    input  wire have_second,
    output wire take_one,
    output wire take_two
);

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer SPARE_FIELD = 4;
  localparam integer LINE_BITS = (ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS;
  localparam integer OFFSET_BITS = $clog2(LINE_BITS + 1);
  localparam integer LEFT_BITS = $clog2(MEM_BITS + 1);
  localparam [MEM_BITS-1:0] MEM_ONE = 1;
  localparam [LEFT_BITS-1:0] LEFT_ONE = 1;
  localparam [OFFSET_BITS-1:0] OFFSET_ONE = 1;

  // ------------------------------------------------------------ chain layout
  function integer rows_of(input integer memory);
    rows_of = {28'd0, MEM_SPARE_ROWS[memory*SPARE_FIELD+:SPARE_FIELD]};
  endfunction

  function integer cols_of(input integer memory);
    cols_of = {28'd0, MEM_SPARE_COLS[memory*SPARE_FIELD+:SPARE_FIELD]};
  endfunction

  // first memory in chain order that has a segment
  function [MEM_BITS-1:0] first_memory(input integer memories);
    integer m;
    begin
      first_memory = {MEM_BITS{1'b0}};
      for (m = 0; m < memories; m = m + 1) begin
        if (rows_of(m) + cols_of(m) > 0) first_memory = m[MEM_BITS-1:0];
      end
    end
  endfunction

  // next memory in chain order that has a segment, item m at [m*MEM_BITS]
  function [MEMORIES*MEM_BITS-1:0] next_table(input integer memories);
    integer m;
    integer j;
    reg [MEM_BITS-1:0] found;
    reg [MEM_BITS-1:0] first;
    begin
      first = first_memory(memories);
      next_table = {MEMORIES * MEM_BITS{1'b0}};
      for (m = 0; m < memories; m = m + 1) begin
        found = first;
        for (j = 0; j < m; j = j + 1) begin
          if (rows_of(j) + cols_of(j) > 0) found = j[MEM_BITS-1:0];
        end
        next_table[m*MEM_BITS+:MEM_BITS] = found;
      end
    end
  endfunction

  localparam [MEM_BITS-1:0] FIRST_MEMORY = first_memory(MEMORIES);
  localparam [MEMORIES*MEM_BITS-1:0] NEXT_MEMORY = next_table(MEMORIES);

  reg [MEM_BITS-1:0] memory_reg;
  reg [MEM_BITS-1:0] memory_next;
  reg row_reg;
  reg row_next;
  reg [2:0] entry_reg;
  reg [2:0] entry_next;
  reg [OFFSET_BITS-1:0] offset_reg;
  reg [OFFSET_BITS-1:0] offset_next;

  wire [SPARE_FIELD-1:0] rows_here = MEM_SPARE_ROWS[memory_reg*SPARE_FIELD+:SPARE_FIELD];
  wire [SPARE_FIELD-1:0] cols_here = MEM_SPARE_COLS[memory_reg*SPARE_FIELD+:SPARE_FIELD];
  wire [MEM_BITS-1:0] memory_after = NEXT_MEMORY[memory_reg*MEM_BITS+:MEM_BITS];
  wire [SPARE_FIELD-1:0] rows_after = MEM_SPARE_ROWS[memory_after*SPARE_FIELD+:SPARE_FIELD];
  wire [OFFSET_BITS-1:0] entry_last = row_reg ? ROW_BITS[OFFSET_BITS-1:0] :
                                                COL_BITS[OFFSET_BITS-1:0];
  wire                   first_has_rows = (MEM_SPARE_ROWS[FIRST_MEMORY*SPARE_FIELD+:SPARE_FIELD] !=
                                         {SPARE_FIELD{1'b0}});
  wire enable_position = (offset_reg == {OFFSET_BITS{1'b0}});
  wire                   segment_first = enable_position && (entry_reg == 3'd0) &&
                                         (row_reg == (rows_here != {SPARE_FIELD{1'b0}}));

  always @* begin
    memory_next = memory_reg;
    row_next    = row_reg;
    entry_next  = entry_reg;
    offset_next = offset_reg;
    if (restart) begin
      memory_next = FIRST_MEMORY;
      row_next    = first_has_rows;
      entry_next  = 3'd0;
      offset_next = {OFFSET_BITS{1'b0}};
    end else if (advance) begin
      if (offset_reg != entry_last) begin
        offset_next = offset_reg + OFFSET_ONE;
      end else begin
        offset_next = {OFFSET_BITS{1'b0}};
        if (row_reg && ({1'b0, entry_reg} + 4'd1 != rows_here)) begin
          entry_next = entry_reg + 3'd1;
        end else if (row_reg && (cols_here != {SPARE_FIELD{1'b0}})) begin
          row_next   = 1'b0;
          entry_next = 3'd0;
        end else if (!row_reg && ({1'b0, entry_reg} + 4'd1 != cols_here)) begin
          entry_next = entry_reg + 3'd1;
        end else begin
          memory_next = memory_after;
          row_next    = (rows_after != {SPARE_FIELD{1'b0}});
          entry_next  = 3'd0;
        end
      end
    end
  end

  // ---------------------------------------------------------------- decode
  // A run code's count bits are taken one per cycle inside the first memory
  // of the run, so at most two bits are taken in a cycle (a record's code
  // bit and its first enable bit). This needs every segment to be longer
  // than MEM_BITS bits, which holds while ROW_BITS and COL_BITS are at least
  // MEM_BITS.
  reg                  record_reg;
  reg                  record_next;
  reg                  entry_on_reg;
  reg                  entry_on_next;
  reg  [LEFT_BITS-1:0] count_left_reg;
  reg  [LEFT_BITS-1:0] count_left_next;
  reg  [ MEM_BITS-1:0] run_left_reg;
  reg  [ MEM_BITS-1:0] run_left_next;
  reg                  bit_reg;
  reg                  bit_next;
  reg                  take_one_comb;
  reg                  take_two_comb;
  reg                  starved_comb;

  wire [ MEM_BITS-1:0] run_shifted;

  generate
    if (MEM_BITS > 1) begin : g_run_wide
      assign run_shifted = {run_left_reg[MEM_BITS-2:0], bit_first};
    end else begin : g_run_narrow
      assign run_shifted = bit_first;
    end
  endgenerate

  always @* begin
    record_next     = record_reg;
    entry_on_next   = entry_on_reg;
    count_left_next = count_left_reg;
    run_left_next   = run_left_reg;
    bit_next        = bit_reg;
    take_one_comb   = 1'b0;
    take_two_comb   = 1'b0;
    starved_comb    = 1'b0;
    if (restart) begin
      record_next     = 1'b0;
      entry_on_next   = 1'b0;
      count_left_next = {LEFT_BITS{1'b0}};
      run_left_next   = {MEM_BITS{1'b0}};
      bit_next        = 1'b0;
    end else if (advance) begin
      bit_next = 1'b0;
      if (segment_first && (run_left_reg != {MEM_BITS{1'b0}})) begin
        // memory inside a run
        record_next   = 1'b0;
        run_left_next = run_left_reg - MEM_ONE;
      end else if (segment_first) begin
        starved_comb = !have_first;
        if (bit_first) begin
          // record code and the first enable bit
          starved_comb  = !have_first || !have_second;
          record_next   = 1'b1;
          entry_on_next = bit_second;
          bit_next      = bit_second;
          take_two_comb = 1'b1;
        end else begin
          // run code, count bits follow
          record_next     = 1'b0;
          count_left_next = MEM_BITS[LEFT_BITS-1:0];
          take_one_comb   = 1'b1;
        end
      end else if (count_left_reg != {LEFT_BITS{1'b0}}) begin
        starved_comb    = !have_first;
        run_left_next   = run_shifted;
        count_left_next = count_left_reg - LEFT_ONE;
        take_one_comb   = 1'b1;
      end else if (record_reg && enable_position) begin
        starved_comb  = !have_first;
        entry_on_next = bit_first;
        bit_next      = bit_first;
        take_one_comb = 1'b1;
      end else if (record_reg && entry_on_reg) begin
        starved_comb  = !have_first;
        bit_next      = bit_first;
        take_one_comb = 1'b1;
      end
    end
  end

  // decoder state, set by the restart of every rotation
  always @(posedge clk) begin
    memory_reg     <= memory_next;
    row_reg        <= row_next;
    entry_reg      <= entry_next;
    offset_reg     <= offset_next;
    record_reg     <= record_next;
    entry_on_reg   <= entry_on_next;
    count_left_reg <= count_left_next;
    run_left_reg   <= run_left_next;
    bit_reg        <= bit_next;
  end

  assign chain_bit = bit_reg;
  assign starved   = starved_comb;
  assign take_one  = take_one_comb;
  assign take_two  = take_two_comb;

endmodule

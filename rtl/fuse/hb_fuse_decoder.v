// =============================================================================
// hb_fuse_decoder.v : fuse block decoder for the reload
// =============================================================================

module hb_fuse_decoder #(
    parameter integer MEMORIES = 16
) (
    input wire clk,

    // rotation; the bit for a chain position is formed in its shift cycle
    input  wire restart,
    input  wire advance,
    input  wire enable_position,
    input  wire segment_first,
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
  localparam integer LEFT_BITS = $clog2(MEM_BITS + 1);
  localparam [MEM_BITS-1:0] MEM_ONE = 1;
  localparam [LEFT_BITS-1:0] LEFT_ONE = 1;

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
  reg                  bit_comb;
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
    bit_comb        = 1'b0;
    take_one_comb   = 1'b0;
    take_two_comb   = 1'b0;
    starved_comb    = 1'b0;
    if (restart) begin
      record_next     = 1'b0;
      entry_on_next   = 1'b0;
      count_left_next = {LEFT_BITS{1'b0}};
      run_left_next   = {MEM_BITS{1'b0}};
    end else if (advance) begin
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
          bit_comb      = bit_second;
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
        bit_comb      = bit_first;
        take_one_comb = 1'b1;
      end else if (record_reg && entry_on_reg) begin
        starved_comb  = !have_first;
        bit_comb      = bit_first;
        take_one_comb = 1'b1;
      end
    end
  end

  // decoder state, set by the restart of every rotation
  always @(posedge clk) begin
    record_reg     <= record_next;
    entry_on_reg   <= entry_on_next;
    count_left_reg <= count_left_next;
    run_left_reg   <= run_left_next;
  end

  assign chain_bit = bit_comb;
  assign starved   = starved_comb;
  assign take_one  = take_one_comb;
  assign take_two  = take_two_comb;

endmodule

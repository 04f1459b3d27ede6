// =============================================================================
// hb_ra_comb.v : ascending fixed-weight assignment generator
// =============================================================================

module hb_ra_comb #(
    parameter integer SLOTS = 10,
    parameter integer ONES  = 5
) (
    input wire clk,
    input wire rst_n,

    input  wire             comb_advance,
    output wire [SLOTS-1:0] comb,
    output wire             comb_last
);

  localparam integer SHIFT_BITS = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam [SLOTS-1:0] ALL_ONES = {SLOTS{1'b1}};
  localparam [SLOTS-1:0] FIRST = ~(ALL_ONES << ONES);
  localparam [SLOTS-1:0] FINAL = FIRST << (SLOTS - ONES);

  reg     [     SLOTS-1:0] comb_reg;
  reg     [     SLOTS-1:0] comb_next;

  // ------------------------------------------------------------ next in order
  // Gosper's step. The run of ones above the lowest set bit moves up by one
  // and the rest of the run returns to the bottom, which is a right shift by
  // the trailing-zero count instead of a divide by the lowest bit.
  reg     [     SLOTS-1:0] lowest;
  reg     [     SLOTS-1:0] ripple;
  reg     [     SLOTS-1:0] moved;
  reg     [SHIFT_BITS-1:0] trailing;
  reg     [     SLOTS-1:0] successor;
  integer                  bit_index;

  always @* begin
    lowest = comb_reg & (~comb_reg + {{(SLOTS - 1) {1'b0}}, 1'b1});
    ripple = comb_reg + lowest;
    moved = (comb_reg ^ ripple) >> 2;

    trailing = {SHIFT_BITS{1'b0}};
    for (bit_index = SLOTS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (comb_reg[bit_index]) begin
        trailing = bit_index[SHIFT_BITS-1:0];
      end
    end

    successor = ripple | (moved >> trailing);
  end

  // ------------------------------------------------------------ register
  // The generator rests on the first assignment, so the first evaluation can
  // start in the cycle of the start pulse.
  always @* begin
    if (comb_advance && (comb_reg != FINAL)) begin
      comb_next = successor;
    end else begin
      comb_next = FIRST;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      comb_reg <= FIRST;
    end else begin
      comb_reg <= comb_next;
    end
  end

  assign comb      = comb_reg;
  assign comb_last = (comb_reg == FINAL);

endmodule

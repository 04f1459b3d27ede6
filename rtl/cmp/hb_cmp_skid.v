// =============================================================================
// hb_cmp_skid.v : failing-word skid buffer and stall control
// =============================================================================

module hb_cmp_skid #(
    parameter integer DEPTH     = 5,
    parameter integer DATA_BITS = 143
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    // slot accounting
    input  wire                       reserve,
    input  wire                       claim,
    output wire                       stall,
    // compare side
    input  wire                       s_valid,
    input  wire [      DATA_BITS-1:0] s_data,
    // extraction side
    output wire                       m_valid,
    output wire [      DATA_BITS-1:0] m_data,
    input  wire                       m_ready,
    // status
    output wire [$clog2(DEPTH+1)-1:0] count,
    output wire [$clog2(DEPTH+1)-1:0] reserved,
    output wire                       busy_next
);

  localparam integer COUNTER_BITS = $clog2(DEPTH + 1);
  localparam integer WIDE_BITS = COUNTER_BITS + 2;
  localparam [WIDE_BITS-1:0] DEPTH_WIDE = DEPTH[WIDE_BITS-1:0];
  localparam [COUNTER_BITS-1:0] DEPTH_COUNT = DEPTH[COUNTER_BITS-1:0];

  integer                       k;

  // ------------------------------------------------------------- registers
  reg     [          DEPTH-1:0] write_ptr_reg;
  reg     [          DEPTH-1:0] write_ptr_next;
  reg     [          DEPTH-1:0] write_enable_reg;
  reg     [          DEPTH-1:0] write_enable_next;
  reg     [          DEPTH-1:0] write_hold_reg;
  reg     [          DEPTH-1:0] read_ptr_reg;
  reg     [          DEPTH-1:0] read_ptr_next;
  reg     [          DEPTH-1:0] head_select_reg;
  reg     [          DEPTH-1:0] head_select_next;
  reg                           empty_reg;
  reg                           empty_next;
  reg     [   COUNTER_BITS-1:0] count_reg;
  reg     [   COUNTER_BITS-1:0] count_next;
  reg     [   COUNTER_BITS-1:0] reserved_reg;
  reg     [   COUNTER_BITS-1:0] reserved_next;
  reg     [      WIDE_BITS-1:0] reserved_sum;
  reg                           stall_reg;
  reg                           stall_next;

  wire    [DEPTH*DATA_BITS-1:0] entries;
  reg     [      DATA_BITS-1:0] head;

  // ------------------------------------------------------------- handshake
  // The buffer falls through when empty, so a word goes straight from the
  // compare logic to extraction whenever extraction can take it.
  wire                          empty = empty_reg;
  wire                          taken = m_valid & m_ready;
  wire                          pop = taken & ~empty;
  wire                          push = s_valid & ~(empty & m_ready);
  wire                          release_slot = claim & ~s_valid;

  assign m_valid = ~empty | s_valid;
  assign m_data  = head;

  // ------------------------------------------------------------- storage
  // The entry under the write pointer is free unless the buffer is full, so
  // it takes every word from compare and a push only moves the pointer. The
  // enables come straight from flops to keep the late fail decision off them.
  // Each enable has its complement in a flop of its own, so an entry bit
  // takes one AND-OR instead of an enable mux.
  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      reg [DATA_BITS-1:0] entry_reg;
      always @(posedge clk) begin
        entry_reg <= ({DATA_BITS{write_hold_reg[e]}} & entry_reg) |
            ({DATA_BITS{write_enable_reg[e]}} & s_data);
      end
      assign entries[e*DATA_BITS+:DATA_BITS] = entry_reg;
    end
  endgenerate

  // The head and the pass-through share one AND-OR on registered one-hot
  // selects, so no select is decoded from the count in the data path.
  always @* begin
    head = {DATA_BITS{empty_reg}} & s_data;
    for (k = 0; k < DEPTH; k = k + 1) begin
      head = head | ({DATA_BITS{head_select_reg[k]}} & entries[k*DATA_BITS+:DATA_BITS]);
    end
  end

  // ------------------------------------------------------------- pointers
  always @* begin
    write_ptr_next = push ? {write_ptr_reg[DEPTH-2:0], write_ptr_reg[DEPTH-1]} : write_ptr_reg;
    read_ptr_next = pop ? {read_ptr_reg[DEPTH-2:0], read_ptr_reg[DEPTH-1]} : read_ptr_reg;
    count_next     = count_reg + {{(COUNTER_BITS - 1) {1'b0}}, push} -
        {{(COUNTER_BITS - 1) {1'b0}}, pop};

    // Slots held: reads claimed at transfer and still upstream, plus the
    // words stored here. A claim ends when its word is dropped at compare or
    // leaves for extraction.
    reserved_sum = {2'b00, reserved_reg} + {{(WIDE_BITS - 1) {1'b0}}, reserve} -
        {{(WIDE_BITS - 1) {1'b0}}, release_slot} - {{(WIDE_BITS - 1) {1'b0}}, taken};
    reserved_next = reserved_sum[COUNTER_BITS-1:0];
    stall_next = (reserved_sum >= DEPTH_WIDE);

    if (flush) begin
      write_ptr_next = {{(DEPTH - 1) {1'b0}}, 1'b1};
      read_ptr_next  = {{(DEPTH - 1) {1'b0}}, 1'b1};
      count_next     = {COUNTER_BITS{1'b0}};
      reserved_next  = {COUNTER_BITS{1'b0}};
      stall_next     = 1'b0;
    end

    write_enable_next = (count_next == DEPTH_COUNT) ? {DEPTH{1'b0}} : write_ptr_next;
    empty_next = (count_next == {COUNTER_BITS{1'b0}});
    head_select_next = empty_next ? {DEPTH{1'b0}} : read_ptr_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg    <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      write_enable_reg <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      write_hold_reg   <= {{(DEPTH - 1) {1'b1}}, 1'b0};
      read_ptr_reg     <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      head_select_reg  <= {DEPTH{1'b0}};
      empty_reg        <= 1'b1;
      count_reg        <= {COUNTER_BITS{1'b0}};
      reserved_reg     <= {COUNTER_BITS{1'b0}};
      stall_reg        <= 1'b0;
    end else begin
      write_ptr_reg    <= write_ptr_next;
      write_enable_reg <= write_enable_next;
      write_hold_reg   <= ~write_enable_next;
      read_ptr_reg     <= read_ptr_next;
      head_select_reg  <= head_select_next;
      empty_reg        <= empty_next;
      count_reg        <= count_next;
      reserved_reg     <= reserved_next;
      stall_reg        <= stall_next;
    end
  end

  assign stall     = stall_reg;
  assign count     = count_reg;
  assign reserved  = reserved_reg;
  assign busy_next = ~empty_next;

endmodule

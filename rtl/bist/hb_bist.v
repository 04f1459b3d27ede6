// =============================================================================
// hb_bist.v : microcoded march sequencer
// =============================================================================

module hb_bist #(
    // The spare maxima and the word widths are part of the common parameter
    // set but are not needed by the sequencer.
    // verilator lint_off UNUSEDPARAM
    parameter integer                   SPARE_ROWS     = 5,
    parameter integer                   SPARE_COLS     = 5,
    // verilator lint_on UNUSEDPARAM
    parameter integer                   MEMORIES       = 16,
    parameter integer                   ROW_BITS       = 10,
    parameter         [MEMORIES*16-1:0] MEM_ROWS       = {MEMORIES{16'd1024}},
    parameter         [ MEMORIES*4-1:0] MEM_MUX_LOG2   = {MEMORIES{4'd4}},
    // verilator lint_off UNUSEDPARAM
    parameter         [ MEMORIES*8-1:0] MEM_WIDTH      = {MEMORIES{8'd64}},
    // verilator lint_on UNUSEDPARAM
    parameter         [ MEMORIES*4-1:0] MEM_SPARE_ROWS = {MEMORIES{4'd5}},
    parameter         [ MEMORIES*4-1:0] MEM_SPARE_COLS = {MEMORIES{4'd5}}
) (
    input wire clk,
    input wire rst_n,

    // control
    input  wire                                               bist_start,
    input  wire                                               bist_array,
    input  wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] bist_memory,
    input  wire                                               bist_order,
    input  wire [                                        1:0] bist_background,
    input  wire [                                  16*16-1:0] bist_mcode,
    input  wire                                               bist_abort,
    output wire                                               bist_done,
    output wire                                               bist_last_issue,

    // operation stream
    output wire                                               m_op_valid,
    input  wire                                               m_op_stall,
    output wire                                               m_op_write,
    output wire                                               m_op_invert,
    output wire [                               ROW_BITS-1:0] m_op_row,
    output wire [                                        3:0] m_op_mux,
    output wire                                               m_op_spare_row,
    output wire                                               m_op_spare_col,
    output wire [                                        1:0] m_op_phase,
    output wire [                                        1:0] m_op_background,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] m_op_memory,
    output wire                                               m_op_last
);

  // Shared codes, most of them unused here.
  // verilator lint_off UNUSEDPARAM
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer OPS_BITS = HB_MCODE_BITS - MC_OPS_LSB;
  localparam integer OP_BITS = 3;
  localparam integer FETCH_BITS = 5;  // element index, 16 is past the end
  localparam integer ELEMENT_BITS = 1 + 1 + OP_BITS + OPS_BITS;
  localparam [OP_BITS-1:0] COUNT_END = 3'd0;
  localparam [OP_BITS-1:0] COUNT_SATURATED = 3'd7;
  localparam [OP_BITS-1:0] OP_MAX = 3'd5;
  localparam [FETCH_BITS-1:0] FETCH_PHASE_START = 5'd2;
  localparam integer START_BITS = 1 + 1 + ROW_BITS + HB_MUX_BITS + 1;

  // ------------------------------------------------------------ element decode
  // {exists, down, index of the last operation, operation bits}
  function [ELEMENT_BITS-1:0] decode_element;
    input [HB_MCODE_BITS-1:0] word;
    reg [OP_BITS-1:0] count;
    reg [OP_BITS-1:0] final_op;
    begin
      count = word[MC_COUNT_LSB+:OP_BITS];
      final_op = (count == COUNT_SATURATED) ? OP_MAX : count - 1'b1;
      decode_element = {count != COUNT_END, word[MC_DOWN], final_op, word[MC_OPS_LSB+:OPS_BITS]};
    end
  endfunction

  // ------------------------------------------------------------- first address
  // {spare_row, spare_col, row, mux, row at its end} of the first address of
  // an element of the given phase and direction
  function [START_BITS-1:0] first_address;
    input [1:0] phase;
    input down;
    input [ROW_BITS-1:0] rows_last;
    input rows_one;
    input [ROW_BITS-1:0] spare_last;
    input spare_one;
    input spare_zero;
    input [HB_MUX_BITS-1:0] mask;
    reg crossing;
    begin
      crossing = down & ~spare_zero;
      case (phase)
        PHASE_SPARE_ROW:
        first_address = {
          1'b1,
          1'b0,
          down ? spare_last : {ROW_BITS{1'b0}},
          down ? mask : {HB_MUX_BITS{1'b0}},
          spare_one
        };
        PHASE_SPARE_COL:
        first_address = {
          crossing,
          1'b1,
          down ? (crossing ? spare_last : rows_last) : {ROW_BITS{1'b0}},
          {HB_MUX_BITS{1'b0}},
          crossing ? spare_one : rows_one
        };
        default:
        first_address = {
          1'b0,
          1'b0,
          down ? rows_last : {ROW_BITS{1'b0}},
          down ? mask : {HB_MUX_BITS{1'b0}},
          rows_one
        };
      endcase
    end
  endfunction

  // ------------------------------------------------------------ geometry table
  // {rows - 1, rows - 2, rows = 1, Sr - 1, Sr - 2, Sr = 1, Sr = 0, Sc = 0, CM - 1}
  localparam integer GEOMETRY_BITS = 4 * ROW_BITS + 4 + HB_MUX_BITS;

  wire [MEMORIES*GEOMETRY_BITS-1:0] geometry_table;

  genvar g;
  generate
    for (g = 0; g < MEMORIES; g = g + 1) begin : g_geometry
      localparam [15:0] ROWS = MEM_ROWS[16*g+:16];
      localparam [15:0] SPARES = {12'd0, MEM_SPARE_ROWS[4*g+:4]};
      localparam [15:0] ROWS_LAST = ROWS - 16'd1;
      localparam [15:0] ROWS_PENULT = ROWS - 16'd2;
      localparam [15:0] SPARE_LAST = SPARES - 16'd1;
      localparam [15:0] SPARE_PENULT = SPARES - 16'd2;
      localparam [15:0] MASK = (16'd1 << MEM_MUX_LOG2[4*g+:4]) - 16'd1;

      assign geometry_table[g*GEOMETRY_BITS+:GEOMETRY_BITS] = {
        ROWS_LAST[ROW_BITS-1:0],
        ROWS_PENULT[ROW_BITS-1:0],
        ROWS == 16'd1,
        SPARE_LAST[ROW_BITS-1:0],
        SPARE_PENULT[ROW_BITS-1:0],
        SPARES == 16'd1,
        SPARES == 16'd0,
        MEM_SPARE_COLS[4*g+:4] == 4'd0,
        MASK[HB_MUX_BITS-1:0]
      };
    end
  endgenerate

  reg     [GEOMETRY_BITS-1:0] geometry;
  integer                     m;

  always @* begin
    geometry = {GEOMETRY_BITS{1'b0}};
    for (m = 0; m < MEMORIES; m = m + 1) begin
      if (bist_memory == m[MEM_BITS-1:0]) begin
        geometry = geometry_table[m*GEOMETRY_BITS+:GEOMETRY_BITS];
      end
    end
  end

  // --------------------------------------------------------- session registers
  reg                         launch_reg;
  reg                         done_reg;
  reg                         array_reg;
  reg                         order_reg;
  reg     [              1:0] background_reg;
  reg     [     MEM_BITS-1:0] memory_reg;
  reg     [     ROW_BITS-1:0] rows_last_reg;
  reg     [     ROW_BITS-1:0] rows_penult_reg;
  reg                         rows_one_reg;
  reg     [     ROW_BITS-1:0] spare_last_reg;
  reg     [     ROW_BITS-1:0] spare_penult_reg;
  reg                         spare_one_reg;
  reg                         spare_zero_reg;
  reg                         cols_zero_reg;
  reg     [  HB_MUX_BITS-1:0] mask_reg;

  // ------------------------------------------------------- operation registers
  reg                         valid_reg;
  reg                         write_reg;
  reg                         invert_reg;
  reg     [     ROW_BITS-1:0] row_reg;
  reg     [  HB_MUX_BITS-1:0] mux_reg;
  reg                         spare_row_reg;
  reg                         spare_col_reg;
  reg     [              1:0] phase_reg;
  reg                         last_reg;

  // --------------------------------------------------------- element registers
  reg                         row_end_reg;
  reg     [      OP_BITS-1:0] op_index_reg;
  reg     [      OP_BITS-1:0] op_final_reg;
  reg     [     OPS_BITS-1:0] ops_reg;
  reg                         down_reg;
  reg                         next_exists_reg;
  reg                         next_down_reg;
  reg     [      OP_BITS-1:0] next_final_reg;
  reg     [     OPS_BITS-1:0] next_ops_reg;
  reg     [   FETCH_BITS-1:0] fetch_reg;

  reg                         launch_next;
  reg                         done_next;
  reg                         valid_next;
  reg                         write_next;
  reg                         invert_next;
  reg     [     ROW_BITS-1:0] row_next;
  reg     [  HB_MUX_BITS-1:0] mux_next;
  reg                         spare_row_next;
  reg                         spare_col_next;
  reg     [              1:0] phase_next;
  reg                         last_next;
  reg                         row_end_next;
  reg     [      OP_BITS-1:0] op_index_next;
  reg     [      OP_BITS-1:0] op_final_next;
  reg     [     OPS_BITS-1:0] ops_next;
  reg                         down_next;
  reg                         next_exists_next;
  reg                         next_down_next;
  reg     [      OP_BITS-1:0] next_final_next;
  reg     [     OPS_BITS-1:0] next_ops_next;
  reg     [   FETCH_BITS-1:0] fetch_next;

  // ----------------------------------------------------------------- handshake
  wire                        busy = launch_reg | valid_reg;
  wire                        start_accept = bist_start & ~busy & ~bist_abort;
  wire                        abort_accept = bist_abort & (busy | bist_start);
  wire                        advance = valid_reg & ~m_op_stall;

  // ------------------------------------------------------------- element fetch
  reg     [HB_MCODE_BITS-1:0] fetch_word;
  integer                     e;

  always @* begin
    fetch_word = {HB_MCODE_BITS{1'b0}};
    for (e = 0; e < HB_MCODE_WORDS; e = e + 1) begin
      if (fetch_reg == e[FETCH_BITS-1:0]) begin
        fetch_word = bist_mcode[HB_MCODE_BITS*e+:HB_MCODE_BITS];
      end
    end
  end

  wire [ELEMENT_BITS-1:0] fetched = decode_element(fetch_word);
  wire [ELEMENT_BITS-1:0] element_first = decode_element(bist_mcode[0+:HB_MCODE_BITS]);
  wire [ELEMENT_BITS-1:0] element_second = decode_element(bist_mcode[HB_MCODE_BITS+:HB_MCODE_BITS]);

  wire first_exists = element_first[ELEMENT_BITS-1];
  wire first_down = element_first[ELEMENT_BITS-2];
  wire [OP_BITS-1:0] first_final = element_first[OPS_BITS+:OP_BITS];
  wire [OPS_BITS-1:0] first_ops = element_first[OPS_BITS-1:0];

  // ---------------------------------------------------------- current position
  wire [HB_MUX_BITS-1:0] mask_now = spare_col_reg ? {HB_MUX_BITS{1'b0}} : mask_reg;
  wire mux_end = down_reg ? (mux_reg == {HB_MUX_BITS{1'b0}}) : (mux_reg == mask_now);
  wire op_end = op_index_reg == op_final_reg;
  wire segment_end = row_end_reg & mux_end;
  wire two_segments = (phase_reg == PHASE_SPARE_COL) & ~spare_zero_reg;
  wire segment_final = ~two_segments | (down_reg ? ~spare_row_reg : spare_row_reg);
  wire more_phases = (phase_reg == PHASE_SPARE_ROW) & ~cols_zero_reg;

  // -------------------------------------------------------------- address step
  wire [ROW_BITS-1:0] segment_rows_last = spare_row_reg ? spare_last_reg : rows_last_reg;
  wire segment_row_one = spare_row_reg ? spare_one_reg : rows_one_reg;
  wire [ROW_BITS-1:0] row_penult = down_reg ? {{(ROW_BITS - 1) {1'b0}}, 1'b1} :
      (spare_row_reg ? spare_penult_reg : rows_penult_reg);
  wire row_end_step = row_reg == row_penult;
  wire [ROW_BITS-1:0] row_step = down_reg ? row_reg - 1'b1 : row_reg + 1'b1;
  wire [HB_MUX_BITS-1:0] mux_step = down_reg ? mux_reg - 1'b1 : mux_reg + 1'b1;
  wire [ROW_BITS-1:0] row_wrap = down_reg ? segment_rows_last : {ROW_BITS{1'b0}};
  wire [HB_MUX_BITS-1:0] mux_wrap = down_reg ? mask_now : {HB_MUX_BITS{1'b0}};

  // -------------------------------------------------- phase and element starts
  wire [1:0] first_phase = array_reg ? PHASE_ARRAY :
      (spare_zero_reg ? PHASE_SPARE_COL : PHASE_SPARE_ROW);
  wire nothing_to_do = ~first_exists | (~array_reg & spare_zero_reg & cols_zero_reg);
  wire [1:0] load_phase = launch_reg ? first_phase : PHASE_SPARE_COL;

  wire [START_BITS-1:0] phase_start = first_address(
      load_phase,
      first_down,
      rows_last_reg,
      rows_one_reg,
      spare_last_reg,
      spare_one_reg,
      spare_zero_reg,
      mask_reg
  );
  wire [START_BITS-1:0] element_start = first_address(
      phase_reg,
      next_down_reg,
      rows_last_reg,
      rows_one_reg,
      spare_last_reg,
      spare_one_reg,
      spare_zero_reg,
      mask_reg
  );

  // ------------------------------------------------------------ next operation
  reg [HB_MUX_BITS-1:0] mask_next;
  reg mux_end_next;
  reg segment_final_next;

  always @* begin
    launch_next      = launch_reg;
    done_next        = 1'b0;
    valid_next       = valid_reg;
    write_next       = write_reg;
    invert_next      = invert_reg;
    row_next         = row_reg;
    mux_next         = mux_reg;
    spare_row_next   = spare_row_reg;
    spare_col_next   = spare_col_reg;
    phase_next       = phase_reg;
    row_end_next     = row_end_reg;
    op_index_next    = op_index_reg;
    op_final_next    = op_final_reg;
    ops_next         = ops_reg;
    down_next        = down_reg;
    next_exists_next = next_exists_reg;
    next_down_next   = next_down_reg;
    next_final_next  = next_final_reg;
    next_ops_next    = next_ops_reg;
    fetch_next       = fetch_reg;

    if (start_accept) begin
      launch_next = 1'b1;
    end

    if (launch_reg | (advance & last_reg & more_phases)) begin
      // phase start
      launch_next = 1'b0;
      if (launch_reg & nothing_to_do) begin
        done_next = 1'b1;
      end else begin
        valid_next = 1'b1;
        phase_next = load_phase;
        {spare_row_next, spare_col_next, row_next, mux_next, row_end_next} = phase_start;
        op_index_next = {OP_BITS{1'b0}};
        op_final_next = first_final;
        ops_next = first_ops;
        down_next = first_down;
        {next_exists_next, next_down_next, next_final_next, next_ops_next} = element_second;
        fetch_next = FETCH_PHASE_START;
        {invert_next, write_next} = first_ops[1:0];
      end
    end else if (advance & last_reg) begin
      // session end
      valid_next = 1'b0;
      done_next  = 1'b1;
    end else if (advance & ~op_end) begin
      // next operation at the same address
      op_index_next = op_index_reg + 1'b1;
      {invert_next, write_next} = ops_reg[2*op_index_next+:2];
    end else if (advance) begin
      op_index_next = {OP_BITS{1'b0}};
      {invert_next, write_next} = ops_reg[1:0];
      if (~segment_end) begin
        // next address of the segment
        if (~order_reg) begin
          if (~row_end_reg) begin
            row_next     = row_step;
            row_end_next = row_end_step;
          end else begin
            row_next     = row_wrap;
            row_end_next = segment_row_one;
            mux_next     = mux_step;
          end
        end else begin
          if (~mux_end) begin
            mux_next = mux_step;
          end else begin
            mux_next     = mux_wrap;
            row_next     = row_step;
            row_end_next = row_end_step;
          end
        end
      end else if (~segment_final) begin
        // between main and crossing rows of the spare-column phase
        spare_row_next = ~down_reg;
        row_next       = down_reg ? rows_last_reg : {ROW_BITS{1'b0}};
        row_end_next   = down_reg ? rows_one_reg : spare_one_reg;
      end else begin
        // next element
        {spare_row_next, spare_col_next, row_next, mux_next, row_end_next} = element_start;
        op_final_next = next_final_reg;
        ops_next = next_ops_reg;
        down_next = next_down_reg;
        {invert_next, write_next} = next_ops_reg[1:0];
        {next_exists_next, next_down_next, next_final_next, next_ops_next} = fetched;
        fetch_next = fetch_reg + 1'b1;
      end
    end

    if (abort_accept) begin
      launch_next = 1'b0;
      valid_next  = 1'b0;
      done_next   = 1'b1;
    end

    // last operation of the phase, looked up one operation ahead
    mask_next = spare_col_next ? {HB_MUX_BITS{1'b0}} : mask_reg;
    mux_end_next = down_next ? (mux_next == {HB_MUX_BITS{1'b0}}) : (mux_next == mask_next);
    segment_final_next = ~((phase_next == PHASE_SPARE_COL) & ~spare_zero_reg) |
        (down_next ? ~spare_row_next : spare_row_next);
    last_next = valid_next & (op_index_next == op_final_next) & row_end_next & mux_end_next &
        segment_final_next & ~next_exists_next;
  end

  // ----------------------------------------------------------------- registers
  always @(posedge clk) begin
    if (!rst_n) begin
      launch_reg <= 1'b0;
      done_reg   <= 1'b0;
      valid_reg  <= 1'b0;
    end else begin
      launch_reg <= launch_next;
      done_reg   <= done_next;
      valid_reg  <= valid_next;
    end
  end

  // session settings, taken at the start and used only while busy
  always @(posedge clk) begin
    if (start_accept) begin
      array_reg <= bist_array;
      order_reg <= bist_order;
      background_reg <= bist_background;
      memory_reg <= bist_memory;
      {rows_last_reg, rows_penult_reg, rows_one_reg, spare_last_reg, spare_penult_reg,
       spare_one_reg, spare_zero_reg, cols_zero_reg, mask_reg} <= geometry;
    end
  end

  // Operation and element fields, loaded at every phase start and read only
  // with m_op_valid. The last flag is formed with valid_next, so it is low
  // whenever m_op_valid is.
  always @(posedge clk) begin
    write_reg       <= write_next;
    invert_reg      <= invert_next;
    row_reg         <= row_next;
    mux_reg         <= mux_next;
    spare_row_reg   <= spare_row_next;
    spare_col_reg   <= spare_col_next;
    phase_reg       <= phase_next;
    last_reg        <= last_next;
    row_end_reg     <= row_end_next;
    op_index_reg    <= op_index_next;
    op_final_reg    <= op_final_next;
    ops_reg         <= ops_next;
    down_reg        <= down_next;
    next_exists_reg <= next_exists_next;
    next_down_reg   <= next_down_next;
    next_final_reg  <= next_final_next;
    next_ops_reg    <= next_ops_next;
    fetch_reg       <= fetch_next;
  end

  // ------------------------------------------------------------ last transfer
  // Registered one cycle late so that the stall does not run on into hb_csr.
  reg last_issue_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_issue_reg <= 1'b0;
    end else begin
      last_issue_reg <= valid_reg & last_reg & ~m_op_stall & (phase_reg == PHASE_ARRAY);
    end
  end

  // ------------------------------------------------------------------- outputs
  assign bist_done       = done_reg;
  assign m_op_valid      = valid_reg;
  assign m_op_write      = write_reg;
  assign m_op_invert     = invert_reg;
  assign m_op_row        = row_reg;
  assign m_op_mux        = mux_reg;
  assign m_op_spare_row  = spare_row_reg;
  assign m_op_spare_col  = spare_col_reg;
  assign m_op_phase      = phase_reg;
  assign m_op_background = background_reg;
  assign m_op_memory     = memory_reg;
  assign m_op_last       = last_reg;

  assign bist_last_issue = last_issue_reg;

endmodule

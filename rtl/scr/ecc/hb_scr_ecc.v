// =============================================================================
// hb_scr_ecc.v : read result pipeline and SEC-DED classification
// =============================================================================

module hb_scr_ecc #(
    parameter integer                  MEMORIES       = 16,
    parameter integer                  ROW_BITS       = 10,
    parameter integer                  COL_BITS       = 10,
    parameter integer                  WORD_BITS      = 128,
    parameter         [MEMORIES*4-1:0] MEM_MUX_LOG2   = {16{4'd2}},
    parameter         [MEMORIES*8-1:0] MEM_WIDTH      = {16{8'd128}},
    parameter         [  MEMORIES-1:0] MEM_INTERLEAVE = {16{1'b0}}
) (
    input wire clk,
    input wire rst_n,

    // access taken this cycle
    input wire                                               acc_taken,
    input wire                                               acc_write,
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] acc_memory,
    input wire [                               ROW_BITS+3:0] acc_addr,
    input wire [                                        2:0] acc_tag,
    input wire                                               acc_spare_row,
    input wire                                               acc_spare_col,

    // macro read data
    input wire [MEMORIES*WORD_BITS-1:0] s_mem_rdata,

    // raw result, three cycles after the read
    output wire                                               raw_valid,
    output wire [                                        2:0] raw_tag,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] raw_memory,
    output wire [                               ROW_BITS+3:0] raw_addr,
    output wire                                               raw_spare_row,
    output wire                                               raw_spare_col,
    output wire [                              WORD_BITS-1:0] raw_word,

    // classified result, six cycles after the read
    output wire                                               ecc_valid,
    output wire [                                        2:0] ecc_tag,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] ecc_memory,
    output wire [                               ROW_BITS+3:0] ecc_addr,
    output wire                                               ecc_spare_row,
    output wire                                               ecc_spare_col,
    output wire [                              WORD_BITS-1:0] ecc_word,
    output wire [                              WORD_BITS-1:0] ecc_fixed,
    output wire [                                        1:0] ecc_class,
    output wire [                                        6:0] ecc_bit,
    output wire [                               COL_BITS-1:0] ecc_column
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_scr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer ADDR_BITS = ROW_BITS + SCR_MUX_BITS;
  localparam integer META_BITS = SCR_TAG_BITS + MEM_BITS + ADDR_BITS + 2;

  // ------------------------------------------------------------ codes
  function integer width_of;
    input integer memory;
    begin
      width_of = {24'd0, MEM_WIDTH[memory*8+:8]};
    end
  endfunction

  // index of the first memory with the same width
  function integer code_of;
    input integer memory;
    integer other;
    begin
      code_of = memory;
      for (other = MEMORIES - 1; other >= 0; other = other - 1) begin
        if (other < memory && width_of(other) == width_of(memory)) begin
          code_of = other;
        end
      end
    end
  endfunction

  // column offset of mux select s and bit shift of memory m
  function [MEMORIES*16*COL_BITS-1:0] base_table;
    input integer unused;
    integer memory;
    integer select;
    // Bases stay below the column count, so the upper bits are never used.
    // verilator lint_off UNUSEDSIGNAL
    reg [31:0] base;
    // verilator lint_on UNUSEDSIGNAL
    begin
      base_table = {(MEMORIES * 16 * COL_BITS) {1'b0}};
      for (memory = 0; memory < MEMORIES; memory = memory + 1) begin
        for (select = 0; select < 16; select = select + 1) begin
          base = MEM_INTERLEAVE[memory] ? select : select * width_of(memory);
          base_table[(memory*16+select)*COL_BITS+:COL_BITS] = base[COL_BITS-1:0];
        end
      end
    end
  endfunction

  function [MEMORIES*4-1:0] shift_table;
    input integer unused;
    integer memory;
    begin
      for (memory = 0; memory < MEMORIES; memory = memory + 1) begin
        shift_table[memory*4+:4] = MEM_INTERLEAVE[memory] ? MEM_MUX_LOG2[memory*4+:4] : 4'd0;
      end
    end
  endfunction

  localparam [MEMORIES*16*COL_BITS-1:0] BASE_TABLE = base_table(0);
  localparam [MEMORIES*4-1:0] SHIFT_TABLE = shift_table(0);

  // ------------------------------------------------------------ read tracking
  reg                  valid_1_reg;
  reg                  valid_2_reg;
  reg                  valid_3_reg;
  reg                  valid_4_reg;
  reg                  valid_5_reg;
  reg                  valid_6_reg;
  reg  [META_BITS-1:0] meta_1_reg;
  reg  [META_BITS-1:0] meta_2_reg;
  reg  [META_BITS-1:0] meta_3_reg;
  reg  [META_BITS-1:0] meta_4_reg;
  reg  [META_BITS-1:0] meta_5_reg;
  reg  [META_BITS-1:0] meta_6_reg;

  wire                 read_taken = acc_taken && !acc_write;
  wire [META_BITS-1:0] meta_0 = {acc_tag, acc_memory, acc_addr, acc_spare_row, acc_spare_col};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_1_reg <= 1'b0;
      valid_2_reg <= 1'b0;
      valid_3_reg <= 1'b0;
      valid_4_reg <= 1'b0;
      valid_5_reg <= 1'b0;
      valid_6_reg <= 1'b0;
    end else begin
      valid_1_reg <= read_taken;
      valid_2_reg <= valid_1_reg;
      valid_3_reg <= valid_2_reg;
      valid_4_reg <= valid_3_reg;
      valid_5_reg <= valid_4_reg;
      valid_6_reg <= valid_5_reg;
    end
  end

  always @(posedge clk) begin
    meta_1_reg <= meta_0;
    meta_2_reg <= meta_1_reg;
    meta_3_reg <= meta_2_reg;
    meta_4_reg <= meta_3_reg;
    meta_5_reg <= meta_4_reg;
    meta_6_reg <= meta_5_reg;
  end

  wire [MEM_BITS-1:0] memory_2 = meta_2_reg[ADDR_BITS+2+:MEM_BITS];
  wire [MEM_BITS-1:0] memory_3 = meta_3_reg[ADDR_BITS+2+:MEM_BITS];
  wire [MEM_BITS-1:0] memory_4 = meta_4_reg[ADDR_BITS+2+:MEM_BITS];
  wire [SCR_MUX_BITS-1:0] select_3 = meta_3_reg[2+:SCR_MUX_BITS];

  // ------------------------------------------------------------ read data select
  // Bits above the memory's width are forced to 0 here, so the select has no
  // logic for them and every later stage sees a clean word.
  reg [WORD_BITS-1:0] selected;
  integer memory;

  always @* begin
    selected = {WORD_BITS{1'b0}};
    for (memory = 0; memory < MEMORIES; memory = memory + 1) begin
      selected = selected | (s_mem_rdata[memory*WORD_BITS+:WORD_BITS]
                 & ({WORD_BITS{1'b1}} >> (WORD_BITS - width_of(memory))) &
          {WORD_BITS{memory_2 == memory[MEM_BITS-1:0]}});
    end
  end

  reg [WORD_BITS-1:0] word_3_reg;
  reg [WORD_BITS-1:0] word_4_reg;
  reg [WORD_BITS-1:0] word_5_reg;
  reg [WORD_BITS-1:0] word_6_reg;

  always @(posedge clk) begin
    word_3_reg <= selected;
    word_4_reg <= word_3_reg;
    word_5_reg <= word_4_reg;
    word_6_reg <= word_5_reg;
  end

  // ------------------------------------------------------------ syndrome
  wire [MEMORIES*8-1:0] syndrome_of;
  wire [MEMORIES-1:0] found_of;
  wire [MEMORIES*7-1:0] position_of;
  reg [7:0] syndrome_4_reg;

  // The tables read a syndrome gated with the stage valid. Synthesis would
  // otherwise fold the syndrome register into the tables as a ROM read port
  // and move the table logic into the syndrome stage.
  wire [7:0] syndrome_4 = syndrome_4_reg & {8{valid_4_reg}};

  genvar code;
  generate
    for (code = 0; code < MEMORIES; code = code + 1) begin : g_code
      if (code_of(code) == code) begin : g_tree
        hb_scr_ecc_syndrome #(
            .WIDTH    (width_of(code)),
            .WORD_BITS(WORD_BITS)
        ) u_syndrome (
            .word    (word_3_reg),
            .syndrome(syndrome_of[code*8+:8])
        );

        hb_scr_ecc_locate #(
            .WIDTH(width_of(code))
        ) u_locate (
            .syndrome(syndrome_4),
            .found   (found_of[code]),
            .position(position_of[code*7+:7])
        );
      end else begin : g_shared
        assign syndrome_of[code*8+:8] = syndrome_of[code_of(code)*8+:8];
        assign found_of[code]         = found_of[code_of(code)];
        assign position_of[code*7+:7] = position_of[code_of(code)*7+:7];
      end
    end
  endgenerate

  reg [COL_BITS-1:0] base_4_reg;
  reg [3:0] shift_4_reg;

  always @(posedge clk) begin
    syndrome_4_reg <= syndrome_of[memory_3*8+:8];
    base_4_reg     <= BASE_TABLE[{memory_3, select_3}*COL_BITS+:COL_BITS];
    shift_4_reg    <= SHIFT_TABLE[memory_3*4+:4];
  end

  // ------------------------------------------------------------ location
  reg [1:0] class_5_reg;
  reg [6:0] bit_5_reg;
  reg [COL_BITS-1:0] base_5_reg;
  reg [3:0] shift_5_reg;

  always @(posedge clk) begin
    if (syndrome_4 == 8'd0) begin
      class_5_reg <= CLS_CLEAN;
    end else if (found_of[memory_4]) begin
      class_5_reg <= CLS_CORRECTED;
    end else begin
      class_5_reg <= CLS_UNCORR;
    end
    bit_5_reg   <= position_of[memory_4*7+:7];
    base_5_reg  <= base_4_reg;
    shift_5_reg <= shift_4_reg;
  end

  // ------------------------------------------------------------ physical column
  reg [1:0] class_6_reg;
  reg [6:0] bit_6_reg;
  reg [COL_BITS-1:0] column_6_reg;

  // A corrected bit lies below the width, so the scaled bit fits the column
  // field and its upper bits are never used.
  // verilator lint_off UNUSEDSIGNAL
  wire [COL_BITS+6:0] scaled = {{COL_BITS{1'b0}}, bit_5_reg} << shift_5_reg;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    class_6_reg  <= class_5_reg;
    bit_6_reg    <= bit_5_reg;
    column_6_reg <= scaled[COL_BITS-1:0] + base_5_reg;
  end

  // ------------------------------------------------------------ outputs
  wire corrected = (class_6_reg == CLS_CORRECTED);

  assign raw_valid     = valid_3_reg;
  assign raw_tag       = meta_3_reg[ADDR_BITS+2+MEM_BITS+:SCR_TAG_BITS];
  assign raw_memory    = memory_3;
  assign raw_addr      = meta_3_reg[2+:ADDR_BITS];
  assign raw_spare_row = meta_3_reg[1];
  assign raw_spare_col = meta_3_reg[0];
  assign raw_word      = word_3_reg;

  assign ecc_valid     = valid_6_reg;
  assign ecc_tag       = meta_6_reg[ADDR_BITS+2+MEM_BITS+:SCR_TAG_BITS];
  assign ecc_memory    = meta_6_reg[ADDR_BITS+2+:MEM_BITS];
  assign ecc_addr      = meta_6_reg[2+:ADDR_BITS];
  assign ecc_spare_row = meta_6_reg[1];
  assign ecc_spare_col = meta_6_reg[0];
  assign ecc_word      = word_6_reg;
  assign ecc_fixed     = word_6_reg ^ ({{(WORD_BITS - 1) {1'b0}}, corrected} << bit_6_reg);
  assign ecc_class     = class_6_reg;
  assign ecc_bit       = bit_6_reg;
  assign ecc_column    = column_6_reg;

endmodule

// =============================================================================
// hb_scr_port.v : functional and engine access to one macro
// =============================================================================

module hb_scr_port #(
    parameter integer MEMORIES  = 16,
    parameter integer MEMORY    = 0,
    parameter integer ROW_BITS  = 10,
    parameter integer WORD_BITS = 128,
    parameter integer WIDTH     = 128
) (
    input wire clk,
    input wire rst_n,

    // functional port
    input  wire                 s_fn_ce,
    input  wire                 s_fn_we,
    input  wire [ ROW_BITS+3:0] s_fn_addr,
    input  wire [WORD_BITS-1:0] s_fn_wdata,
    output wire                 s_fn_ready,
    output wire [WORD_BITS-1:0] s_fn_rdata,

    // engine access, broadcast to every port
    input wire                                               eng_valid,
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] eng_memory,
    input wire                                               eng_write,
    input wire [                               ROW_BITS+3:0] eng_addr,
    // The engine's data above the memory's width is not used.
    // verilator lint_off UNUSEDSIGNAL
    input wire [                              WORD_BITS-1:0] eng_wdata,
    // verilator lint_on UNUSEDSIGNAL
    input wire                                               eng_spare_row,
    input wire                                               eng_spare_col,

    // ready control
    input wire hold,
    input wire steal,

    // taken functional access
    output wire fn_take,
    output wire fn_write_taken,

    // macro port
    output wire                 m_mem_ce,
    output wire                 m_mem_we,
    output wire [ ROW_BITS+3:0] m_mem_addr,
    output wire [WORD_BITS-1:0] m_mem_wdata,
    output wire                 m_mem_spare_row,
    output wire                 m_mem_spare_col,
    input  wire [WORD_BITS-1:0] s_mem_rdata
);

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam [MEM_BITS-1:0] MEMORY_CODE = MEMORY[MEM_BITS-1:0];

  // ------------------------------------------------------------ ready
  reg ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b1;
    end else begin
      ready_reg <= !(hold || steal);
    end
  end

  // The flop may still be low in the first reset cycle, and the port must be
  // ready for the whole reset, so the reset input overrides it.
  wire ready = ready_reg || !rst_n;

  // ------------------------------------------------------------ macro select
  wire take = s_fn_ce && ready;
  wire engine = eng_valid && (eng_memory == MEMORY_CODE) && rst_n;

  assign m_mem_ce        = take || engine;
  assign m_mem_we        = take ? s_fn_we : eng_write;
  assign m_mem_addr      = take ? s_fn_addr : eng_addr;
  assign m_mem_spare_row = !take && engine && eng_spare_row;
  assign m_mem_spare_col = !take && engine && eng_spare_col;

  // The engine never writes above the memory's width, so those bits carry the
  // functional data unmuxed.
  generate
    if (WIDTH < WORD_BITS) begin : g_narrow
      assign m_mem_wdata[WORD_BITS-1:WIDTH] = s_fn_wdata[WORD_BITS-1:WIDTH];
    end
  endgenerate

  assign m_mem_wdata[WIDTH-1:0] = take ? s_fn_wdata[WIDTH-1:0] : eng_wdata[WIDTH-1:0];

  // ------------------------------------------------------------ functional side
  assign s_fn_ready             = ready;
  assign s_fn_rdata             = s_mem_rdata;
  assign fn_take                = take;
  assign fn_write_taken         = take && s_fn_we;

endmodule

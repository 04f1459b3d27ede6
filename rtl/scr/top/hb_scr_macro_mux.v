// =============================================================================
// hb_scr_macro_mux.v : controller ahead of engine on every macro
// =============================================================================

module hb_scr_macro_mux #(
    parameter integer MEMORIES  = 4,
    parameter integer ROW_BITS  = 9,
    parameter integer WORD_BITS = 64
) (
    // controller macro bus
    input wire [ MEMORIES-1:0] c_mem_ce,
    input wire                 c_mem_we,
    input wire [ ROW_BITS+3:0] c_mem_addr,
    input wire [WORD_BITS-1:0] c_mem_wdata,
    input wire                 c_mem_spare_row,
    input wire                 c_mem_spare_col,

    // engine macro ports
    input wire [             MEMORIES-1:0] e_mem_ce,
    input wire [             MEMORIES-1:0] e_mem_we,
    input wire [MEMORIES*(ROW_BITS+4)-1:0] e_mem_addr,
    input wire [   MEMORIES*WORD_BITS-1:0] e_mem_wdata,
    input wire [             MEMORIES-1:0] e_mem_spare_row,
    input wire [             MEMORIES-1:0] e_mem_spare_col,

    // macro ports
    output wire [             MEMORIES-1:0] m_mem_ce,
    output wire [             MEMORIES-1:0] m_mem_we,
    output wire [MEMORIES*(ROW_BITS+4)-1:0] m_mem_addr,
    output wire [   MEMORIES*WORD_BITS-1:0] m_mem_wdata,
    output wire [             MEMORIES-1:0] m_mem_spare_row,
    output wire [             MEMORIES-1:0] m_mem_spare_col
);

  localparam integer ADDR_BITS = ROW_BITS + 4;

  genvar memory;
  generate
    for (memory = 0; memory < MEMORIES; memory = memory + 1) begin : g_memory
      wire controller = c_mem_ce[memory];

      assign m_mem_ce[memory] = controller || e_mem_ce[memory];
      assign m_mem_we[memory] = controller ? c_mem_we : e_mem_we[memory];
      assign m_mem_addr[memory*ADDR_BITS+:ADDR_BITS] =
          controller ? c_mem_addr : e_mem_addr[memory*ADDR_BITS+:ADDR_BITS];
      assign m_mem_wdata[memory*WORD_BITS+:WORD_BITS] =
          controller ? c_mem_wdata : e_mem_wdata[memory*WORD_BITS+:WORD_BITS];
      assign m_mem_spare_row[memory] = controller ? c_mem_spare_row : e_mem_spare_row[memory];
      assign m_mem_spare_col[memory] = controller ? c_mem_spare_col : e_mem_spare_col[memory];
    end
  endgenerate

endmodule

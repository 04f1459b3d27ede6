// =============================================================================
// hb_scr_port_checker.sv : functional and engine macro access assertions
// =============================================================================

module hb_scr_port_checker #(
    parameter int MEMORIES  = 16,
    parameter int MEMORY    = 0,
    parameter int ROW_BITS  = 10,
    parameter int WORD_BITS = 128,
    parameter int WIDTH     = 128
) (
    input logic clk,
    input logic rst_n,

    input logic                 s_fn_ce,
    input logic                 s_fn_we,
    input logic [ ROW_BITS+3:0] s_fn_addr,
    input logic [WORD_BITS-1:0] s_fn_wdata,
    input logic                 s_fn_ready,
    input logic [WORD_BITS-1:0] s_fn_rdata,

    // Engine data above the memory's width never reaches the macro.
    // verilator lint_off UNUSEDSIGNAL
    input logic                                               eng_valid,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] eng_memory,
    input logic                                               eng_write,
    input logic [                               ROW_BITS+3:0] eng_addr,
    input logic [                              WORD_BITS-1:0] eng_wdata,
    input logic                                               eng_spare_row,
    input logic                                               eng_spare_col,
    // verilator lint_on UNUSEDSIGNAL

    input logic hold,
    input logic steal,
    input logic fn_take,
    input logic fn_write_taken,

    input logic                 m_mem_ce,
    input logic                 m_mem_we,
    input logic [ ROW_BITS+3:0] m_mem_addr,
    input logic [WORD_BITS-1:0] m_mem_wdata,
    input logic                 m_mem_spare_row,
    input logic                 m_mem_spare_col,
    input logic [WORD_BITS-1:0] s_mem_rdata
);

  localparam int MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;

  logic taken;
  logic engine;

  assign taken  = s_fn_ce && s_fn_ready;
  assign engine = eng_valid && (eng_memory == MEM_BITS'(MEMORY));

  // ---------------------------------------------------------------- ready
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> s_fn_ready);

  a_ready_after_reset :
  assert property (@(posedge clk) rst_n && $past(!rst_n) |-> s_fn_ready);

  // ready is the previous cycle's hold and steal, nothing of this cycle
  a_ready_from_flop :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> s_fn_ready == !$past(hold || steal));

  a_ready_low_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !s_fn_ready |-> $past(
      rst_n
  ) && $past(
      hold || steal
  ));

  // ---------------------------------------------------------------- functional access
  a_taken_reaches_macro :
  assert property (@(posedge clk) taken |->
                   m_mem_ce && m_mem_we == s_fn_we && m_mem_addr == s_fn_addr
                   && m_mem_wdata == s_fn_wdata);

  a_no_spare_on_functional :
  assert property (@(posedge clk) taken |-> !m_mem_spare_row && !m_mem_spare_col);

  a_take_flags :
  assert property (@(posedge clk) fn_take == taken && fn_write_taken == (taken && s_fn_we));

  a_read_data_wires :
  assert property (@(posedge clk) s_fn_rdata == s_mem_rdata);

  // ---------------------------------------------------------------- engine access
  a_engine_only_idle :
  assert property (@(posedge clk) m_mem_ce && !taken |-> rst_n && engine);

  a_engine_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
                   engine && !taken |->
                   m_mem_ce && m_mem_we == eng_write && m_mem_addr == eng_addr
                   && m_mem_wdata[WIDTH-1:0] == eng_wdata[WIDTH-1:0]
                   && m_mem_spare_row == eng_spare_row && m_mem_spare_col == eng_spare_col);

  a_spare_only_with_access :
  assert property (@(posedge clk) m_mem_spare_row || m_mem_spare_col |-> m_mem_ce);

  a_no_engine_in_reset :
  assert property (@(posedge clk) !rst_n |-> m_mem_ce == s_fn_ce
                   && !m_mem_spare_row && !m_mem_spare_col);

  // ---------------------------------------------------------------- cover
  c_engine_access :
  cover property (@(posedge clk) disable iff (!rst_n) engine && !taken);

  c_ready_low :
  cover property (@(posedge clk) disable iff (!rst_n) s_fn_ce && !s_fn_ready);

endmodule

bind hb_scr_port hb_scr_port_checker #(
    .MEMORIES (MEMORIES),
    .MEMORY   (MEMORY),
    .ROW_BITS (ROW_BITS),
    .WORD_BITS(WORD_BITS),
    .WIDTH    (WIDTH)
) u_hb_scr_port_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_fn_ce        (s_fn_ce),
    .s_fn_we        (s_fn_we),
    .s_fn_addr      (s_fn_addr),
    .s_fn_wdata     (s_fn_wdata),
    .s_fn_ready     (s_fn_ready),
    .s_fn_rdata     (s_fn_rdata),
    .eng_valid      (eng_valid),
    .eng_memory     (eng_memory),
    .eng_write      (eng_write),
    .eng_addr       (eng_addr),
    .eng_wdata      (eng_wdata),
    .eng_spare_row  (eng_spare_row),
    .eng_spare_col  (eng_spare_col),
    .hold           (hold),
    .steal          (steal),
    .fn_take        (fn_take),
    .fn_write_taken (fn_write_taken),
    .m_mem_ce       (m_mem_ce),
    .m_mem_we       (m_mem_we),
    .m_mem_addr     (m_mem_addr),
    .m_mem_wdata    (m_mem_wdata),
    .m_mem_spare_row(m_mem_spare_row),
    .m_mem_spare_col(m_mem_spare_col),
    .s_mem_rdata    (s_mem_rdata)
);

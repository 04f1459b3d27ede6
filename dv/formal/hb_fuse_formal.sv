// =============================================================================
// hb_fuse_formal.sv : formal harness of the fuse program window
// =============================================================================

module hb_fuse_formal (
    input wire clk,
    input wire rst_n,
    input wire fuse_prog_start,
    input wire fuse_abort,
    input wire [4:0] fuse_read_cycles,
    input wire [15:0] fuse_pulse_cycles,
    input wire [31:0] s_fuse_rdata,
    input wire s_fuse_wait,
    input wire m_ring_valid,
    input wire m_ring_bit,
    input wire m_ring_memory,
    input wire m_ring_entry_row,
    input wire [2:0] m_ring_entry,
    input wire m_ring_enable,
    input wire m_ring_fused,
    input wire m_ring_last,
    input wire m_ring_done
);

  `include "hb_formal_budget.svh"

  localparam int FUSE_BITS = 128;
  localparam int FUSE_BLOCKS = 2;
  localparam int ADDR_BITS = $clog2(FUSE_BITS);
  localparam int DATA_FIRST = 32 * FUSE_BLOCKS;

  // ---------------------------------------------------------------- unit
  wire                 fuse_prog_done;
  wire [          2:0] fuse_status;
  wire [          3:0] fuse_headers_used;
  wire [         12:0] fuse_bits_used;
  wire                 fuse_ready;
  wire                 m_fuse_read;
  wire [ADDR_BITS-6:0] m_fuse_addr;
  wire                 m_fuse_prog;
  wire [ADDR_BITS-1:0] m_fuse_prog_addr;
  wire                 m_ring_start;
  wire [          1:0] m_ring_mode;
  wire                 m_ring_set_fused;
  wire                 m_ring_update;
  wire                 m_ring_step;
  wire                 m_ring_in;

  hb_fuse #(
      .SPARE_ROWS    (F_SPARE_ROWS),
      .SPARE_COLS    (F_SPARE_COLS),
      .MEMORIES      (F_MEMORIES),
      .ROW_BITS      (F_ROW_BITS),
      .COL_BITS      (F_COL_BITS),
      .FUSE_BITS     (FUSE_BITS),
      .FUSE_BLOCKS   (FUSE_BLOCKS),
      .MEM_SPARE_ROWS(8'h22),
      .MEM_SPARE_COLS(8'h22)
  ) u_fuse (
      .clk              (clk),
      .rst_n            (rst_n),
      .fuse_prog_start  (fuse_prog_start),
      .fuse_abort       (fuse_abort),
      .fuse_read_cycles (fuse_read_cycles),
      .fuse_pulse_cycles(fuse_pulse_cycles),
      .fuse_prog_done   (fuse_prog_done),
      .fuse_status      (fuse_status),
      .fuse_headers_used(fuse_headers_used),
      .fuse_bits_used   (fuse_bits_used),
      .fuse_ready       (fuse_ready),
      .m_fuse_read      (m_fuse_read),
      .m_fuse_addr      (m_fuse_addr),
      .s_fuse_rdata     (s_fuse_rdata),
      .s_fuse_wait      (s_fuse_wait),
      .m_fuse_prog      (m_fuse_prog),
      .m_fuse_prog_addr (m_fuse_prog_addr),
      .m_ring_start     (m_ring_start),
      .m_ring_mode      (m_ring_mode),
      .m_ring_set_fused (m_ring_set_fused),
      .m_ring_update    (m_ring_update),
      .m_ring_step      (m_ring_step),
      .m_ring_valid     (m_ring_valid),
      .m_ring_bit       (m_ring_bit),
      .m_ring_memory    (m_ring_memory),
      .m_ring_entry_row (m_ring_entry_row),
      .m_ring_entry     (m_ring_entry),
      .m_ring_enable    (m_ring_enable),
      .m_ring_fused     (m_ring_fused),
      .m_ring_last      (m_ring_last),
      .m_ring_in        (m_ring_in),
      .m_ring_done      (m_ring_done)
  );

  // ================================================================ environment
  // reset in the first cycle, free afterwards; the array contents, the
  // wait, the ring and the timing registers are free inputs
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @* begin
    if (first_reg) assume (!rst_n);
  end

  // ================================================================ window
  // The window is taken from the controller when it is fixed, before the
  // first pulse, and kept here until the programming ends: header k's word
  // and the data span from the data start for the block's length. Every
  // pulse must fall inside this copy.
  wire        window_valid = u_fuse.window_valid;
  wire        window_header = u_fuse.window_header;
  wire [12:0] window_start = u_fuse.data_start;
  wire [13:0] window_end = {1'b0, u_fuse.data_start} + {1'b0, u_fuse.block_length};

  reg         copy_valid_reg;
  reg         copy_header_reg;
  reg  [12:0] copy_start_reg;
  reg  [13:0] copy_end_reg;

  always @(posedge clk) begin
    if (!rst_n || fuse_prog_done) begin
      copy_valid_reg <= 1'b0;
    end else if (window_valid && !copy_valid_reg) begin
      copy_valid_reg  <= 1'b1;
      copy_header_reg <= window_header;
      copy_start_reg  <= window_start;
      copy_end_reg    <= window_end;
    end
  end

  wire [13:0] pulse_position = {7'd0, m_fuse_prog_addr};
  wire pulse_in_header = m_fuse_prog_addr[ADDR_BITS-1:5] == {{(ADDR_BITS - 6) {1'b0}}, copy_header_reg};
  wire pulse_in_data = pulse_position >= {1'b0, copy_start_reg} && pulse_position < copy_end_reg;

  // the window lies in the directory and the data area of the array
  wire window_placed = copy_header_reg < FUSE_BLOCKS && copy_start_reg >= DATA_FIRST &&
      copy_end_reg <= FUSE_BITS;

  a_pulse_in_window : assert property (@(posedge clk) !m_fuse_prog ||
      (copy_valid_reg && window_placed && (pulse_in_header || pulse_in_data)));

  // ================================================================ lemmas
  // Inductive helpers for the proof above, each proved with it. Program
  // states of hb_fuse_program: 5 HEADER, 6 DATA, 7 to 9 verify, 10 COMMIT,
  // up to 13 FINISH.
  wire [ 3:0] state = u_fuse.u_program.state_reg;
  wire [12:0] position = u_fuse.u_window.position_reg;
  wire [12:0] stop = u_fuse.u_window.end_reg;
  wire        pulse_high = u_fuse.u_pulse.prog_reg;
  wire [13:0] pulse_held = {7'd0, u_fuse.u_pulse.addr_reg};
  wire        window_same = window_header == copy_header_reg && window_start == copy_start_reg &&
      window_end == copy_end_reg;
  wire        held_in_window = pulse_held[ADDR_BITS-1:5] ==
      {{(ADDR_BITS - 6) {1'b0}}, copy_header_reg} ||
      (pulse_held >= {1'b0, copy_start_reg} && pulse_held < copy_end_reg);
  wire        header_position = position[12:5] == {7'd0, window_header} &&
      position[4:0] <= 5'd28;
  wire        data_position = position >= window_start && {1'b0, position} <= window_end;

  a_scan_start : assert property (@(posedge clk) !rst_n || u_fuse.u_scan.start_reg >= DATA_FIRST);
  a_ready_quiet : assert property (@(posedge clk) !rst_n || !u_fuse.ready ||
      u_fuse.u_reload.state_reg == 3'd5);
  a_program_idle : assert property (@(posedge clk) !rst_n || u_fuse.ready || state == 4'd0);
  a_start_published : assert property (@(posedge clk) !rst_n ||
      u_fuse.u_reload.state_reg < 3'd2 || window_start >= DATA_FIRST);
  a_window_state : assert property (@(posedge clk) !rst_n || !window_valid ||
      (u_fuse.ready && state >= 4'd5 && state <= 4'd13));
  a_window_placed : assert property (@(posedge clk) !rst_n || !window_valid ||
      (window_start >= DATA_FIRST && window_end <= FUSE_BITS && {1'b0, stop} == window_end));
  a_header_position : assert property (@(posedge clk) !rst_n || !window_valid || state != 4'd5 ||
      header_position);
  a_data_position : assert property (@(posedge clk) !rst_n || !window_valid ||
      state < 4'd6 || state > 4'd9 || data_position);
  a_commit_position : assert property (@(posedge clk) !rst_n || !window_valid || state != 4'd10 ||
      position == {7'd0, window_header, 5'd31});
  a_window_copied : assert property (@(posedge clk) !rst_n || !copy_valid_reg || !window_valid ||
      window_same);
  a_copy_ends : assert property (@(posedge clk) !rst_n || !copy_valid_reg || window_valid ||
      (fuse_prog_done && !pulse_high));
  a_copy_first : assert property (@(posedge clk) !rst_n || copy_valid_reg || !pulse_high);
  a_pulse_held : assert property (@(posedge clk) !rst_n || !pulse_high || held_in_window);

endmodule

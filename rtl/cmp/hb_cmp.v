// =============================================================================
// hb_cmp.v : memory-port mux and compare stage
// =============================================================================

module hb_cmp #(
    parameter integer SPARE_ROWS = 5,
    parameter integer SPARE_COLS = 5,
    parameter integer MEMORIES = 16,
    parameter integer ROW_BITS = 10,
    parameter integer COL_BITS = 10,
    parameter integer WORD_BITS = 128,
    parameter [MEMORIES*4-1:0] MEM_MUX_LOG2 = 64'h4321_4321_4321_1234,
    parameter [MEMORIES*8-1:0] MEM_WIDTH = 128'h0818_1008_1810_0818_1008_1810_2080_4840,
    parameter [MEMORIES-1:0] MEM_INTERLEAVE = 16'haaa5,
    // verilator lint_off UNUSEDPARAM
    // Sr(m) is not needed here because hb_bist only issues spare rows below
    // it. The parameter stays so that every unit takes the same geometry set.
    parameter [MEMORIES*4-1:0] MEM_SPARE_ROWS = 64'h4545_4545_4545_0455,
    // verilator lint_on UNUSEDPARAM
    parameter [MEMORIES*4-1:0] MEM_SPARE_COLS = 64'h5345_3453_4534_5355
) (
    input  wire                                               clk,
    input  wire                                               rst_n,
    // operation stream
    input  wire                                               s_op_valid,
    output wire                                               s_op_stall,
    input  wire                                               s_op_write,
    input  wire                                               s_op_invert,
    input  wire [                               ROW_BITS-1:0] s_op_row,
    input  wire [                                        3:0] s_op_mux,
    input  wire                                               s_op_spare_row,
    input  wire                                               s_op_spare_col,
    input  wire [                                        1:0] s_op_phase,
    input  wire [                                        1:0] s_op_background,
    input  wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] s_op_memory,
    input  wire                                               s_op_last,
    // macro port
    output wire [                               MEMORIES-1:0] m_mem_ce,
    output wire                                               m_mem_we,
    output wire [                               ROW_BITS+3:0] m_mem_addr,
    output wire [                              WORD_BITS-1:0] m_mem_wdata,
    output wire                                               m_mem_spare_row,
    output wire                                               m_mem_spare_col,
    input  wire [                     MEMORIES*WORD_BITS-1:0] s_mem_rdata,
    // fault words
    output wire                                               m_fw_valid,
    input  wire                                               m_fw_ready,
    output wire [                               ROW_BITS-1:0] m_fw_row,
    output wire [                   $clog2(SPARE_COLS+2)-1:0] m_fw_count,
    output wire [                    SPARE_COLS*COL_BITS-1:0] m_fw_cols,
    output wire                                               m_fw_last,
    // covered rows
    input  wire [       (SPARE_ROWS+SPARE_COLS)*ROW_BITS-1:0] cov_row,
    input  wire [                (SPARE_ROWS+SPARE_COLS)-1:0] cov_valid,
    // control and status
    input  wire                                               cmp_test_only,
    input  wire                                               cmp_log_clear,
    input  wire                                               cmp_flush,
    output wire                                               cmp_idle,
    output wire                                               cmp_fail_word,
    output wire                                               cmp_stall_cycle,
    // spare log
    output wire [                             SPARE_ROWS-1:0] log_row_fail,
    output wire [                             SPARE_ROWS-1:0] log_row_multi,
    output wire [                    SPARE_ROWS*COL_BITS-1:0] log_row_line,
    output wire [                             SPARE_COLS-1:0] log_col_fail,
    output wire [                             SPARE_COLS-1:0] log_col_multi,
    output wire [                    SPARE_COLS*ROW_BITS-1:0] log_col_line,
    output wire [                  SPARE_ROWS*SPARE_COLS-1:0] log_cross
);

  // ------------------------------------------------------------- widths
  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer SLOTS = SPARE_ROWS + SPARE_COLS;
  localparam integer COUNT_BITS = $clog2(SPARE_COLS + 2);
  localparam integer BYTES = (WORD_BITS + 7) / 8;
  localparam integer POS_BITS = $clog2(BYTES * 8);
  localparam integer INDEX_BITS = (BYTES > 1) ? $clog2(BYTES) : 1;
  localparam integer KEEP = (SPARE_COLS < BYTES) ? SPARE_COLS : BYTES;

  // Skid buffer depth. The stall is seen one cycle after it is computed, and
  // by then up to four claimed words sit in the port, macro (two) and read
  // registers, with one more transferred in the deciding cycle. All five can
  // fail while extraction is blocked, so five entries are needed and enough.
  // With one-cycle words the four upstream claims never reach five.
  localparam integer SKID_DEPTH = 5;

  // ------------------------------------------------------------- skid entry
  localparam integer ENTRY_BYTES_LSB = 0;
  localparam integer ENTRY_GROUPS_LSB = ENTRY_BYTES_LSB + KEEP * 8;
  localparam integer ENTRY_OVER = ENTRY_GROUPS_LSB + KEEP * INDEX_BITS;
  localparam integer ENTRY_ROW_LSB = ENTRY_OVER + 1;
  localparam integer ENTRY_MUX_LSB = ENTRY_ROW_LSB + ROW_BITS;
  localparam integer ENTRY_LAST = ENTRY_MUX_LSB + 4;
  localparam integer ENTRY_BITS = ENTRY_LAST + 1;

  // ------------------------------------------------------------- port stage
  wire                 stall;
  wire                 reserve;
  wire                 read_valid;
  wire [WORD_BITS-1:0] read_data;
  wire                 read_read;
  wire                 read_last;
  wire                 read_array;
  wire                 read_spare_row;
  wire                 read_spare_col;
  wire                 read_claim;
  wire [ ROW_BITS-1:0] read_row;
  wire [          3:0] read_mux;
  wire [ MEMORIES-1:0] read_select;
  wire                 read_expect_even;
  wire                 read_expect_odd;
  wire                 port_busy_next;

  hb_cmp_port #(
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .WORD_BITS     (WORD_BITS),
      .MEM_BITS      (MEM_BITS),
      .MEM_WIDTH     (MEM_WIDTH),
      .MEM_INTERLEAVE(MEM_INTERLEAVE)
  ) u_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (cmp_flush),
      .test_only         (cmp_test_only),
      .stall             (stall),
      .reserve           (reserve),
      .s_op_valid        (s_op_valid),
      .s_op_write        (s_op_write),
      .s_op_invert       (s_op_invert),
      .s_op_row          (s_op_row),
      .s_op_mux          (s_op_mux),
      .s_op_spare_row    (s_op_spare_row),
      .s_op_spare_col    (s_op_spare_col),
      .s_op_phase        (s_op_phase),
      .s_op_background   (s_op_background),
      .s_op_memory       (s_op_memory),
      .s_op_last         (s_op_last),
      .m_mem_ce          (m_mem_ce),
      .m_mem_we          (m_mem_we),
      .m_mem_addr        (m_mem_addr),
      .m_mem_wdata       (m_mem_wdata),
      .m_mem_spare_row   (m_mem_spare_row),
      .m_mem_spare_col   (m_mem_spare_col),
      .s_mem_rdata       (s_mem_rdata),
      .m_read_valid      (read_valid),
      .m_read_data       (read_data),
      .m_read_read       (read_read),
      .m_read_last       (read_last),
      .m_read_array      (read_array),
      .m_read_spare_row  (read_spare_row),
      .m_read_spare_col  (read_spare_col),
      .m_read_claim      (read_claim),
      .m_read_row        (read_row),
      .m_read_mux        (read_mux),
      .m_read_select     (read_select),
      .m_read_expect_even(read_expect_even),
      .m_read_expect_odd (read_expect_odd),
      .busy_next         (port_busy_next)
  );

  // ------------------------------------------------------------- compare
  // The packed difference goes straight into the skid buffer, which takes
  // the place of a compare register.
  wire                       word_fail;
  wire [     SPARE_COLS-1:0] spare_fail;
  wire [         KEEP*8-1:0] pack_bytes;
  wire [KEEP*INDEX_BITS-1:0] pack_groups;
  wire                       pack_over;

  hb_cmp_compare #(
      .SPARE_COLS    (SPARE_COLS),
      .MEMORIES      (MEMORIES),
      .WORD_BITS     (WORD_BITS),
      .KEEP          (KEEP),
      .INDEX_BITS    (INDEX_BITS),
      .MEM_WIDTH     (MEM_WIDTH),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_compare (
      .s_read_data       (read_data),
      .s_read_read       (read_read),
      .s_read_spare_col  (read_spare_col),
      .s_read_select     (read_select),
      .s_read_expect_even(read_expect_even),
      .s_read_expect_odd (read_expect_odd),
      .m_word_fail       (word_fail),
      .m_spare_fail      (spare_fail),
      .m_pack_bytes      (pack_bytes),
      .m_pack_groups     (pack_groups),
      .m_pack_over       (pack_over)
  );

  // ------------------------------------------------------------- skid buffer
  // A claimed word enters the buffer when it fails, and the last array word
  // enters even without a failure so that it becomes the end marker.
  wire                            word_claimed = read_valid & read_claim & ~cmp_flush;
  wire                            word_push = word_claimed & (word_fail | (read_last & read_array));
  wire [          ENTRY_BITS-1:0] entry_in;
  wire [          ENTRY_BITS-1:0] entry_out;
  wire                            entry_valid;
  wire                            entry_ready;
  // verilator lint_off UNUSEDSIGNAL
  // Occupancy and claims are observed by the bound checker only.
  wire [$clog2(SKID_DEPTH+1)-1:0] skid_count;
  wire [$clog2(SKID_DEPTH+1)-1:0] skid_reserved;
  // verilator lint_on UNUSEDSIGNAL
  wire                            skid_busy_next;

  assign entry_in[ENTRY_BYTES_LSB+:KEEP*8] = pack_bytes;
  assign entry_in[ENTRY_GROUPS_LSB+:KEEP*INDEX_BITS] = pack_groups;
  assign entry_in[ENTRY_OVER] = pack_over;
  assign entry_in[ENTRY_ROW_LSB+:ROW_BITS] = read_row;
  assign entry_in[ENTRY_MUX_LSB+:4] = read_mux;
  assign entry_in[ENTRY_LAST] = read_last & read_array;

  hb_cmp_skid #(
      .DEPTH    (SKID_DEPTH),
      .DATA_BITS(ENTRY_BITS)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (cmp_flush),
      .reserve  (reserve),
      .claim    (word_claimed),
      .stall    (stall),
      .s_valid  (word_push),
      .s_data   (entry_in),
      .m_valid  (entry_valid),
      .m_data   (entry_out),
      .m_ready  (entry_ready),
      .count    (skid_count),
      .reserved (skid_reserved),
      .busy_next(skid_busy_next)
  );

  // ------------------------------------------------------------- phase tags
  // Every word in flight belongs to one memory and one phase, because hb_csr
  // starts a phase only when this unit is idle. The buffer therefore keeps
  // neither. The port holds the memory, and extraction takes the phase from
  // the latest claimed word.
  reg phase_log_reg;

  always @(posedge clk) begin
    if (word_claimed) begin
      phase_log_reg <= ~read_array;
    end
  end

  // ------------------------------------------------------------- extraction
  wire                  extract_valid;
  wire                  extract_ready;
  wire                  extract_finish;
  wire [COUNT_BITS-1:0] extract_pair;
  wire                  extract_log;
  wire                  extract_last;
  wire [COUNT_BITS-1:0] extract_count;
  wire [  ROW_BITS-1:0] extract_row;
  wire [  POS_BITS-1:0] extract_first;
  wire [  POS_BITS-1:0] extract_second;
  wire [  COL_BITS-1:0] extract_base;
  wire [           2:0] extract_shift;
  wire                  extract_busy_next;

  hb_cmp_extract #(
      .SPARE_COLS    (SPARE_COLS),
      .SLOTS         (SLOTS),
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .KEEP          (KEEP),
      .INDEX_BITS    (INDEX_BITS),
      .COUNT_BITS    (COUNT_BITS),
      .POS_BITS      (POS_BITS),
      .MEM_MUX_LOG2  (MEM_MUX_LOG2),
      .MEM_WIDTH     (MEM_WIDTH),
      .MEM_INTERLEAVE(MEM_INTERLEAVE)
  ) u_extract (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (cmp_flush),
      .s_valid     (entry_valid),
      .s_ready     (entry_ready),
      .s_bytes     (entry_out[ENTRY_BYTES_LSB+:KEEP*8]),
      .s_groups    (entry_out[ENTRY_GROUPS_LSB+:KEEP*INDEX_BITS]),
      .s_over      (entry_out[ENTRY_OVER]),
      .s_row       (entry_out[ENTRY_ROW_LSB+:ROW_BITS]),
      .s_mux       (entry_out[ENTRY_MUX_LSB+:4]),
      .s_last      (entry_out[ENTRY_LAST]),
      .phase_select(read_select),
      .phase_log   (phase_log_reg),
      .cov_row     (cov_row),
      .cov_valid   (cov_valid),
      .m_valid     (extract_valid),
      .m_ready     (extract_ready),
      .m_finish    (extract_finish),
      .m_pair      (extract_pair),
      .m_log       (extract_log),
      .m_last      (extract_last),
      .m_count     (extract_count),
      .m_row       (extract_row),
      .m_first     (extract_first),
      .m_second    (extract_second),
      .m_base      (extract_base),
      .m_shift     (extract_shift),
      .busy_next   (extract_busy_next)
  );

  // ------------------------------------------------------------- mapping
  wire                log_row_valid;
  wire [ROW_BITS-1:0] log_row_index;
  wire [COL_BITS-1:0] log_row_column;
  wire                log_row_multi_word;
  wire                map_busy_next;

  hb_cmp_map #(
      .SPARE_COLS(SPARE_COLS),
      .ROW_BITS  (ROW_BITS),
      .COL_BITS  (COL_BITS),
      .COUNT_BITS(COUNT_BITS),
      .POS_BITS  (POS_BITS)
  ) u_map (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (cmp_flush),
      .s_valid   (extract_valid),
      .s_ready   (extract_ready),
      .s_finish  (extract_finish),
      .s_pair    (extract_pair),
      .s_log     (extract_log),
      .s_last    (extract_last),
      .s_count   (extract_count),
      .s_row     (extract_row),
      .s_first   (extract_first),
      .s_second  (extract_second),
      .s_base    (extract_base),
      .s_shift   (extract_shift),
      .m_fw_valid(m_fw_valid),
      .m_fw_ready(m_fw_ready),
      .m_fw_row  (m_fw_row),
      .m_fw_count(m_fw_count),
      .m_fw_cols (m_fw_cols),
      .m_fw_last (m_fw_last),
      .log_valid (log_row_valid),
      .log_index (log_row_index),
      .log_column(log_row_column),
      .log_multi (log_row_multi_word),
      .busy_next (map_busy_next)
  );

  // ------------------------------------------------------------- spare log
  wire log_col_valid = read_valid & ~read_array & read_spare_col & word_fail & ~cmp_flush;

  hb_cmp_log #(
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .ROW_BITS  (ROW_BITS),
      .COL_BITS  (COL_BITS)
  ) u_log (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (cmp_log_clear),
      .row_valid    (log_row_valid),
      .row_index    (log_row_index),
      .row_column   (log_row_column),
      .row_multi    (log_row_multi_word),
      .col_valid    (log_col_valid),
      .col_crossing (read_spare_row),
      .col_row      (read_row),
      .col_fail     (spare_fail),
      .log_row_fail (log_row_fail),
      .log_row_multi(log_row_multi),
      .log_row_line (log_row_line),
      .log_col_fail (log_col_fail),
      .log_col_multi(log_col_multi),
      .log_col_line (log_col_line),
      .log_cross    (log_cross)
  );

  // ------------------------------------------------------------- status
  reg  idle_reg;
  reg  fail_word_reg;
  reg  stall_cycle_reg;

  wire idle_next = ~(port_busy_next | skid_busy_next | extract_busy_next | map_busy_next);

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg        <= 1'b1;
      fail_word_reg   <= 1'b0;
      stall_cycle_reg <= 1'b0;
    end else begin
      idle_reg        <= idle_next;
      fail_word_reg   <= read_valid & read_array & word_fail & ~cmp_flush;
      stall_cycle_reg <= s_op_valid & stall;
    end
  end

  assign s_op_stall      = stall;
  assign cmp_idle        = idle_reg;
  assign cmp_fail_word   = fail_word_reg;
  assign cmp_stall_cycle = stall_cycle_reg;

endmodule

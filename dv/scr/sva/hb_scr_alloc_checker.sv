// =============================================================================
// hb_scr_alloc_checker.sv : allocation invariants on the written chain
// =============================================================================

module hb_scr_alloc_checker #(
    parameter int                    SPARE_ROWS     = 5,
    parameter int                    SPARE_COLS     = 5,
    parameter int                    MEMORIES       = 16,
    parameter int                    ROW_BITS       = 10,
    parameter int                    COL_BITS       = 10,
    parameter logic [MEMORIES*4-1:0] MEM_SPARE_ROWS = {MEMORIES{4'd5}},
    parameter logic [MEMORIES*4-1:0] MEM_SPARE_COLS = {MEMORIES{4'd5}}
) (
    input logic clk,
    input logic rst_n,

    // chain port
    input logic m_chain_shift,
    input logic m_chain_si,
    input logic s_chain_so,
    input logic m_chain_request,

    // commands to the chain master
    input logic capture_cmd_reg,
    input logic write_cmd_reg,
    input logic restore_cmd_reg,
    input logic init_cmd_reg,

    // repair
    input logic [      ((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] repair_memory,
    input logic                                                     mig_copy_start,
    input logic                                                     mig_column,
    input logic [                                              2:0] mig_entry,
    input logic [((ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS)-1:0] mig_line,
    input logic [             MEMORIES*(SPARE_ROWS+SPARE_COLS)-1:0] bad_spares,

    input logic [         SPARE_ROWS-1:0] seg_row_en,
    input logic [SPARE_ROWS*ROW_BITS-1:0] seg_row_addr,
    input logic [         SPARE_COLS-1:0] seg_col_en,
    input logic [SPARE_COLS*COL_BITS-1:0] seg_col_addr,

    input logic sw_valid,
    input logic sw_accept,
    input logic alloc_log_valid
);

  localparam int SPARES = SPARE_ROWS + SPARE_COLS;

  // ------------------------------------------------------------ geometry
  function automatic int rows_of(input int memory);
    return int'(MEM_SPARE_ROWS[4*memory+:4]);
  endfunction

  function automatic int cols_of(input int memory);
    return int'(MEM_SPARE_COLS[4*memory+:4]);
  endfunction

  function automatic int segment_bits(input int memory);
    return rows_of(memory) * (ROW_BITS + 1) + cols_of(memory) * (COL_BITS + 1);
  endfunction

  // bits leave the ring from the highest memory down
  function automatic int segment_first(input int memory);
    int first = 0;
    for (int other = MEMORIES - 1; other > memory; other--) first += segment_bits(other);
    return first;
  endfunction

  localparam int CHAIN_BITS = segment_first(-1);

  // ------------------------------------------------------------ rotation record
  // old_bits holds the bit at the output in each shift, new_bits the bit that
  // went back in for the same ring position one shift later.
  typedef enum logic [1:0] {
    OP_CAPTURE,
    OP_WRITE,
    OP_RESTORE,
    OP_INIT
  } op_t;

  op_t op_q;
  logic active_q;
  int shifts_q;
  int memory_q;
  logic end_q;
  logic old_bits[CHAIN_BITS];
  logic new_bits[CHAIN_BITS];
  logic [SPARES-1:0] bad_at_write_q;
  int writes_q;

  wire command = capture_cmd_reg || write_cmd_reg || restore_cmd_reg || init_cmd_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      end_q    <= 1'b0;
      shifts_q <= 0;
    end else begin
      end_q <= 1'b0;
      if (command) begin
        active_q <= 1'b1;
        shifts_q <= 0;
        memory_q <= int'(repair_memory);
        op_q <= write_cmd_reg ? OP_WRITE : restore_cmd_reg ? OP_RESTORE
              : init_cmd_reg ? OP_INIT : OP_CAPTURE;
        if (write_cmd_reg) bad_at_write_q <= bad_spares[int'(repair_memory)*SPARES+:SPARES];
      end else if (active_q && m_chain_shift) begin
        if (shifts_q < CHAIN_BITS) old_bits[shifts_q] <= s_chain_so;
        if (shifts_q > 0) new_bits[shifts_q-1] <= m_chain_si;
        shifts_q <= shifts_q + 1;
        if (shifts_q == CHAIN_BITS) begin
          active_q <= 1'b0;
          end_q    <= 1'b1;
        end
      end else if (active_q && !m_chain_request) begin
        active_q <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------ segment view
  function automatic int entry_first(input int memory, input logic column, input int entry);
    int offset;
    offset = column ? rows_of(memory) * (ROW_BITS + 1) + entry * (COL_BITS + 1) :
        entry * (ROW_BITS + 1);
    return segment_first(memory) + offset;
  endfunction

  function automatic logic entry_enable(input logic bits[CHAIN_BITS], input int memory,
                                        input logic column, input int entry);
    return bits[entry_first(memory, column, entry)];
  endfunction

  function automatic int entry_line(input logic bits[CHAIN_BITS], input int memory,
                                    input logic column, input int entry);
    int first;
    int width;
    int line;
    first = entry_first(memory, column, entry);
    width = column ? COL_BITS : ROW_BITS;
    line  = 0;
    for (int k = 1; k <= width; k++) line = (line << 1) | int'(bits[first+k]);
    return line;
  endfunction

  // captured entry of the segment outputs
  function automatic logic captured_enable(input logic column, input int entry);
    return column ? ((seg_col_en >> entry) & 1) != 0 : ((seg_row_en >> entry) & 1) != 0;
  endfunction

  function automatic int captured_line(input logic column, input int entry);
    return column ? int'(seg_col_addr[entry*COL_BITS+:COL_BITS])
                  : int'(seg_row_addr[entry*ROW_BITS+:ROW_BITS]);
  endfunction

  // ------------------------------------------------------------ checks at the end
  logic outside_kept;
  logic inside_kept;
  logic old_is_captured;
  logic new_is_captured;
  logic all_zero;
  int   changed;
  logic changed_was_enabled;
  logic changed_now_disabled;
  logic changed_bad;
  logic changed_duplicate;
  logic changed_is_command;

  // Evaluated only when a rotation has ended, to keep long chains fast.
  always_comb begin
    int   first;
    int   last;
    int   count;
    logic column;
    logic old_en;
    logic new_en;
    int   old_line;
    int   new_line;

    outside_kept         = 1'b1;
    inside_kept          = 1'b1;
    all_zero             = 1'b1;
    old_is_captured      = 1'b1;
    new_is_captured      = 1'b1;
    changed              = 0;
    changed_was_enabled  = 1'b0;
    changed_now_disabled = 1'b0;
    changed_bad          = 1'b0;
    changed_duplicate    = 1'b0;
    changed_is_command   = 1'b1;
    first                = segment_first(memory_q);
    last                 = first + segment_bits(memory_q);
    count                = 0;
    column               = 1'b0;
    old_en               = 1'b0;
    new_en               = 1'b0;
    old_line             = 0;
    new_line             = 0;

    if (end_q) begin
      for (int k = 0; k < CHAIN_BITS; k++) begin
        if ((k < first || k >= last) && new_bits[k] !== old_bits[k]) outside_kept = 1'b0;
        if (k >= first && k < last && new_bits[k] !== old_bits[k]) inside_kept = 1'b0;
        if (new_bits[k] !== 1'b0) all_zero = 1'b0;
      end

      // every entry slot of the segment outputs, absent entries read zero
      for (int kind = 0; kind < 2; kind++) begin
        column = (kind != 0);
        count  = column ? cols_of(memory_q) : rows_of(memory_q);
        for (int e = 0; e < (column ? SPARE_COLS : SPARE_ROWS); e++) begin
          old_en   = (e < count) ? entry_enable(old_bits, memory_q, column, e) : 1'b0;
          new_en   = (e < count) ? entry_enable(new_bits, memory_q, column, e) : 1'b0;
          old_line = (e < count) ? entry_line(old_bits, memory_q, column, e) : 0;
          new_line = (e < count) ? entry_line(new_bits, memory_q, column, e) : 0;
          if (captured_enable(column, e) !== old_en || captured_line(column, e) != old_line)
            old_is_captured = 1'b0;
          if (captured_enable(column, e) !== new_en || captured_line(column, e) != new_line)
            new_is_captured = 1'b0;
        end
      end

      // the entries a write changed, against the captured segment
      for (int kind = 0; kind < 2; kind++) begin
        column = (kind != 0);
        count  = column ? cols_of(memory_q) : rows_of(memory_q);
        for (int e = 0; e < count; e++) begin
          old_en   = entry_enable(old_bits, memory_q, column, e);
          new_en   = entry_enable(new_bits, memory_q, column, e);
          old_line = entry_line(old_bits, memory_q, column, e);
          new_line = entry_line(new_bits, memory_q, column, e);
          if (old_en !== new_en || old_line != new_line) begin
            changed++;
            if (old_en) changed_was_enabled = 1'b1;
            if (!new_en) changed_now_disabled = 1'b1;
            if (bad_at_write_q[column?SPARE_ROWS+e : e]) changed_bad = 1'b1;
            if (mig_column !== column || int'(mig_entry) != e || int'(mig_line) != new_line)
              changed_is_command = 1'b0;
            for (int other = 0; other < count; other++) begin
              if (other != e && entry_enable(
                      old_bits, memory_q, column, other
                  ) && entry_line(
                      old_bits, memory_q, column, other
                  ) == new_line)
                changed_duplicate = 1'b1;
            end
          end
        end
      end
    end
  end

  wire write_end = end_q && op_q == OP_WRITE;
  wire restore_end = end_q && op_q == OP_RESTORE;
  wire capture_end = end_q && op_q == OP_CAPTURE;
  wire init_end = end_q && op_q == OP_INIT;

  // ------------------------------------------------------------ capture
  a_capture_keeps_ring :
  assert property (@(posedge clk) disable iff (!rst_n) capture_end |-> outside_kept && inside_kept);

  a_capture_matches_ring :
  assert property (@(posedge clk) disable iff (!rst_n) capture_end |-> old_is_captured);

  // ------------------------------------------------------------ write rotation
  a_write_other_memories_kept :
  assert property (@(posedge clk) disable iff (!rst_n) write_end |-> outside_kept);

  a_write_ring_was_captured :
  assert property (@(posedge clk) disable iff (!rst_n) write_end |-> old_is_captured);

  a_write_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) write_end |-> changed == 1);

  a_write_entry_was_free :
  assert property (@(posedge clk) disable iff (!rst_n) write_end |-> !changed_was_enabled);

  a_write_entry_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) write_end |-> !changed_now_disabled);

  a_write_entry_not_bad :
  assert property (@(posedge clk) disable iff (!rst_n) write_end |-> !changed_bad);

  a_write_line_not_repaired :
  assert property (@(posedge clk) disable iff (!rst_n) write_end |-> !changed_duplicate);

  a_write_entry_commanded :
  assert property (@(posedge clk) disable iff (!rst_n) write_end |-> changed_is_command);

  a_write_entry_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_cmd_reg |-> int'(mig_entry) < (mig_column ? cols_of(
      int'(repair_memory)
  ) : rows_of(
      int'(repair_memory)
  )));

  // ------------------------------------------------------------ restore and init
  a_restore_captured :
  assert property (@(posedge clk) disable iff (!rst_n) restore_end |-> new_is_captured);

  a_restore_other_memories_kept :
  assert property (@(posedge clk) disable iff (!rst_n) restore_end |-> outside_kept);

  a_init_zero :
  assert property (@(posedge clk) disable iff (!rst_n) init_end |-> all_zero);

  // ------------------------------------------------------------ one write per repair
  always_ff @(posedge clk) begin
    if (!rst_n || !m_chain_request) begin
      writes_q <= 0;
    end else if (write_cmd_reg) begin
      writes_q <= writes_q + 1;
    end
  end

  a_one_write_per_repair :
  assert property (@(posedge clk) disable iff (!rst_n) write_cmd_reg |-> writes_q == 0);

  a_write_with_copy :
  assert property (@(posedge clk) disable iff (!rst_n) write_cmd_reg == mig_copy_start);

  // ------------------------------------------------------------ requests and log
  a_accept_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sw_accept |-> sw_valid);

  a_log_apart :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_log_valid |=> !alloc_log_valid);

endmodule

bind hb_scr_alloc hb_scr_alloc_checker #(
    .SPARE_ROWS    (SPARE_ROWS),
    .SPARE_COLS    (SPARE_COLS),
    .MEMORIES      (MEMORIES),
    .ROW_BITS      (ROW_BITS),
    .COL_BITS      (COL_BITS),
    .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
    .MEM_SPARE_COLS(MEM_SPARE_COLS)
) u_hb_scr_alloc_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_chain_shift  (m_chain_shift),
    .m_chain_si     (m_chain_si),
    .s_chain_so     (s_chain_so),
    .m_chain_request(m_chain_request),
    .capture_cmd_reg(capture_cmd_reg),
    .write_cmd_reg  (write_cmd_reg),
    .restore_cmd_reg(restore_cmd_reg),
    .init_cmd_reg   (init_cmd_reg),
    .repair_memory  (repair_memory),
    .mig_copy_start (mig_copy_start),
    .mig_column     (mig_column),
    .mig_entry      (mig_entry),
    .mig_line       (mig_line),
    .bad_spares     (bad_spares),
    .seg_row_en     (seg_row_en),
    .seg_row_addr   (seg_row_addr),
    .seg_col_en     (seg_col_en),
    .seg_col_addr   (seg_col_addr),
    .sw_valid       (sw_valid),
    .sw_accept      (sw_accept),
    .alloc_log_valid(alloc_log_valid)
);

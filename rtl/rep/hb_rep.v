// =============================================================================
// hb_rep.v : repair encoder, segment table and chain commands
// =============================================================================

module hb_rep #(
    parameter integer                  SPARE_ROWS     = 5,
    parameter integer                  SPARE_COLS     = 5,
    parameter integer                  MEMORIES       = 16,
    parameter integer                  ROW_BITS       = 10,
    parameter integer                  COL_BITS       = 10,
    parameter         [MEMORIES*4-1:0] MEM_SPARE_ROWS = {16{4'd5}},
    parameter         [MEMORIES*4-1:0] MEM_SPARE_COLS = {16{4'd5}}
) (
    input wire clk,
    input wire rst_n,

    // commands
    input  wire                                               rep_start,
    input  wire                                               rep_cmd,
    input  wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] rep_memory,
    output wire                                               rep_done,

    // captured segment
    output wire [         SPARE_ROWS-1:0] inuse_row_en,
    output wire [SPARE_ROWS*ROW_BITS-1:0] inuse_row_addr,
    output wire [         SPARE_COLS-1:0] inuse_col_en,
    output wire [SPARE_COLS*COL_BITS-1:0] inuse_col_addr,
    output wire [                    3:0] rep_rows_used,
    output wire [                    3:0] rep_cols_used,
    output wire [                    3:0] rep_unfused,

    // new lines
    input  wire                                                     s_res_valid,
    output wire                                                     s_res_ready,
    input  wire                                                     s_res_row,
    input  wire [((ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS)-1:0] s_res_addr,
    input  wire                                                     s_res_last,
    input  wire [                                   SPARE_ROWS-1:0] ra_unusable_row,
    input  wire [                                   SPARE_COLS-1:0] ra_unusable_col,

    // chain port
    output wire m_chain_shift,
    output wire m_chain_si,
    output wire m_chain_update,
    input  wire s_chain_so,

    // ring port
    input  wire                                               s_ring_start,
    input  wire [                                        1:0] s_ring_mode,
    input  wire                                               s_ring_set_fused,
    input  wire                                               s_ring_update,
    input  wire                                               s_ring_step,
    output wire                                               s_ring_valid,
    output wire                                               s_ring_bit,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] s_ring_memory,
    output wire                                               s_ring_entry_row,
    output wire [                                        2:0] s_ring_entry,
    output wire                                               s_ring_enable,
    output wire                                               s_ring_fused,
    output wire                                               s_ring_last,
    input  wire                                               s_ring_in,
    output wire                                               s_ring_done
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer SLOTS = SPARE_ROWS + SPARE_COLS;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_INTAKE = 2'd1;
  localparam [1:0] STATE_ROTATE = 2'd2;

  // ------------------------------------------------------------ helpers
  // {carry, sum} of three bits of equal weight
  function automatic [1:0] full_add;
    input a;
    input b;
    input c;
    begin
      full_add = {(a & b) | (c & (a ^ b)), a ^ b ^ c};
    end
  endfunction

  // ones among up to ten bits, as a full-adder tree
  function automatic [3:0] count_ones;
    input [SLOTS-1:0] bits;
    reg [9:0] padded;
    reg [1:0] group_a;
    reg [1:0] group_b;
    reg [1:0] group_c;
    reg [1:0] ones_a;
    reg [1:0] ones_b;
    reg [1:0] twos_a;
    reg [1:0] twos_b;
    begin
      padded            = 10'd0;
      padded[SLOTS-1:0] = bits;
      group_a           = full_add(padded[0], padded[1], padded[2]);
      group_b           = full_add(padded[3], padded[4], padded[5]);
      group_c           = full_add(padded[6], padded[7], padded[8]);
      ones_a            = full_add(group_a[0], group_b[0], group_c[0]);
      ones_b            = full_add(ones_a[0], padded[9], 1'b0);
      twos_a            = full_add(group_a[1], group_b[1], group_c[1]);
      twos_b            = full_add(twos_a[0], ones_a[1], ones_b[1]);
      count_ones        = {twos_a[1] & twos_b[1], twos_a[1] ^ twos_b[1], twos_b[0], ones_b[0]};
    end
  endfunction

  function automatic [SPARE_ROWS-1:0] present_rows;
    input [3:0] count;
    integer index;
    begin
      for (index = 0; index < SPARE_ROWS; index = index + 1) begin
        present_rows[index] = (index < count);
      end
    end
  endfunction

  function automatic [SPARE_COLS-1:0] present_cols;
    input [3:0] count;
    integer index;
    begin
      for (index = 0; index < SPARE_COLS; index = index + 1) begin
        present_cols[index] = (index < count);
      end
    end
  endfunction

  // ------------------------------------------------------------ command state
  reg  [           1:0] state_reg;
  reg                   write_reg;
  reg  [  MEM_BITS-1:0] memory_reg;
  reg                   ready_reg;

  wire                  command_start = rep_start && (state_reg == STATE_IDLE);
  wire                  taken = s_res_valid && ready_reg;
  wire                  capture_start = command_start && (rep_cmd == CMD_CAPTURE);
  wire                  write_rotate = taken && s_res_last;
  wire                  command_done;

  wire [SPARE_ROWS-1:0] present_row = present_rows(MEM_SPARE_ROWS[memory_reg*4+:4]);
  wire [SPARE_COLS-1:0] present_col = present_cols(MEM_SPARE_COLS[memory_reg*4+:4]);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      write_reg <= 1'b0;
      ready_reg <= 1'b0;
    end else begin
      if (command_start) begin
        write_reg <= (rep_cmd == CMD_WRITE);
        ready_reg <= (rep_cmd == CMD_WRITE);
        state_reg <= (rep_cmd == CMD_WRITE) ? STATE_INTAKE : STATE_ROTATE;
      end else if (write_rotate) begin
        ready_reg <= 1'b0;
        state_reg <= STATE_ROTATE;
      end else if (command_done) begin
        state_reg <= STATE_IDLE;
      end
    end
  end

  // memory of the command, taken at its start
  always @(posedge clk) begin
    if (command_start) begin
      memory_reg <= rep_memory;
    end
  end

  // ------------------------------------------------------------ rotation engine
  wire                position_shift;
  wire [MEM_BITS-1:0] position_memory;
  wire                position_col;
  wire [         2:0] position_entry;
  wire                position_enable;
  wire                position_last;
  wire                position_fused;
  wire                chain_bit;
  reg                 table_bit;

  hb_rep_ring #(
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_ring (
      .clk             (clk),
      .rst_n           (rst_n),
      .rotate_start    (s_ring_start || capture_start || write_rotate),
      .rotate_fuse     (s_ring_start),
      .rotate_mode     (s_ring_start ? s_ring_mode : RING_READ),
      .rotate_set_fused(s_ring_start && s_ring_set_fused),
      .rotate_update   (s_ring_start ? s_ring_update : write_rotate),
      .rotate_step     (s_ring_step),
      .rotate_in       (s_ring_in),
      .write_enable    (write_reg),
      .write_memory    (memory_reg),
      .write_bit       (table_bit),
      .position_shift  (position_shift),
      .position_memory (position_memory),
      .position_col    (position_col),
      .position_entry  (position_entry),
      .position_enable (position_enable),
      .position_last   (position_last),
      .chain_bit       (chain_bit),
      .ring_valid      (s_ring_valid),
      .ring_fused      (position_fused),
      .ring_done       (s_ring_done),
      .command_done    (command_done),
      .m_chain_shift   (m_chain_shift),
      .m_chain_si      (m_chain_si),
      .m_chain_update  (m_chain_update),
      .s_chain_so      (s_chain_so)
  );

  // ------------------------------------------------------------ segment table
  // Each entry holds its enable and its address as a shift register. A
  // capture shifts the chain bits in, most significant first, and a write
  // turns the address once around while its bits go out, so the table is
  // the same after the write. The enable is never turned, so the counts
  // stay put during a write.
  reg [SPARE_ROWS-1:0] row_en_reg;
  reg [SPARE_ROWS*ROW_BITS-1:0] row_addr_reg;
  reg [SPARE_COLS-1:0] col_en_reg;
  reg [SPARE_COLS*COL_BITS-1:0] col_addr_reg;
  reg [SPARE_ROWS-1:0] row_fused_reg;
  reg [SPARE_COLS-1:0] col_fused_reg;

  wire segment_here = position_shift && (position_memory == memory_reg);
  wire table_shift = segment_here && (state_reg == STATE_ROTATE);

  // new lines fill the lowest free usable entry
  reg [SPARE_ROWS-1:0] row_free;
  reg [SPARE_COLS-1:0] col_free;
  reg [SPARE_ROWS-1:0] row_pick;
  reg [SPARE_COLS-1:0] col_pick;
  reg [SPARE_ROWS-1:0] row_here;
  reg [SPARE_COLS-1:0] col_here;
  integer entry;

  always @* begin
    row_free = ~row_en_reg & ~ra_unusable_row & present_row;
    col_free = ~col_en_reg & ~ra_unusable_col & present_col;
    row_pick = row_free & (~row_free + {{(SPARE_ROWS - 1) {1'b0}}, 1'b1});
    col_pick = col_free & (~col_free + {{(SPARE_COLS - 1) {1'b0}}, 1'b1});
    if (!taken || !s_res_row) begin
      row_pick = {SPARE_ROWS{1'b0}};
    end
    if (!taken || s_res_row) begin
      col_pick = {SPARE_COLS{1'b0}};
    end
    for (entry = 0; entry < SPARE_ROWS; entry = entry + 1) begin
      row_here[entry] = !position_col && (position_entry == entry[2:0]);
    end
    for (entry = 0; entry < SPARE_COLS; entry = entry + 1) begin
      col_here[entry] = position_col && (position_entry == entry[2:0]);
    end
  end

  // enables, cleared by every capture
  always @(posedge clk) begin
    for (entry = 0; entry < SPARE_ROWS; entry = entry + 1) begin
      if (!rst_n || capture_start) begin
        row_en_reg[entry] <= 1'b0;
      end else if (row_pick[entry]) begin
        row_en_reg[entry] <= 1'b1;
      end else if (table_shift && !write_reg && row_here[entry] && position_enable) begin
        row_en_reg[entry] <= chain_bit;
      end
    end
    for (entry = 0; entry < SPARE_COLS; entry = entry + 1) begin
      if (!rst_n || capture_start) begin
        col_en_reg[entry] <= 1'b0;
      end else if (col_pick[entry]) begin
        col_en_reg[entry] <= 1'b1;
      end else if (table_shift && !write_reg && col_here[entry] && position_enable) begin
        col_en_reg[entry] <= chain_bit;
      end
    end
  end

  // addresses, valid with their enables
  always @(posedge clk) begin
    for (entry = 0; entry < SPARE_ROWS; entry = entry + 1) begin
      if (row_pick[entry]) begin
        row_addr_reg[entry*ROW_BITS+:ROW_BITS] <= s_res_addr[ROW_BITS-1:0];
      end else if (table_shift && row_here[entry] && !position_enable) begin
        row_addr_reg[entry*ROW_BITS+:ROW_BITS] <= {
          row_addr_reg[entry*ROW_BITS+:ROW_BITS-1],
          write_reg ? row_addr_reg[entry*ROW_BITS+ROW_BITS-1] : chain_bit
        };
      end
    end
    for (entry = 0; entry < SPARE_COLS; entry = entry + 1) begin
      if (col_pick[entry]) begin
        col_addr_reg[entry*COL_BITS+:COL_BITS] <= s_res_addr[COL_BITS-1:0];
      end else if (table_shift && col_here[entry] && !position_enable) begin
        col_addr_reg[entry*COL_BITS+:COL_BITS] <= {
          col_addr_reg[entry*COL_BITS+:COL_BITS-1],
          write_reg ? col_addr_reg[entry*COL_BITS+COL_BITS-1] : chain_bit
        };
      end
    end
  end

  // Fused bits of the segment, copied as every rotation passes it, so that
  // they follow the ring's own bits. They are read only with the enables.
  always @(posedge clk) begin
    for (entry = 0; entry < SPARE_ROWS; entry = entry + 1) begin
      if (segment_here && row_here[entry]) begin
        row_fused_reg[entry] <= position_fused;
      end
    end
    for (entry = 0; entry < SPARE_COLS; entry = entry + 1) begin
      if (segment_here && col_here[entry]) begin
        col_fused_reg[entry] <= position_fused;
      end
    end
  end

  // ------------------------------------------------------------ table readout
  // bit of the write segment at the chain output position
  always @* begin
    table_bit = 1'b0;
    for (entry = 0; entry < SPARE_ROWS; entry = entry + 1) begin
      if (row_here[entry]) begin
        table_bit = position_enable ? row_en_reg[entry] : row_addr_reg[entry*ROW_BITS+ROW_BITS-1];
      end
    end
    for (entry = 0; entry < SPARE_COLS; entry = entry + 1) begin
      if (col_here[entry]) begin
        table_bit = position_enable ? col_en_reg[entry] : col_addr_reg[entry*COL_BITS+COL_BITS-1];
      end
    end
  end

  // ------------------------------------------------------------ counts
  // Recomputed every cycle from the table.
  reg [3:0] rows_used_reg;
  reg [3:0] cols_used_reg;
  reg [3:0] unfused_reg;

  always @(posedge clk) begin
    rows_used_reg <= count_ones({{SPARE_COLS{1'b0}}, row_en_reg});
    cols_used_reg <= count_ones({{SPARE_ROWS{1'b0}}, col_en_reg});
    unfused_reg   <= count_ones({col_en_reg & ~col_fused_reg, row_en_reg & ~row_fused_reg});
  end

  // ------------------------------------------------------------ outputs
  assign rep_done         = command_done;
  assign inuse_row_en     = row_en_reg;
  assign inuse_row_addr   = row_addr_reg;
  assign inuse_col_en     = col_en_reg;
  assign inuse_col_addr   = col_addr_reg;
  assign rep_rows_used    = rows_used_reg;
  assign rep_cols_used    = cols_used_reg;
  assign rep_unfused      = unfused_reg;
  assign s_res_ready      = ready_reg;

  assign s_ring_bit       = chain_bit;
  assign s_ring_memory    = position_memory;
  assign s_ring_entry_row = !position_col;
  assign s_ring_entry     = position_entry;
  assign s_ring_enable    = position_enable;
  assign s_ring_last      = position_last;
  assign s_ring_fused     = position_fused;

endmodule

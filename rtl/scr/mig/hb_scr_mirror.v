// =============================================================================
// hb_scr_mirror.v : mirror queue of functional writes to a line
// =============================================================================

module hb_scr_mirror #(
    parameter integer SPARE_ROWS = 5,
    parameter integer SPARE_COLS = 5,
    parameter integer ROW_BITS   = 10,
    parameter integer WORD_BITS  = 128
) (
    input wire clk,
    input wire rst_n,

    // line being copied
    input wire                           mirror_start,
    input wire                           mirror_clear,
    input wire                           line_column,
    input wire [                    2:0] line_entry,
    input wire [           ROW_BITS-1:0] line_row,
    input wire [                    3:0] line_mux,
    input wire [                    6:0] line_bit,
    input wire [         SPARE_ROWS-1:0] seg_row_en,
    input wire [SPARE_ROWS*ROW_BITS-1:0] seg_row_addr,
    input wire [         SPARE_COLS-1:0] seg_col_en,
    input wire [       SPARE_COLS*4-1:0] place_mux,
    input wire [       SPARE_COLS*7-1:0] place_bit,

    // copied words of a row copy, for the crossing shadow
    input wire                 copy_load,
    input wire [          3:0] copy_load_mux,
    input wire [WORD_BITS-1:0] copy_load_word,
    input wire                 cross_written,
    input wire                 cross_enable,

    // functional writes
    input wire                 rep_snoop_valid,
    input wire [ ROW_BITS+3:0] rep_snoop_addr,
    input wire [WORD_BITS-1:0] rep_snoop_wdata,
    input wire                 wback_valid,
    input wire [ ROW_BITS-1:0] wback_row,

    // read data of a mirror read-modify-write
    input wire                 capture_valid,
    input wire                 capture_slot,
    input wire                 capture_epoch,
    input wire [WORD_BITS-1:0] capture_word,

    // access request
    output reg                  req_valid,
    output reg                  req_write,
    output reg  [ ROW_BITS+3:0] req_addr,
    output reg  [WORD_BITS-1:0] req_wdata,
    output reg                  req_spare_row,
    output reg                  req_spare_col,
    output reg                  req_slot,
    output reg                  req_epoch,
    input  wire                 req_taken,
    input  wire                 req_first,

    // state
    output wire                  mirror_hold,
    output wire                  queue_full,
    output wire                  queue_empty,
    output wire                  mirror_idle,
    output wire                  mirror_open,
    output wire [SPARE_COLS-1:0] mirror_shadow,
    output wire                  mirror_retry
);

  localparam integer ADDR_BITS = ROW_BITS + 4;
  localparam integer INDEX_BITS = 3;

  localparam [1:0] SLOT_PENDING = 2'd0;
  localparam [1:0] SLOT_READ = 2'd1;
  localparam [1:0] SLOT_READY = 2'd2;

  // ---------------------------------------------------------------- field helpers
  function [ROW_BITS-1:0] spare_row_field;
    input [INDEX_BITS-1:0] index;
    integer bit_index;
    begin
      spare_row_field = {ROW_BITS{1'b0}};
      for (
          bit_index = 0;
          (bit_index < INDEX_BITS) && (bit_index < ROW_BITS);
          bit_index = bit_index + 1
      ) begin
        spare_row_field[bit_index] = index[bit_index];
      end
    end
  endfunction

  function select_bit;
    input [WORD_BITS-1:0] word;
    input [6:0] index;
    integer bit_index;
    begin
      select_bit = 1'b0;
      for (bit_index = 0; bit_index < WORD_BITS; bit_index = bit_index + 1) begin
        if (index == bit_index[6:0]) begin
          select_bit = word[bit_index];
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------- state
  reg active_reg;
  reg [1:0] valid_reg;
  reg [1:0] retry_reg;
  reg [1:0] epoch_reg;
  reg [1:0] cross_reg;
  reg [1:0] value_reg;
  reg [1:0] state_reg[0:1];
  reg [ROW_BITS-1:0] row_reg[0:1];
  reg [3:0] mux_reg[0:1];
  reg [INDEX_BITS-1:0] index_reg[0:1];
  reg [WORD_BITS-1:0] word_reg[0:1];
  reg head_reg;
  reg [SPARE_COLS-1:0] shadow_reg;
  reg dirty_reg;

  // ---------------------------------------------------------------- snoop decode
  wire [ROW_BITS-1:0] snoop_row = rep_snoop_addr[ADDR_BITS-1:4];
  wire [3:0] snoop_mux = rep_snoop_addr[3:0];
  wire snoop = active_reg && rep_snoop_valid;
  wire line_hit = snoop && (line_column ? (snoop_mux == line_mux) : (snoop_row == line_row));
  wire snoop_value = select_bit(rep_snoop_wdata, line_bit);

  reg [1:0] row_match;
  reg [1:0] word_match;
  reg [1:0] started;
  reg [1:0] wback_match;
  integer slot;
  integer queue_slot;

  always @(*) begin
    for (slot = 0; slot < 2; slot = slot + 1) begin
      row_match[slot]  = valid_reg[slot] && (row_reg[slot] == snoop_row);
      wback_match[slot] = valid_reg[slot] && (row_reg[slot] == wback_row);
      word_match[slot] = row_match[slot] && (mux_reg[slot] == snoop_mux);
      started[slot]    = (state_reg[slot] != SLOT_PENDING);
    end
  end

  // A column entry owns its whole row. A write to the row after the entry's
  // read makes the other spare-column bits that it writes back stale.
  wire [1:0] cancel = ({2{snoop && line_column}} & row_match & started)
                     | ({2{wback_valid && line_column}} & wback_match & started);
  wire [1:0] merge = {2{line_hit}} & (line_column ? row_match : word_match);
  wire enqueue = line_hit && (merge == 2'b00);
  wire enqueue_slot = valid_reg[0];

  // spare row of a repaired row
  reg snoop_cross;
  reg [INDEX_BITS-1:0] snoop_index;
  integer row_entry;

  always @(*) begin
    snoop_cross = 1'b0;
    snoop_index = {INDEX_BITS{1'b0}};
    for (row_entry = SPARE_ROWS - 1; row_entry >= 0; row_entry = row_entry - 1) begin
      if (seg_row_en[row_entry] && (seg_row_addr[row_entry*ROW_BITS+:ROW_BITS] == snoop_row)) begin
        snoop_cross = 1'b1;
        snoop_index = row_entry[INDEX_BITS-1:0];
      end
    end
  end

  // ---------------------------------------------------------------- request
  wire [1:0] wants;
  assign wants[0] = valid_reg[0] && (!line_column || (state_reg[0] != SLOT_READ));
  assign wants[1] = valid_reg[1] && (!line_column || (state_reg[1] != SLOT_READ));

  wire pick_slot = wants[head_reg] ? head_reg : !head_reg;
  wire pick_entry = |wants;
  wire pick_cross = !pick_entry && dirty_reg && cross_enable;
  wire [ROW_BITS-1:0] spare_line = spare_row_field(line_entry);

  always @(*) begin
    req_valid     = pick_entry || pick_cross;
    req_write     = 1'b1;
    req_addr      = {spare_line, 4'd0};
    req_wdata     = {WORD_BITS{1'b0}};
    req_spare_row = 1'b1;
    req_spare_col = 1'b1;
    req_slot      = pick_slot;
    req_epoch     = epoch_reg[pick_slot];
    if (pick_cross) begin
      req_wdata[SPARE_COLS-1:0] = shadow_reg;
    end else if (!line_column) begin
      req_addr      = {spare_line, mux_reg[pick_slot]};
      req_wdata     = word_reg[pick_slot];
      req_spare_col = 1'b0;
    end else begin
      req_write     = (state_reg[pick_slot] == SLOT_READY);
      req_wdata     = word_reg[pick_slot];
      req_spare_row = cross_reg[pick_slot];
      if (cross_reg[pick_slot]) begin
        req_addr = {spare_row_field(index_reg[pick_slot]), 4'd0};
      end else begin
        req_addr = {row_reg[pick_slot], 4'd0};
      end
    end
  end

  wire [1:0] taken;
  assign taken[0] = req_taken && pick_entry && (pick_slot == 1'b0);
  assign taken[1] = req_taken && pick_entry && (pick_slot == 1'b1);
  wire [1:0] leave;
  assign leave[0] = taken[0] && (!line_column || (state_reg[0] == SLOT_READY));
  assign leave[1] = taken[1] && (!line_column || (state_reg[1] == SLOT_READY));

  // ---------------------------------------------------------------- occupancy
  wire [1:0] valid_next = (valid_reg & ~leave) | ({enqueue_slot, !enqueue_slot} & {2{enqueue}});
  wire [1:0] count_next = {1'b0, valid_next[0]} + {1'b0, valid_next[1]};

  always @(posedge clk) begin
    if (!rst_n || mirror_clear) begin
      active_reg <= 1'b0;
      valid_reg  <= 2'b00;
      head_reg   <= 1'b0;
    end else begin
      active_reg <= active_reg || mirror_start;
      valid_reg  <= valid_next;
      if (valid_next == 2'b11) begin
        if (valid_reg != 2'b11) begin
          head_reg <= !valid_reg[0];
        end
      end else begin
        head_reg <= valid_next[1];
      end
    end
  end

  // ---------------------------------------------------------------- entries
  wire [WORD_BITS-1:0] entry_mask = {{(WORD_BITS - 1) {1'b0}}, 1'b1} << line_entry;

  always @(posedge clk) begin
    for (queue_slot = 0; queue_slot < 2; queue_slot = queue_slot + 1) begin
      if (!rst_n || mirror_clear) begin
        state_reg[queue_slot] <= SLOT_PENDING;
        retry_reg[queue_slot] <= 1'b0;
        epoch_reg[queue_slot] <= 1'b0;
      end else if (enqueue && (enqueue_slot == queue_slot[0])) begin
        state_reg[queue_slot] <= SLOT_PENDING;
        retry_reg[queue_slot] <= 1'b0;
        row_reg[queue_slot]   <= snoop_row;
        mux_reg[queue_slot]   <= snoop_mux;
        cross_reg[queue_slot] <= snoop_cross;
        index_reg[queue_slot] <= snoop_index;
        value_reg[queue_slot] <= snoop_value;
        word_reg[queue_slot]  <= rep_snoop_wdata;
      end else begin
        // restart under hold
        if (cancel[queue_slot]) begin
          state_reg[queue_slot] <= SLOT_PENDING;
          retry_reg[queue_slot] <= 1'b1;
          epoch_reg[queue_slot] <= !epoch_reg[queue_slot];
        end else if (leave[queue_slot]) begin
          retry_reg[queue_slot] <= 1'b0;
        end else if (taken[queue_slot] && line_column) begin
          state_reg[queue_slot] <= SLOT_READ;
        end else if (capture_valid && (capture_slot == queue_slot[0]) && (capture_epoch == epoch_reg[queue_slot])
                     && (state_reg[queue_slot] == SLOT_READ)) begin
          state_reg[queue_slot] <= SLOT_READY;
          word_reg[queue_slot]  <= value_reg[queue_slot] ? (capture_word | entry_mask)
                                             : (capture_word & ~entry_mask);
        end

        // newer data of the same word
        if (merge[queue_slot]) begin
          value_reg[queue_slot] <= snoop_value;
          if (!line_column) begin
            word_reg[queue_slot] <= rep_snoop_wdata;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- crossing shadow
  reg     [SPARE_COLS-1:0] shadow_next;
  reg                      shadow_touch;
  integer                  column;

  always @(*) begin
    shadow_next  = shadow_reg;
    shadow_touch = 1'b0;
    for (column = 0; column < SPARE_COLS; column = column + 1) begin
      if (copy_load && seg_col_en[column] && (place_mux[column*4+:4] == copy_load_mux)) begin
        shadow_next[column] = select_bit(copy_load_word, place_bit[column*7+:7]);
      end
      if (snoop && !line_column && (snoop_row == line_row) && seg_col_en[column]
          && (place_mux[column*4+:4] == snoop_mux)) begin
        shadow_next[column] = select_bit(rep_snoop_wdata, place_bit[column*7+:7]);
        shadow_touch        = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || mirror_clear) begin
      shadow_reg <= {SPARE_COLS{1'b0}};
      dirty_reg  <= 1'b0;
    end else begin
      shadow_reg <= shadow_next;
      dirty_reg  <= (dirty_reg && !(req_taken && pick_cross) && !cross_written) || shadow_touch;
    end
  end

  // ---------------------------------------------------------------- status
  wire [1:0] retry_hold;
  assign retry_hold[0] = retry_reg[0] && !(req_first && pick_entry && !pick_slot && (state_reg[0] == SLOT_READY));
  assign retry_hold[1] = retry_reg[1] && !(req_first && pick_entry && pick_slot && (state_reg[1] == SLOT_READY));

  assign mirror_hold = (|retry_hold) || (|cancel);
  assign queue_full = (count_next == 2'd2);
  assign queue_empty = (count_next == 2'd0) && !(dirty_reg && cross_enable && !(req_taken && pick_cross));
  assign mirror_idle = (valid_reg == 2'b00) && !dirty_reg;
  assign mirror_open = |(valid_reg & started);
  assign mirror_shadow = shadow_reg;
  assign mirror_retry = |retry_reg;

endmodule

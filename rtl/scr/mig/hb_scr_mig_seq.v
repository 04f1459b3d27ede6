// =============================================================================
// hb_scr_mig_seq.v : spare test, copy and window sequencer
// =============================================================================

module hb_scr_mig_seq #(
    parameter integer SPARE_ROWS = 5,
    parameter integer SPARE_COLS = 5,
    parameter integer ROW_BITS   = 10,
    parameter integer COL_BITS   = 10,
    parameter integer WORD_BITS  = 128
) (
    input wire clk,
    input wire rst_n,

    // commands
    input wire                                                     mig_test_start,
    input wire                                                     mig_copy_start,
    input wire                                                     mig_window_start,
    input wire                                                     mig_check_start,
    input wire                                                     mig_abort,
    input wire                                                     mig_column,
    input wire [                                              2:0] mig_entry,
    input wire [((ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS)-1:0] mig_line,
    input wire [                                     ROW_BITS+3:0] mig_target_addr,

    // spare lines in use
    input wire [SPARE_ROWS*ROW_BITS-1:0] seg_row_addr,
    input wire [         SPARE_ROWS-1:0] row_used,
    input wire [         SPARE_COLS-1:0] col_used,

    // geometry
    input wire                place_busy,
    input wire [ROW_BITS-1:0] row_limit,
    input wire [         3:0] mux_limit,

    // read-modify-write and copied word
    input wire                 cancel,
    input wire                 keep_channel,
    input wire                 data_valid,
    input wire [WORD_BITS-1:0] data_word,
    input wire                 copy_cancel,
    input wire                 copy_word_hit,
    input wire                 ecc_wait,
    input wire [WORD_BITS-1:0] copy_word,
    input wire                 copy_bit,

    // channel and results
    input wire                 main_taken,
    input wire [WORD_BITS-1:0] entry_mask,
    input wire [WORD_BITS-1:0] raw_word,
    input wire                 main_capture,
    input wire                 ecc_hit,
    input wire [          1:0] ecc_class,
    input wire                 lines_empty,

    // mirror
    input wire                  mirror_idle,
    input wire [SPARE_COLS-1:0] mirror_shadow,

    // step access
    output reg                 main_valid,
    output reg                 main_write,
    output reg [ ROW_BITS+3:0] main_addr,
    output reg [WORD_BITS-1:0] main_wdata,
    output reg                 main_spare_row,
    output reg                 main_spare_col,
    output reg                 main_read_pattern,
    output reg                 main_read_cross,
    output reg                 main_read_bit,
    output reg                 main_read_capture,
    output reg                 main_read_ecc,
    output reg [          2:0] main_argument,

    // copy into the mirror
    output reg        copy_load,
    output wire [3:0] copy_mux,
    output wire       cross_written,

    // control and status
    output wire flush,
    output wire start_copy,
    output wire start_window,
    output wire window_open,
    output wire test_done,
    output wire copy_done,
    output wire copy_abort,
    output wire check_done,

    // step decodes
    output wire [ROW_BITS-1:0] row_count,
    output wire [ROW_BITS-1:0] owner_row,
    output wire                rmw_first,
    output wire                rmw_final,
    output wire                copy_reading,
    output wire                copy_writing,
    output wire                copy_settled,
    output wire                copy_close
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_scr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ADDR_BITS = ROW_BITS + SCR_MUX_BITS;
  localparam integer INDEX_BITS = 3;
  localparam integer COUNT_BITS = 4;
  localparam [COUNT_BITS-1:0] SPARE_ROW_COUNT = SPARE_ROWS[COUNT_BITS-1:0];

  // ---------------------------------------------------------------- sequencer states
  localparam integer STATE_BITS = 5;
  localparam [STATE_BITS-1:0] ST_IDLE = 5'd0;
  localparam [STATE_BITS-1:0] ST_ROW_TEST = 5'd1;
  localparam [STATE_BITS-1:0] ST_CROSS_TEST = 5'd2;
  localparam [STATE_BITS-1:0] ST_COL_SETUP = 5'd3;
  localparam [STATE_BITS-1:0] ST_COL_READ = 5'd4;
  localparam [STATE_BITS-1:0] ST_COL_WAIT = 5'd5;
  localparam [STATE_BITS-1:0] ST_COL_ZERO = 5'd6;
  localparam [STATE_BITS-1:0] ST_COL_CHECK_ZERO = 5'd7;
  localparam [STATE_BITS-1:0] ST_COL_ONE = 5'd8;
  localparam [STATE_BITS-1:0] ST_COL_CHECK_ONE = 5'd9;
  localparam [STATE_BITS-1:0] ST_TEST_WAIT = 5'd10;
  localparam [STATE_BITS-1:0] ST_PLACE = 5'd11;
  localparam [STATE_BITS-1:0] ST_ROW_COPY_READ = 5'd12;
  localparam [STATE_BITS-1:0] ST_ROW_COPY_WAIT = 5'd13;
  localparam [STATE_BITS-1:0] ST_ROW_COPY_WRITE = 5'd14;
  localparam [STATE_BITS-1:0] ST_ROW_COPY_CROSS = 5'd15;
  localparam [STATE_BITS-1:0] ST_COPY_SETUP = 5'd16;
  localparam [STATE_BITS-1:0] ST_COPY_READ = 5'd17;
  localparam [STATE_BITS-1:0] ST_COPY_CELLS = 5'd18;
  localparam [STATE_BITS-1:0] ST_COPY_WAIT = 5'd19;
  localparam [STATE_BITS-1:0] ST_COPY_WRITE = 5'd20;
  localparam [STATE_BITS-1:0] ST_COPY_DONE = 5'd21;
  localparam [STATE_BITS-1:0] ST_MIRROR = 5'd22;
  localparam [STATE_BITS-1:0] ST_WINDOW = 5'd23;
  localparam [STATE_BITS-1:0] ST_CHECK_READ = 5'd24;
  localparam [STATE_BITS-1:0] ST_CHECK_WAIT = 5'd25;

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

  function [WORD_BITS-1:0] pattern;
    input [1:0] kind;
    input parity;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < WORD_BITS; bit_index = bit_index + 1) begin
        pattern[bit_index] = kind[1] & (bit_index[0] ^ parity);
      end
      if (kind[0]) begin
        pattern = ~pattern;
      end
    end
  endfunction

  // ---------------------------------------------------------------- registers
  reg [STATE_BITS-1:0] state_reg;
  reg [ROW_BITS-1:0] row_count_reg;
  reg [3:0] mux_count_reg;
  reg [2:0] step_reg;
  reg [COUNT_BITS-1:0] index_reg;
  reg spare_phase_reg;
  reg target_cross_reg;
  reg [ROW_BITS-1:0] target_row_reg;
  reg [ROW_BITS-1:0] owner_row_reg;

  wire [ROW_BITS-1:0] line_row = mig_line[ROW_BITS-1:0];
  wire [3:0] line_mux = mig_target_addr[3:0];
  wire [ROW_BITS-1:0] spare_line = spare_row_field(mig_entry);

  // ---------------------------------------------------------------- row lookup
  reg row_repaired;
  reg [INDEX_BITS-1:0] row_spare;
  integer row_entry;
  integer spare_entry;

  always @(*) begin
    row_repaired = 1'b0;
    row_spare    = {INDEX_BITS{1'b0}};
    for (row_entry = SPARE_ROWS - 1; row_entry >= 0; row_entry = row_entry - 1) begin
      if (row_used[row_entry] && (seg_row_addr[row_entry*ROW_BITS+:ROW_BITS] == row_count_reg)) begin
        row_repaired = 1'b1;
        row_spare    = row_entry[INDEX_BITS-1:0];
      end
    end
  end

  // spare row at the index
  reg                spare_used;
  reg [ROW_BITS-1:0] spare_owner;

  always @(*) begin
    spare_used  = 1'b0;
    spare_owner = {ROW_BITS{1'b0}};
    for (spare_entry = 0; spare_entry < SPARE_ROWS; spare_entry = spare_entry + 1) begin
      if (index_reg == spare_entry[COUNT_BITS-1:0]) begin
        spare_used  = row_used[spare_entry];
        spare_owner = seg_row_addr[spare_entry*ROW_BITS+:ROW_BITS];
      end
    end
  end

  // ---------------------------------------------------------------- request
  wire [ADDR_BITS-1:0] target_addr = {target_row_reg, 4'd0};


  always @(*) begin
    main_valid        = 1'b1;
    main_write        = 1'b0;
    main_addr         = target_addr;
    main_wdata        = data_word;
    main_spare_row    = target_cross_reg;
    main_spare_col    = 1'b1;
    main_read_pattern = 1'b0;
    main_read_cross   = 1'b0;
    main_read_bit     = 1'b0;
    main_read_capture = 1'b0;
    main_read_ecc     = 1'b0;
    main_argument     = 3'd0;
    case (state_reg)
      ST_ROW_TEST: begin
        main_write        = !step_reg[0];
        main_addr         = {spare_line, mux_count_reg};
        main_wdata        = pattern(step_reg[2:1], mux_count_reg[0]);
        main_spare_row    = 1'b1;
        main_spare_col    = 1'b0;
        main_read_pattern = 1'b1;
        main_argument     = {step_reg[2:1], mux_count_reg[0]};
      end
      ST_CROSS_TEST: begin
        main_write      = !step_reg[0];
        main_addr       = {spare_line, 4'd0};
        main_wdata      = {WORD_BITS{step_reg[1]}};
        main_spare_row  = 1'b1;
        main_read_cross = 1'b1;
        main_argument   = {2'd0, step_reg[1]};
      end
      // first read of a read-modify-write
      ST_COL_READ, ST_COPY_CELLS: begin
        main_read_capture = 1'b1;
      end
      // The zero write goes out with the raw result, which keeps a retried
      // test within the ready-low bound of a queued column entry.
      ST_COL_WAIT: begin
        main_valid = main_capture;
        main_write = 1'b1;
        main_wdata = raw_word & ~entry_mask;
      end
      ST_COL_ZERO: begin
        main_write = 1'b1;
        main_wdata = data_word & ~entry_mask;
      end
      ST_COL_CHECK_ZERO: begin
        main_read_bit = 1'b1;
      end
      ST_COL_ONE: begin
        main_write = 1'b1;
        main_wdata = data_word | entry_mask;
      end
      ST_COL_CHECK_ONE: begin
        main_read_bit = 1'b1;
        main_argument = 3'd1;
      end
      ST_ROW_COPY_READ: begin
        main_addr      = {line_row, mux_count_reg};
        main_spare_row = 1'b0;
        main_spare_col = 1'b0;
        main_read_ecc  = 1'b1;
      end
      ST_ROW_COPY_WRITE: begin
        main_write     = 1'b1;
        main_addr      = {spare_line, mux_count_reg};
        main_wdata     = copy_word;
        main_spare_row = 1'b1;
        main_spare_col = 1'b0;
      end
      ST_ROW_COPY_CROSS: begin
        main_write                 = 1'b1;
        main_addr                  = {spare_line, 4'd0};
        main_wdata                 = {WORD_BITS{1'b0}};
        main_wdata[SPARE_COLS-1:0] = mirror_shadow;
        main_spare_row             = 1'b1;
      end
      ST_COPY_READ: begin
        main_addr      = {row_count_reg, line_mux};
        main_spare_row = 1'b0;
        main_spare_col = 1'b0;
        main_read_ecc  = 1'b1;
      end
      ST_COPY_WRITE: begin
        main_write = 1'b1;
        main_wdata = copy_bit ? (data_word | entry_mask) : (data_word & ~entry_mask);
      end
      // The engine channel is kept for the whole window, so no write-back of
      // the fix unit can cancel a queued read-modify-write and stretch the
      // window. The filler read of the target word is discarded.
      ST_WINDOW: begin
        main_addr      = mig_target_addr;
        main_spare_row = 1'b0;
        main_spare_col = 1'b0;
      end
      ST_CHECK_READ: begin
        main_addr      = mig_target_addr;
        main_spare_row = 1'b0;
        main_spare_col = 1'b0;
        main_read_ecc  = 1'b1;
      end
      default: begin
        main_valid = 1'b0;
      end
    endcase

    if (!main_valid && keep_channel) begin
      main_valid     = 1'b1;
      main_write     = 1'b0;
      main_addr      = mig_target_addr;
      main_spare_row = 1'b0;
      main_spare_col = 1'b0;
    end
  end


  wire ecc_uncorr = (ecc_class == CLS_UNCORR);

  // ---------------------------------------------------------------- sequencer
  wire start_test = mig_test_start && (state_reg == ST_IDLE);
  assign start_copy = mig_copy_start && (state_reg == ST_IDLE);
  wire start_check = mig_check_start && (state_reg == ST_IDLE);
  assign start_window = mig_window_start && (state_reg == ST_MIRROR);
  wire last_row = (row_count_reg == row_limit);
  wire last_mux = (mux_count_reg == mux_limit);
  assign copy_abort = ecc_hit && ecc_uncorr && ((state_reg == ST_ROW_COPY_WAIT) || (state_reg >= ST_COPY_SETUP
                    && state_reg <= ST_COPY_WRITE));
  assign cross_written = (state_reg == ST_ROW_COPY_CROSS) && main_taken;

  reg [STATE_BITS-1:0] state_next;

  assign flush = mig_abort || copy_abort;

  always @(*) begin
    state_next = state_reg;
    copy_load  = 1'b0;
    case (state_reg)
      ST_IDLE: begin
        if (start_test) begin
          state_next = mig_column ? ST_COL_SETUP : ST_ROW_TEST;
        end else if (start_copy) begin
          if (mig_column) begin
            state_next = ST_COPY_SETUP;
          end else begin
            state_next = (col_used == {SPARE_COLS{1'b0}}) ? ST_ROW_COPY_READ : ST_PLACE;
          end
        end else if (start_check) begin
          state_next = ST_CHECK_READ;
        end
      end

      // spare row test
      ST_ROW_TEST: begin
        if (main_taken && (step_reg == 3'd7) && last_mux) begin
          state_next = (col_used != {SPARE_COLS{1'b0}}) ? ST_CROSS_TEST : ST_TEST_WAIT;
        end
      end
      ST_CROSS_TEST: begin
        if (main_taken && (step_reg == 3'd3)) begin
          state_next = ST_TEST_WAIT;
        end
      end

      // spare column test
      ST_COL_SETUP: begin
        if (spare_phase_reg) begin
          if (index_reg >= SPARE_ROW_COUNT) begin
            state_next = ST_TEST_WAIT;
          end else if (spare_used) begin
            state_next = ST_COL_READ;
          end
        end else if (!row_repaired) begin
          state_next = ST_COL_READ;
        end
      end
      ST_COL_READ: begin
        if (main_taken) begin
          state_next = ST_COL_WAIT;
        end
      end
      ST_COL_WAIT: begin
        if (cancel) begin
          state_next = ST_COL_READ;
        end else if (main_capture && main_taken) begin
          state_next = ST_COL_CHECK_ZERO;
        end else if (data_valid || main_capture) begin
          state_next = ST_COL_ZERO;
        end
      end
      ST_COL_ZERO, ST_COL_CHECK_ZERO, ST_COL_ONE: begin
        if (cancel) begin
          state_next = ST_COL_READ;
        end else if (main_taken) begin
          state_next = state_reg + 5'd1;
        end
      end
      ST_COL_CHECK_ONE: begin
        if (main_taken) begin
          state_next = ST_COL_SETUP;
        end
      end
      ST_TEST_WAIT: begin
        if (lines_empty) begin
          state_next = ST_IDLE;
        end
      end

      // column places of the spare columns in use
      ST_PLACE: begin
        if (!place_busy) begin
          state_next = ST_ROW_COPY_READ;
        end
      end

      // row copy
      ST_ROW_COPY_READ: begin
        if (main_taken) begin
          state_next = ST_ROW_COPY_WAIT;
        end
      end
      ST_ROW_COPY_WAIT: begin
        if (ecc_hit) begin
          copy_load = !ecc_uncorr && !copy_cancel;
          if (ecc_uncorr) begin
            state_next = ST_IDLE;
          end else if (!copy_cancel) begin
            state_next = ST_ROW_COPY_WRITE;
          end else if (last_mux) begin
            state_next = (col_used != {SPARE_COLS{1'b0}}) ? ST_ROW_COPY_CROSS : ST_COPY_DONE;
          end else begin
            state_next = ST_ROW_COPY_READ;
          end
        end
      end
      ST_ROW_COPY_WRITE: begin
        if (main_taken || copy_word_hit) begin
          if (last_mux) begin
            state_next = (col_used != {SPARE_COLS{1'b0}}) ? ST_ROW_COPY_CROSS : ST_COPY_DONE;
          end else begin
            state_next = ST_ROW_COPY_READ;
          end
        end
      end
      ST_ROW_COPY_CROSS: begin
        if (main_taken) begin
          state_next = ST_COPY_DONE;
        end
      end

      // column copy
      ST_COPY_SETUP: begin
        state_next = ST_COPY_READ;
      end
      ST_COPY_READ: begin
        if (main_taken) begin
          state_next = ST_COPY_CELLS;
        end
      end
      ST_COPY_CELLS: begin
        if (main_taken) begin
          state_next = ST_COPY_WAIT;
        end
      end
      ST_COPY_WAIT: begin
        if (ecc_hit && ecc_uncorr) begin
          state_next = ST_IDLE;
        end else if (cancel) begin
          state_next = ST_COPY_CELLS;
        end else if ((!ecc_wait || ecc_hit) && (data_valid || main_capture)) begin
          if (copy_cancel) begin
            state_next = last_row ? ST_COPY_DONE : ST_COPY_SETUP;
          end else begin
            state_next = ST_COPY_WRITE;
          end
        end
      end
      ST_COPY_WRITE: begin
        if (copy_word_hit || main_taken) begin
          state_next = last_row ? ST_COPY_DONE : ST_COPY_SETUP;
        end else if (cancel) begin
          state_next = ST_COPY_CELLS;
        end
      end
      ST_COPY_DONE: begin
        state_next = ST_MIRROR;
      end

      // update window
      ST_MIRROR: begin
        if (start_window) begin
          state_next = ST_WINDOW;
        end
      end
      ST_WINDOW: begin
        if (mirror_idle) begin
          state_next = ST_IDLE;
        end
      end

      // check read
      ST_CHECK_READ: begin
        if (main_taken) begin
          state_next = ST_CHECK_WAIT;
        end
      end
      ST_CHECK_WAIT: begin
        if (ecc_hit) begin
          state_next = ST_IDLE;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  // ---------------------------------------------------------------- sequencer registers
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // counters
  always @(posedge clk) begin
    if (!rst_n) begin
      row_count_reg   <= {ROW_BITS{1'b0}};
      mux_count_reg   <= 4'd0;
      step_reg        <= 3'd0;
      index_reg       <= {COUNT_BITS{1'b0}};
      spare_phase_reg <= 1'b0;
    end else if (start_test || start_copy) begin
      row_count_reg   <= {ROW_BITS{1'b0}};
      mux_count_reg   <= 4'd0;
      step_reg        <= 3'd0;
      index_reg       <= {COUNT_BITS{1'b0}};
      spare_phase_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_ROW_TEST: begin
          if (main_taken) begin
            step_reg <= step_reg + 3'd1;
            if (step_reg == 3'd7) begin
              mux_count_reg <= mux_count_reg + 4'd1;
            end
          end
        end
        ST_CROSS_TEST: begin
          if (main_taken) begin
            step_reg <= step_reg + 3'd1;
          end
        end
        ST_COL_SETUP: begin
          if (spare_phase_reg) begin
            if ((index_reg < SPARE_ROW_COUNT) && !spare_used) begin
              index_reg <= index_reg + 1'b1;
            end
          end else if (row_repaired) begin
            row_count_reg   <= row_count_reg + 1'b1;
            spare_phase_reg <= last_row;
          end
        end
        ST_COL_CHECK_ONE: begin
          if (main_taken) begin
            if (spare_phase_reg) begin
              index_reg <= index_reg + 1'b1;
            end else begin
              row_count_reg   <= row_count_reg + 1'b1;
              spare_phase_reg <= last_row;
            end
          end
        end
        ST_ROW_COPY_WAIT, ST_ROW_COPY_WRITE: begin
          if (state_next == ST_ROW_COPY_READ) begin
            mux_count_reg <= mux_count_reg + 4'd1;
          end
        end
        ST_COPY_WAIT, ST_COPY_WRITE: begin
          if (state_next == ST_COPY_SETUP) begin
            row_count_reg <= row_count_reg + 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // read-modify-write target and owner row
  always @(posedge clk) begin
    if (!rst_n) begin
      target_cross_reg <= 1'b0;
      target_row_reg   <= {ROW_BITS{1'b0}};
      owner_row_reg    <= {ROW_BITS{1'b0}};
    end else if ((state_reg == ST_COL_SETUP) && spare_phase_reg) begin
      target_cross_reg <= 1'b1;
      target_row_reg   <= spare_row_field(index_reg[INDEX_BITS-1:0]);
      owner_row_reg    <= spare_owner;
    end else if ((state_reg == ST_COL_SETUP) || (state_reg == ST_COPY_SETUP)) begin
      target_cross_reg <= row_repaired;
      target_row_reg   <= row_repaired ? spare_row_field(row_spare) : row_count_reg;
      owner_row_reg    <= row_count_reg;
    end
  end

  // ---------------------------------------------------------------- status
  assign row_count = row_count_reg;
  assign owner_row = owner_row_reg;
  assign copy_mux = mux_count_reg;
  assign rmw_first = (state_reg == ST_COL_READ) || (state_reg == ST_COPY_CELLS);
  assign rmw_final = (state_reg == ST_COL_ONE) || (state_reg == ST_COPY_WRITE);
  assign copy_reading = (state_reg == ST_ROW_COPY_READ) || (state_reg == ST_COPY_READ);
  assign copy_writing = (state_reg == ST_COPY_WRITE);
  assign copy_settled = (state_reg == ST_COPY_WAIT) && (state_next == ST_COPY_SETUP || state_next == ST_COPY_DONE);
  assign copy_close   = (state_next == ST_ROW_COPY_READ) || (state_next == ST_COPY_SETUP)
                        || (state_next == ST_ROW_COPY_CROSS) || (state_next == ST_COPY_DONE);
  assign window_open = (state_reg == ST_WINDOW);
  assign test_done = (state_reg == ST_TEST_WAIT) && lines_empty;
  assign copy_done = (state_reg == ST_COPY_DONE);
  assign check_done = (state_reg == ST_CHECK_WAIT) && ecc_hit;

endmodule

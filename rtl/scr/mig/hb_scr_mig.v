// =============================================================================
// hb_scr_mig.v : spare test, live copy and update window
// =============================================================================

module hb_scr_mig #(
    parameter integer                   SPARE_ROWS     = 5,
    parameter integer                   SPARE_COLS     = 5,
    parameter integer                   MEMORIES       = 16,
    parameter integer                   ROW_BITS       = 10,
    parameter integer                   COL_BITS       = 10,
    parameter integer                   WORD_BITS      = 128,
    parameter         [MEMORIES*16-1:0] MEM_ROWS       = {MEMORIES{16'd1024}},
    parameter         [ MEMORIES*4-1:0] MEM_MUX_LOG2   = {MEMORIES{4'd3}},
    parameter         [ MEMORIES*8-1:0] MEM_WIDTH      = {MEMORIES{8'd128}},
    parameter         [   MEMORIES-1:0] MEM_INTERLEAVE = {MEMORIES{1'b0}},
    parameter         [ MEMORIES*4-1:0] MEM_SPARE_ROWS = {MEMORIES{4'd5}},
    parameter         [ MEMORIES*4-1:0] MEM_SPARE_COLS = {MEMORIES{4'd5}}
) (
    input wire clk,
    input wire rst_n,

    // commands
    input wire                                                     mig_test_start,
    input wire                                                     mig_copy_start,
    input wire                                                     mig_window_start,
    input wire                                                     mig_check_start,
    input wire                                                     mig_abort,
    input wire [      ((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] repair_memory,
    input wire                                                     mig_column,
    input wire [                                              2:0] mig_entry,
    input wire [((ROW_BITS > COL_BITS) ? ROW_BITS : COL_BITS)-1:0] mig_line,
    input wire [                                     ROW_BITS+3:0] mig_target_addr,
    input wire [                                              6:0] mig_target_bit,

    // captured segment
    input wire [         SPARE_ROWS-1:0] seg_row_en,
    input wire [SPARE_ROWS*ROW_BITS-1:0] seg_row_addr,
    input wire [         SPARE_COLS-1:0] seg_col_en,
    input wire [SPARE_COLS*COL_BITS-1:0] seg_col_addr,

    // status
    output wire                mig_test_done,
    output wire                mig_test_fail,
    output wire                mig_copy_done,
    output wire                mig_copy_abort,
    output wire [ROW_BITS+3:0] mig_copy_abort_addr,
    output wire                mig_window_drained,
    output wire                mig_check_done,
    output wire [         1:0] mig_check_class,

    // ready of the repair memory low in the next cycle
    output wire mig_hold,

    // engine access request
    output wire                                               mig_req_valid,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] mig_req_memory,
    output wire                                               mig_req_write,
    output wire [                               ROW_BITS+3:0] mig_req_addr,
    output wire [                              WORD_BITS-1:0] mig_req_wdata,
    output wire                                               mig_req_spare_row,
    output wire                                               mig_req_spare_col,
    output wire [                                        2:0] mig_req_tag,
    input  wire                                               mig_req_taken,

    // functional writes to the repair memory
    input wire                 rep_snoop_valid,
    input wire [ ROW_BITS+3:0] rep_snoop_addr,
    input wire [WORD_BITS-1:0] rep_snoop_wdata,

    // engine access taken, for write-backs of the fix unit
    input wire                                               acc_taken,
    input wire                                               acc_write,
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] acc_memory,
    // verilator lint_off UNUSEDSIGNAL
    input wire [                               ROW_BITS+3:0] acc_addr,
    // verilator lint_on UNUSEDSIGNAL
    input wire [                                        2:0] acc_tag,

    // read results
    input wire                 raw_valid,
    input wire [          2:0] raw_tag,
    input wire [WORD_BITS-1:0] raw_word,
    input wire                 ecc_valid,
    input wire [          2:0] ecc_tag,
    input wire [WORD_BITS-1:0] ecc_fixed,
    input wire [          1:0] ecc_class
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_scr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ADDR_BITS = ROW_BITS + SCR_MUX_BITS;

  wire place_busy;
  wire [SPARE_COLS*4-1:0] place_mux;
  wire [SPARE_COLS*7-1:0] place_bit;
  wire [ROW_BITS-1:0] row_limit;
  wire [3:0] mux_limit;
  wire [WORD_BITS-1:0] width_mask;
  wire [SPARE_ROWS-1:0] row_below;
  wire [SPARE_COLS-1:0] col_below;


  // spare lines in use
  wire [SPARE_ROWS-1:0] row_used = seg_row_en & row_below;
  wire [SPARE_COLS-1:0] col_used = seg_col_en & col_below;

  wire [ROW_BITS-1:0] line_row = mig_line[ROW_BITS-1:0];
  wire [3:0] line_mux = mig_target_addr[3:0];
  wire [WORD_BITS-1:0] entry_mask = {{(WORD_BITS - 1) {1'b0}}, 1'b1} << mig_entry;

  // ---------------------------------------------------------------- registers
  reg open_reg;
  reg retry_reg;
  reg epoch_reg;
  reg data_valid_reg;
  reg [WORD_BITS-1:0] data_reg;
  reg copy_open_reg;
  reg copy_cancel_reg;
  reg ecc_wait_reg;
  reg [WORD_BITS-1:0] copy_word_reg;
  reg cross_enable_reg;

  // ---------------------------------------------------------------- request
  wire mirror_valid;
  wire mirror_idle;
  wire mirror_open;
  wire main_capture;
  reg held_reg;
  wire mirror_retry;
  wire [SPARE_COLS-1:0] mirror_shadow;
  wire cross_written;
  wire mirror_write;
  wire [ADDR_BITS-1:0] mirror_addr;
  wire [WORD_BITS-1:0] mirror_wdata;
  wire mirror_spare_row;
  wire mirror_spare_col;
  wire mirror_slot;
  wire mirror_epoch;

  wire main_valid;
  wire main_write;
  wire [ADDR_BITS-1:0] main_addr;
  wire [WORD_BITS-1:0] main_wdata;
  wire main_spare_row;
  wire main_spare_col;
  wire main_read_pattern;
  wire main_read_cross;
  wire main_read_bit;
  wire main_read_capture;
  wire main_read_ecc;
  wire [2:0] main_argument;

  wire flush;

  // Mirror and step accesses take turns when both wait and ready is high. A
  // line written in every free cycle would otherwise leave the copy no access
  // at all. Under mig_hold the mirror goes first to keep the hold short.
  reg turn_main_reg;
  wire main_turn = turn_main_reg && main_valid && !held_reg;
  wire mirror_first = mirror_valid && !main_turn;
  wire main_taken = mig_req_taken && !mirror_first;
  wire mirror_taken = mig_req_taken && mirror_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 1'b0;
    end else begin
      held_reg <= mig_hold;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      turn_main_reg <= 1'b0;
    end else if (mirror_taken) begin
      turn_main_reg <= 1'b1;
    end else if (main_taken) begin
      turn_main_reg <= 1'b0;
    end
  end

  assign mig_req_valid     = mirror_valid || main_valid;
  assign mig_req_memory    = repair_memory;
  assign mig_req_write     = mirror_first ? mirror_write : main_write;
  assign mig_req_addr      = mirror_first ? mirror_addr : main_addr;
  assign mig_req_wdata     = mirror_first ? mirror_wdata : main_wdata;
  assign mig_req_spare_row = mirror_first ? mirror_spare_row : main_spare_row;
  assign mig_req_spare_col = mirror_first ? mirror_spare_col : main_spare_col;
  assign mig_req_tag       = TAG_MIG;

  // ---------------------------------------------------------------- result tracking
  wire capture_entry;
  wire capture_slot;
  wire capture_epoch;
  wire ecc_hit;
  wire lines_empty;
  wire read_taken = mig_req_taken && !mig_req_write;
  wire [2:0] read_argument = mirror_first ? {2'd0, mirror_slot} : main_argument;
  wire read_epoch = mirror_first ? mirror_epoch : epoch_reg;

  hb_scr_mig_track #(
      .SPARE_COLS(SPARE_COLS),
      .WORD_BITS (WORD_BITS)
  ) u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .test_start   (mig_test_start),
      .read_taken   (read_taken),
      .read_entry   (mirror_first),
      .read_pattern (main_read_pattern),
      .read_cross   (main_read_cross),
      .read_bit     (main_read_bit),
      .read_ecc     (main_read_ecc),
      .read_capture (main_read_capture),
      .read_argument(read_argument),
      .read_epoch   (read_epoch),
      .main_epoch   (epoch_reg),
      .col_used     (col_used),
      .entry_mask   (entry_mask),
      .width_mask   (width_mask),
      .raw_valid    (raw_valid),
      .raw_tag      (raw_tag),
      .raw_word     (raw_word),
      .ecc_valid    (ecc_valid),
      .ecc_tag      (ecc_tag),
      .main_capture (main_capture),
      .capture_entry(capture_entry),
      .capture_slot (capture_slot),
      .capture_epoch(capture_epoch),
      .ecc_hit      (ecc_hit),
      .lines_empty  (lines_empty),
      .test_fail    (mig_test_fail)
  );

  // A write-back rewrites the spare cells of its row like a functional write.
  wire wback_valid = acc_taken && acc_write && (acc_tag == TAG_WBACK) && (acc_memory == repair_memory);
  wire [ROW_BITS-1:0] wback_row = acc_addr[ADDR_BITS-1:SCR_MUX_BITS];

  // ---------------------------------------------------------------- read-modify-write
  // sequencer steps
  wire [ROW_BITS-1:0] row_count;
  wire [ROW_BITS-1:0] owner_row;
  wire [3:0] copy_mux;
  wire rmw_first;
  wire rmw_final;
  wire copy_reading;
  wire copy_writing;
  wire copy_settled;
  wire copy_close;
  wire window_open;
  wire start_copy;

  // copied cell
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

  wire copy_bit = select_bit(copy_word_reg, mig_target_bit);

  // An open read-modify-write, a retry and the mirror under mig_hold keep
  // the channel with a discarded read of the target word. No write-back can
  // then cancel a read-modify-write, so a cancel starts only with ready high.
  wire keep_channel = open_reg || mirror_open || retry_reg || mirror_retry || (held_reg && !mirror_idle);

  // cancels
  wire [ADDR_BITS-1:0] copy_addr = mig_column ? {row_count, line_mux} : {line_row, copy_mux};
  wire [ROW_BITS-1:0] snoop_row = rep_snoop_addr[ADDR_BITS-1:SCR_MUX_BITS];
  wire snoop_row_hit = rep_snoop_valid && (snoop_row == owner_row);
  wire wback_row_hit = wback_valid && (wback_row == owner_row);
  wire copy_word_hit = rep_snoop_valid && copy_open_reg && (rep_snoop_addr == copy_addr);
  // A cancel left over from the last copied word must not reach a later test.
  wire copy_cancel = copy_open_reg && (copy_cancel_reg || copy_word_hit);
  wire cancel = open_reg && (snoop_row_hit || wback_row_hit) && !copy_cancel;

  // read-modify-write data, cancel and retry
  wire rmw_last = rmw_final && main_taken;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      open_reg       <= 1'b0;
      retry_reg      <= 1'b0;
      epoch_reg      <= 1'b0;
      data_valid_reg <= 1'b0;
    end else begin
      if (cancel) begin
        open_reg       <= 1'b0;
        retry_reg      <= 1'b1;
        epoch_reg      <= !epoch_reg;
        data_valid_reg <= 1'b0;
      end else if (rmw_first && main_taken) begin
        open_reg       <= 1'b1;
        data_valid_reg <= 1'b0;
      end else if (main_capture) begin
        data_valid_reg <= 1'b1;
      end

      if (rmw_last || (copy_writing && copy_word_hit) || copy_settled) begin
        open_reg  <= 1'b0;
        retry_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (main_capture) begin
      data_reg <= raw_word;
    end
  end

  // copied word and copy-write cancel
  wire copy_read = copy_reading && main_taken;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      copy_open_reg   <= 1'b0;
      copy_cancel_reg <= 1'b0;
      ecc_wait_reg    <= 1'b0;
    end else if (copy_read) begin
      copy_open_reg   <= 1'b1;
      copy_cancel_reg <= 1'b0;
      ecc_wait_reg    <= 1'b1;
    end else begin
      if (copy_word_hit) begin
        copy_cancel_reg <= 1'b1;
      end
      if (ecc_hit) begin
        ecc_wait_reg <= 1'b0;
      end
      if (copy_close) begin
        copy_open_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ecc_hit) begin
      copy_word_reg <= ecc_fixed;
    end
  end

  // crossing write enable
  always @(posedge clk) begin
    if (!rst_n) begin
      cross_enable_reg <= 1'b0;
    end else begin
      if (start_copy || flush || (window_open && mirror_idle)) begin
        cross_enable_reg <= 1'b0;
      end else if (cross_written) begin
        cross_enable_reg <= 1'b1;
      end
    end
  end

  // A retry's last write is always taken when presented with ready low and no
  // mirror access ahead of it, so the hold ends in that cycle.
  wire retry_hold = retry_reg && !(rmw_final && !mirror_first);

  // ---------------------------------------------------------------- sequencer
  wire start_window;
  wire test_done;
  wire copy_done;
  wire copy_abort;
  wire check_done;
  wire copy_load;
  wire mirror_hold;
  wire queue_full;
  wire queue_empty;

  hb_scr_mig_seq #(
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .ROW_BITS  (ROW_BITS),
      .COL_BITS  (COL_BITS),
      .WORD_BITS (WORD_BITS)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .mig_test_start   (mig_test_start),
      .mig_copy_start   (mig_copy_start),
      .mig_window_start (mig_window_start),
      .mig_check_start  (mig_check_start),
      .mig_abort        (mig_abort),
      .mig_column       (mig_column),
      .mig_entry        (mig_entry),
      .mig_line         (mig_line),
      .mig_target_addr  (mig_target_addr),
      .seg_row_addr     (seg_row_addr),
      .row_used         (row_used),
      .col_used         (col_used),
      .place_busy       (place_busy),
      .row_limit        (row_limit),
      .mux_limit        (mux_limit),
      .main_taken       (main_taken),
      .entry_mask       (entry_mask),
      .raw_word         (raw_word),
      .main_capture     (main_capture),
      .ecc_hit          (ecc_hit),
      .ecc_class        (ecc_class),
      .lines_empty      (lines_empty),
      .mirror_idle      (mirror_idle),
      .mirror_shadow    (mirror_shadow),
      .cancel           (cancel),
      .keep_channel     (keep_channel),
      .data_valid       (data_valid_reg),
      .data_word        (data_reg),
      .copy_cancel      (copy_cancel),
      .copy_word_hit    (copy_word_hit),
      .ecc_wait         (ecc_wait_reg),
      .copy_word        (copy_word_reg),
      .copy_bit         (copy_bit),
      .main_valid       (main_valid),
      .main_write       (main_write),
      .main_addr        (main_addr),
      .main_wdata       (main_wdata),
      .main_spare_row   (main_spare_row),
      .main_spare_col   (main_spare_col),
      .main_read_pattern(main_read_pattern),
      .main_read_cross  (main_read_cross),
      .main_read_bit    (main_read_bit),
      .main_read_capture(main_read_capture),
      .main_read_ecc    (main_read_ecc),
      .main_argument    (main_argument),
      .copy_load        (copy_load),
      .copy_mux         (copy_mux),
      .cross_written    (cross_written),
      .flush            (flush),
      .start_copy       (start_copy),
      .start_window     (start_window),
      .window_open      (window_open),
      .test_done        (test_done),
      .copy_done        (copy_done),
      .copy_abort       (copy_abort),
      .check_done       (check_done),
      .row_count        (row_count),
      .owner_row        (owner_row),
      .rmw_first        (rmw_first),
      .rmw_final        (rmw_final),
      .copy_reading     (copy_reading),
      .copy_writing     (copy_writing),
      .copy_settled     (copy_settled),
      .copy_close       (copy_close)
  );


  // ---------------------------------------------------------------- geometry
  hb_scr_mig_place #(
      .SPARE_ROWS    (SPARE_ROWS),
      .SPARE_COLS    (SPARE_COLS),
      .MEMORIES      (MEMORIES),
      .ROW_BITS      (ROW_BITS),
      .COL_BITS      (COL_BITS),
      .WORD_BITS     (WORD_BITS),
      .MEM_ROWS      (MEM_ROWS),
      .MEM_MUX_LOG2  (MEM_MUX_LOG2),
      .MEM_WIDTH     (MEM_WIDTH),
      .MEM_INTERLEAVE(MEM_INTERLEAVE),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_COLS(MEM_SPARE_COLS)
  ) u_place (
      .clk          (clk),
      .rst_n        (rst_n),
      .repair_memory(repair_memory),
      .seg_col_addr (seg_col_addr),
      .place_start  (start_copy && !mig_column),
      .place_busy   (place_busy),
      .place_mux    (place_mux),
      .place_bit    (place_bit),
      .last_row     (row_limit),
      .last_mux     (mux_limit),
      .width_mask   (width_mask),
      .row_below    (row_below),
      .col_below    (col_below)
  );

  // ---------------------------------------------------------------- mirror
  hb_scr_mirror #(
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .ROW_BITS  (ROW_BITS),
      .WORD_BITS (WORD_BITS)
  ) u_mirror (
      .clk            (clk),
      .rst_n          (rst_n),
      .mirror_start   (start_copy),
      .mirror_clear   (flush || (window_open && mirror_idle)),
      .line_column    (mig_column),
      .line_entry     (mig_entry),
      .line_row       (line_row),
      .line_mux       (line_mux),
      .line_bit       (mig_target_bit),
      .seg_row_en     (row_used),
      .seg_row_addr   (seg_row_addr),
      .seg_col_en     (col_used),
      .place_mux      (place_mux),
      .place_bit      (place_bit),
      .copy_load      (copy_load),
      .copy_load_mux  (copy_mux),
      .copy_load_word (ecc_fixed),
      .cross_written  (cross_written),
      .cross_enable   (cross_enable_reg),
      .rep_snoop_valid(rep_snoop_valid),
      .rep_snoop_addr (rep_snoop_addr),
      .rep_snoop_wdata(rep_snoop_wdata),
      .wback_valid    (wback_valid),
      .wback_row      (wback_row),
      .capture_valid  (capture_entry),
      .capture_slot   (capture_slot),
      .capture_epoch  (capture_epoch),
      .capture_word   (raw_word),
      .req_valid      (mirror_valid),
      .req_write      (mirror_write),
      .req_addr       (mirror_addr),
      .req_wdata      (mirror_wdata),
      .req_spare_row  (mirror_spare_row),
      .req_spare_col  (mirror_spare_col),
      .req_slot       (mirror_slot),
      .req_epoch      (mirror_epoch),
      .req_taken      (mirror_taken),
      .req_first      (!main_turn),
      .mirror_hold    (mirror_hold),
      .queue_full     (queue_full),
      .queue_empty    (queue_empty),
      .mirror_idle    (mirror_idle),
      .mirror_open    (mirror_open),
      .mirror_shadow  (mirror_shadow),
      .mirror_retry   (mirror_retry)
  );

  // ---------------------------------------------------------------- status
  // A full queue keeps ready low until the queue is empty and the copy has had
  // one access. Without the copy's access, writes to the line in every ready
  // cycle would refill the queue and starve the copy.
  reg  full_hold_reg;
  reg  served_reg;
  wire full_release = queue_empty && (served_reg || main_taken || !main_valid);
  wire full_hold = queue_full || (full_hold_reg && !full_release);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      full_hold_reg <= 1'b0;
      served_reg    <= 1'b0;
    end else begin
      full_hold_reg <= full_hold;
      if (queue_full && !full_hold_reg) begin
        served_reg <= 1'b0;
      end else if (main_taken) begin
        served_reg <= 1'b1;
      end
    end
  end

  assign mig_hold = full_hold || mirror_hold || retry_hold || cancel || start_window || window_open;

  assign mig_test_done = test_done;
  assign mig_copy_done = copy_done;
  assign mig_copy_abort = copy_abort;
  assign mig_copy_abort_addr = copy_addr;
  assign mig_window_drained = window_open && mirror_idle;
  assign mig_check_done = check_done;
  assign mig_check_class = ecc_class;

endmodule

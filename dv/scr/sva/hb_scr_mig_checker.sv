// =============================================================================
// hb_scr_mig_checker.sv : mirror queue, cancels, retries and update window
// =============================================================================

module hb_scr_mig_checker #(
    parameter int                    SPARE_ROWS     = 5,
    parameter int                    MEMORIES       = 16,
    parameter int                    ROW_BITS       = 10,
    parameter int                    WORD_BITS      = 128,
    parameter logic [MEMORIES*4-1:0] MEM_SPARE_ROWS = {MEMORIES{4'd5}}
) (
    input logic clk,
    input logic rst_n,

    // Every field of the channel is brought in, and not all of them are checked.
    // verilator lint_off UNUSEDSIGNAL
    input logic mig_test_start,
    input logic mig_copy_start,
    input logic mig_window_start,
    input logic mig_check_start,
    input logic mig_abort,
    input logic mig_column,

    input logic [         SPARE_ROWS-1:0] seg_row_en,
    input logic [SPARE_ROWS*ROW_BITS-1:0] seg_row_addr,

    input logic mig_test_done,
    input logic mig_copy_done,
    input logic mig_copy_abort,
    input logic mig_window_drained,
    input logic mig_check_done,
    input logic mig_hold,

    input logic                                               mig_req_valid,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] mig_req_memory,
    input logic                                               mig_req_write,
    input logic [                               ROW_BITS+3:0] mig_req_addr,
    input logic [                              WORD_BITS-1:0] mig_req_wdata,
    input logic                                               mig_req_spare_row,
    input logic                                               mig_req_spare_col,
    input logic [                                        2:0] mig_req_tag,
    input logic                                               mig_req_taken,

    input logic                 rep_snoop_valid,
    input logic [ ROW_BITS+3:0] rep_snoop_addr,
    input logic [WORD_BITS-1:0] rep_snoop_wdata,

    input logic                                               acc_taken,
    input logic                                               acc_write,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] acc_memory,
    input logic [                               ROW_BITS+3:0] acc_addr,
    input logic [                                        2:0] acc_tag,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] repair_memory,

    input logic       raw_valid,
    input logic [2:0] raw_tag,
    input logic       ecc_valid,
    input logic [2:0] ecc_tag,

    // queue slots, the mirror's request and the read role of the other source
    input logic [1:0] queue_valid,
    input logic       queue_enqueue,
    input logic       mirror_valid,
    input logic       mirror_slot,
    input logic       main_capture_read,
    input logic       main_word_read,
    input logic       retry_active,
    input logic       rmw_open,
    input logic       raw_expected,
    input logic       ecc_expected
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int ADDR_BITS = ROW_BITS + 4;
  localparam int INDEX_BITS = 3;
  localparam logic [2:0] TAG_MIG = 3'd4;
  localparam logic [2:0] TAG_WBACK = 3'd2;
  localparam int QUEUE_DEPTH = 2;
  localparam int RAW_LATENCY = 3;

  // Two queued column entries need two reads, the raw latency, one write and
  // the drained pulse, and the strobe follows; ready is low from the cycle
  // after window_start to the strobe.
  localparam int WINDOW_BOUND = QUEUE_DEPTH + RAW_LATENCY + 3;

  // Outside the window a hold is one full-queue episode or one retry. A
  // column episode reads both entries, waits for the raw result of the second
  // and writes it. A row episode writes both entries, the crossing cells and
  // gives the copy its access.
  localparam int COLUMN_HOLD_BOUND = QUEUE_DEPTH + RAW_LATENCY + 1;
  localparam int ROW_HOLD_BOUND = QUEUE_DEPTH + 2;

  logic [ROW_BITS-1:0] snoop_row;
  logic [ROW_BITS-1:0] wback_row;
  logic                wback;
  logic [ROW_BITS-1:0] access_row;
  logic [ROW_BITS-1:0] access_owner;
  logic                main_taken;
  logic                mirror_taken;

  assign snoop_row = rep_snoop_addr[ADDR_BITS-1:4];
  assign wback_row = acc_addr[ADDR_BITS-1:4];
  assign wback = acc_taken && acc_write && acc_tag == TAG_WBACK && acc_memory == repair_memory;
  assign access_row = mig_req_addr[ADDR_BITS-1:4];
  assign main_taken = mig_req_taken && !mirror_valid;
  assign mirror_taken = mig_req_taken && mirror_valid;

  // Spare-column cells belong to the main row addressed, crossing cells to
  // the row that their spare row repairs.
  always_comb begin
    access_owner = access_row;
    if (mig_req_spare_row) begin
      access_owner = seg_row_addr[access_row[INDEX_BITS-1:0]*ROW_BITS+:ROW_BITS];
    end
  end

  // ---------------------------------------------------------------- channel
  a_tag_mig :
  assert property (@(posedge clk) disable iff (!rst_n) mig_req_valid |-> mig_req_tag == TAG_MIG);

  a_raw_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   raw_expected |-> raw_valid && raw_tag == TAG_MIG);

  a_ecc_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ecc_expected |-> ecc_valid && ecc_tag == TAG_MIG);

  // spare rows of the repair memory only
  a_spare_row_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mig_req_valid && mig_req_spare_row
                   |-> 32'(access_row) < 32'(MEM_SPARE_ROWS[repair_memory*4+:4]));

  // ---------------------------------------------------------------- mirror queue
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_enqueue |-> queue_valid != 2'b11);

  a_queue_full_held :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid == 2'b11 |-> $past(mig_hold));

  a_queue_full_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid == 2'b11 |-> !rep_snoop_valid);

  // ---------------------------------------------------------------- copy-write cancel
  logic [ADDR_BITS-1:0] copy_addr_q;
  logic                 copy_read_q;
  logic                 copy_stale_q;
  logic                 copy_read;
  logic                 copy_write;

  // The discarded filler reads of the target word carry no ECC flag, so they
  // never restart the tracking of a copied word.
  assign copy_read = main_taken && !mig_req_write && !mig_req_spare_row && !mig_req_spare_col
                     && main_word_read;

  // The crossing write at the end of a row copy carries the shadow, not a word.
  assign copy_write = main_taken && mig_req_write
                      && (mig_column ? mig_req_spare_col : (mig_req_spare_row && !mig_req_spare_col));

  always_ff @(posedge clk) begin
    if (!rst_n || mig_abort || mig_copy_start || mig_test_start) begin
      copy_read_q  <= 1'b0;
      copy_stale_q <= 1'b0;
      copy_addr_q  <= '0;
    end else if (copy_read) begin
      copy_read_q  <= 1'b1;
      copy_stale_q <= 1'b0;
      copy_addr_q  <= mig_req_addr;
    end else if (copy_read_q && rep_snoop_valid && rep_snoop_addr == copy_addr_q) begin
      copy_stale_q <= 1'b1;
    end
  end

  a_copy_write_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) copy_write |-> !copy_stale_q);

  // ---------------------------------------------------------------- read-modify-write cancel
  logic [ROW_BITS-1:0] main_owner_q;
  logic                main_open_q;
  logic                main_stale_q;
  logic [ROW_BITS-1:0] slot_owner_q   [2];
  logic [         1:0] slot_open_q;
  logic [         1:0] slot_stale_q;
  logic                main_rmw_read;
  logic                main_rmw_write;

  assign main_rmw_read  = main_taken && !mig_req_write && mig_req_spare_col && main_capture_read;
  assign main_rmw_write = main_taken && mig_req_write && mig_req_spare_col;

  always_ff @(posedge clk) begin
    if (!rst_n || mig_abort || mig_copy_abort || mig_test_start || mig_copy_start) begin
      main_open_q  <= 1'b0;
      main_stale_q <= 1'b0;
      main_owner_q <= '0;
      slot_open_q  <= '0;
      slot_stale_q <= '0;
    end else begin
      if (main_rmw_read) begin
        main_open_q  <= 1'b1;
        main_stale_q <= 1'b0;
        main_owner_q <= access_owner;
      end else if (main_open_q && ((rep_snoop_valid && snoop_row == main_owner_q)
                                   || (wback && wback_row == main_owner_q))) begin
        main_stale_q <= 1'b1;
      end

      for (int slot = 0; slot < 2; slot++) begin
        if (mirror_taken && mig_req_spare_col && mirror_slot == slot[0] && !mig_req_write) begin
          slot_open_q[slot]  <= 1'b1;
          slot_stale_q[slot] <= 1'b0;
          slot_owner_q[slot] <= access_owner;
        end else if (mirror_taken && mig_req_write && mirror_slot == slot[0]) begin
          slot_open_q[slot] <= 1'b0;
        end else if (slot_open_q[slot] && ((rep_snoop_valid && snoop_row == slot_owner_q[slot])
                                           || (wback && wback_row == slot_owner_q[slot]))) begin
          slot_stale_q[slot] <= 1'b1;
        end
      end
    end
  end

  a_rmw_write_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) main_rmw_write && main_open_q |-> !main_stale_q);

  a_mirror_rmw_write_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mirror_taken && mig_req_write && mig_req_spare_col |-> !slot_stale_q[mirror_slot]);

  // a retry runs with ready low and is never cancelled
  a_retry_ready_low :
  assert property (@(posedge clk) disable iff (!rst_n) retry_active && main_taken |-> $past(
      mig_hold
  ));

  a_retry_not_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retry_active && rmw_open |-> !(rep_snoop_valid && snoop_row == main_owner_q));

  // ---------------------------------------------------------------- update window
  logic window_q;
  int   window_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n || mig_abort) begin
      window_q        <= 1'b0;
      window_cycles_q <= 0;
    end else if (mig_window_start) begin
      window_q        <= 1'b1;
      window_cycles_q <= 1;
    end else if (mig_window_drained) begin
      window_q <= 1'b0;
    end else if (window_q) begin
      window_cycles_q <= window_cycles_q + 1;
    end
  end

  // ready-low run outside the window
  int   hold_cycles_q;
  logic hold_outside;

  assign hold_outside = mig_hold && !window_q && !mig_window_start;

  always_ff @(posedge clk) begin
    if (!rst_n || mig_abort || !hold_outside) begin
      hold_cycles_q <= 0;
    end else begin
      hold_cycles_q <= hold_cycles_q + 1;
    end
  end

  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hold_outside |-> hold_cycles_q < (mig_column ? COLUMN_HOLD_BOUND : ROW_HOLD_BOUND));

  a_window_held :
  assert property (@(posedge clk) disable iff (!rst_n) window_q || mig_window_start |-> mig_hold);

  // drained in cycle w + n puts the strobe at w + n + 1
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mig_window_drained |-> window_q && window_cycles_q + 1 <= WINDOW_BOUND);

  a_window_released :
  assert property (@(posedge clk) disable iff (!rst_n) mig_window_drained |=> !mig_hold);

  a_window_queue_empty :
  assert property (@(posedge clk) disable iff (!rst_n) mig_window_drained |-> queue_valid == 2'b00);

  // A reset in the drained cycle takes the strobe away, and ready is high in
  // the first cycle after it.
  a_no_write_in_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && mig_window_drained
  ) |-> !rep_snoop_valid);

  // ---------------------------------------------------------------- status pulses
  a_status_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {mig_test_done, mig_copy_done, mig_copy_abort, mig_window_drained, mig_check_done}
  ));

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_valid == 2'b11);

  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) retry_active && main_taken);

  c_hold_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
                  hold_outside && mig_column && hold_cycles_q + 1 == COLUMN_HOLD_BOUND);

  c_window_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
                  mig_window_drained && window_cycles_q + 1 == WINDOW_BOUND);

endmodule

bind hb_scr_mig hb_scr_mig_checker #(
    .SPARE_ROWS    (SPARE_ROWS),
    .MEMORIES      (MEMORIES),
    .ROW_BITS      (ROW_BITS),
    .WORD_BITS     (WORD_BITS),
    .MEM_SPARE_ROWS(MEM_SPARE_ROWS)
) u_hb_scr_mig_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .mig_test_start    (mig_test_start),
    .mig_copy_start    (mig_copy_start),
    .mig_window_start  (mig_window_start),
    .mig_check_start   (mig_check_start),
    .mig_abort         (mig_abort),
    .mig_column        (mig_column),
    .seg_row_en        (seg_row_en),
    .seg_row_addr      (seg_row_addr),
    .mig_test_done     (mig_test_done),
    .mig_copy_done     (mig_copy_done),
    .mig_copy_abort    (mig_copy_abort),
    .mig_window_drained(mig_window_drained),
    .mig_check_done    (mig_check_done),
    .mig_hold          (mig_hold),
    .mig_req_valid     (mig_req_valid),
    .mig_req_memory    (mig_req_memory),
    .mig_req_write     (mig_req_write),
    .mig_req_addr      (mig_req_addr),
    .mig_req_wdata     (mig_req_wdata),
    .mig_req_spare_row (mig_req_spare_row),
    .mig_req_spare_col (mig_req_spare_col),
    .mig_req_tag       (mig_req_tag),
    .mig_req_taken     (mig_req_taken),
    .rep_snoop_valid   (rep_snoop_valid),
    .rep_snoop_addr    (rep_snoop_addr),
    .rep_snoop_wdata   (rep_snoop_wdata),
    .acc_taken         (acc_taken),
    .acc_write         (acc_write),
    .acc_memory        (acc_memory),
    .acc_addr          (acc_addr),
    .acc_tag           (acc_tag),
    .repair_memory     (repair_memory),
    .raw_valid         (raw_valid),
    .raw_tag           (raw_tag),
    .ecc_valid         (ecc_valid),
    .ecc_tag           (ecc_tag),
    .queue_valid       (u_mirror.valid_reg),
    .queue_enqueue     (u_mirror.enqueue),
    .mirror_valid      (mirror_first),
    .mirror_slot       (mirror_slot),
    .main_capture_read (main_read_capture),
    .main_word_read    (main_read_ecc),
    .retry_active      (retry_reg),
    .rmw_open          (open_reg),
    .raw_expected      (u_track.raw_due),
    .ecc_expected      (u_track.ecc_due)
);

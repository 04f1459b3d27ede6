// =============================================================================
// hb_scr_fix_checker.sv : write-back, reread and slot assertions
// =============================================================================

module hb_scr_fix_checker #(
    parameter int MEMORIES  = 16,
    parameter int ROW_BITS  = 10,
    parameter int COL_BITS  = 10,
    parameter int WORD_BITS = 128
) (
    input logic clk,
    input logic rst_n,

    // Every port of the unit is brought in, and not all of them are checked.
    // verilator lint_off UNUSEDSIGNAL
    input logic                  acc_taken,
    input logic                  acc_write,
    input logic [ROW_BITS+4-1:0] acc_addr,
    input logic [           2:0] acc_tag,

    input logic                                               ecc_valid,
    input logic [                                        2:0] ecc_tag,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] ecc_memory,
    input logic [                             ROW_BITS+4-1:0] ecc_addr,
    input logic [                              WORD_BITS-1:0] ecc_fixed,
    input logic [                                        1:0] ecc_class,
    input logic [                                        6:0] ecc_bit,
    input logic [                               COL_BITS-1:0] ecc_column,

    input logic                                               scr_snoop_valid,
    input logic [                             ROW_BITS+4-1:0] scr_snoop_addr,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] scrub_memory,

    input logic                                               fix_req_valid,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] fix_req_memory,
    input logic                                               fix_req_write,
    input logic [                             ROW_BITS+4-1:0] fix_req_addr,
    input logic [                              WORD_BITS-1:0] fix_req_wdata,
    input logic                                               fix_req_spare_row,
    input logic                                               fix_req_spare_col,
    input logic [                                        2:0] fix_req_tag,
    input logic                                               fix_req_taken,

    input logic scrub_quiet,
    input logic fix_full,

    input logic                                               hard_valid,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] hard_memory,
    input logic [                               ROW_BITS-1:0] hard_row,
    input logic [                                        3:0] hard_mux,
    input logic [                                        6:0] hard_bit,
    input logic [                               COL_BITS-1:0] hard_column,
    input logic                                               hard_hist_row,
    input logic                                               hard_hist_col,

    input logic        fix_log_valid,
    input logic [31:0] fix_log_data,
    input logic [ 1:0] fix_cancel,
    input logic        fix_drop,

    // slot states inside the unit
    input logic [3:0] state_reg
    // verilator lint_on UNUSEDSIGNAL
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_scr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int ADDR_BITS = ROW_BITS + SCR_MUX_BITS;
  localparam int LATENCY = 6;

  typedef struct {
    longint               read_time;
    logic [WORD_BITS-1:0] word;
  } fix_record_t;

  // ------------------------------------------------------------ reads in flight
  wire scrub_taken = acc_taken && !acc_write && ((acc_tag == TAG_WALK) || (acc_tag == TAG_EVENT));
  wire reread_taken = acc_taken && !acc_write && (acc_tag == TAG_REREAD);
  wire scrub_result = ecc_valid && ((ecc_tag == TAG_WALK) || (ecc_tag == TAG_EVENT));
  wire reread_result = ecc_valid && (ecc_tag == TAG_REREAD);
  wire writeback_taken = fix_req_taken && fix_req_write;
  wire fix_reread_taken = fix_req_taken && !fix_req_write;

  int  inflight;
  int  reset_age;
  int  busy_slots;

  always_comb begin
    busy_slots = 0;
    for (int s = 0; s < SCR_FIX_SLOTS; s++) begin
      if (state_reg[s*2+:2] != 2'd0) busy_slots++;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight  <= 0;
      reset_age <= 0;
    end else begin
      inflight <= inflight + int'(scrub_taken || reread_taken) -
          int'(scrub_result || reread_result);
      if (reset_age < LATENCY + 1) reset_age <= reset_age + 1;
    end
  end

  // ------------------------------------------------------------ write history
  // Cycle of the last functional write and of the last write-back of every
  // address of the scrub memory. The maps are written with blocking
  // assignments after they are read, because a dynamic array cannot take a
  // nonblocking one.
  longint      now;
  longint      last_write[logic [ADDR_BITS-1:0]];
  longint      last_wback[logic [ADDR_BITS-1:0]];
  longint      read_times[$];
  fix_record_t newest    [logic [ADDR_BITS-1:0]];
  logic        wback_ok;
  logic        reread_ok;

  function automatic bit written_after(input logic [ADDR_BITS-1:0] addr, input longint since);
    return last_write.exists(addr) && (last_write[addr] > since);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= 0;
      last_write.delete();
      last_wback.delete();
      read_times.delete();
      newest.delete();
      wback_ok  <= 1'b1;
      reread_ok <= 1'b1;
    end else begin
      now       <= now + 1;
      wback_ok  <= 1'b1;
      reread_ok <= 1'b1;

      if ($changed(scrub_memory)) begin
        last_write.delete();
        last_wback.delete();
        newest.delete();
      end

      // read times in order, matched to the results
      if (scrub_taken) read_times.push_back(now);
      if (scrub_result && read_times.size() != 0) begin
        automatic longint read_time = read_times.pop_front();
        if (ecc_class == CLS_CORRECTED) begin
          automatic fix_record_t record;
          record.read_time = read_time;
          record.word      = ecc_fixed;
          // verilator lint_off BLKSEQ
          newest[ecc_addr] = record;
          // verilator lint_on BLKSEQ
        end
      end

      // A write-back must carry the word of the newest corrected read of its
      // address, and that read must come after the last functional write.
      // An older read of the same word corrects to the same data unless a
      // write came between, which must have cancelled its fix.
      if (writeback_taken) begin
        wback_ok <= newest.exists(
            fix_req_addr
        ) && (newest[fix_req_addr].word == fix_req_wdata) && !written_after(
            fix_req_addr, newest[fix_req_addr].read_time
        );
        // verilator lint_off BLKSEQ
        last_wback[fix_req_addr] = now;
        // verilator lint_on BLKSEQ
      end

      // A reread must follow a write-back with no functional write between.
      if (fix_reread_taken) begin
        reread_ok <= last_wback.exists(fix_req_addr) &&
            !written_after(fix_req_addr, last_wback[fix_req_addr]);
      end

      // verilator lint_off BLKSEQ
      if (scr_snoop_valid) last_write[scr_snoop_addr] = now;
      // verilator lint_on BLKSEQ
    end
  end

  // ------------------------------------------------------------ cancel rules
  a_writeback_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) wback_ok);

  a_reread_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) reread_ok);

  // ------------------------------------------------------------ requests
  a_taken_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fix_req_taken |-> fix_req_valid);

  a_request_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_req_valid |-> (fix_req_write ? (fix_req_tag == TAG_WBACK) : (fix_req_tag == TAG_REREAD)));

  a_request_normal :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_req_valid |-> !fix_req_spare_row && !fix_req_spare_col);

  a_request_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_req_valid |-> fix_req_memory == scrub_memory);

  // ------------------------------------------------------------ ecc alignment
  a_result_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age > LATENCY && $past(
      scrub_taken || reread_taken, LATENCY
  ) |-> ecc_valid && (ecc_tag == $past(
      acc_tag, LATENCY
  )) && (ecc_addr == $past(
      acc_addr, LATENCY
  )));

  a_read_before_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age > LATENCY && (scrub_result || reread_result) |-> $past(
      scrub_taken || reread_taken, LATENCY
  ));

  // ------------------------------------------------------------ slot accounting
  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) fix_full == (busy_slots == SCR_FIX_SLOTS));

  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_quiet == ((inflight == 0) && (busy_slots == 0)));

  a_request_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fix_req_valid |-> !scrub_quiet);

  a_no_read_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_taken |-> !fix_full);

  a_drop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) fix_drop |-> $past(fix_full));

  a_memory_change_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age > 1 && $changed(
      scrub_memory
  ) |-> $past(
      scrub_quiet
  ));

  // ------------------------------------------------------------ reports
  a_hard_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      hard_valid |-> fix_log_valid && (fix_log_data[LOG_TYPE_LSB+:4] == LOG_HARD));

  a_log_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_log_valid |-> fix_log_data[LOG_TYPE_LSB+:4] inside {LOG_SOFT, LOG_HARD, LOG_UNCORR});

  a_hard_after_reread :
  assert property (@(posedge clk) disable iff (!rst_n) hard_valid |-> $past(
      reread_result && (ecc_class == CLS_CORRECTED)
  ));

endmodule

bind hb_scr_fix hb_scr_fix_checker #(
    .MEMORIES (MEMORIES),
    .ROW_BITS (ROW_BITS),
    .COL_BITS (COL_BITS),
    .WORD_BITS(WORD_BITS)
) u_hb_scr_fix_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .acc_taken        (acc_taken),
    .acc_write        (acc_write),
    .acc_addr         (acc_addr),
    .acc_tag          (acc_tag),
    .ecc_valid        (ecc_valid),
    .ecc_tag          (ecc_tag),
    .ecc_memory       (ecc_memory),
    .ecc_addr         (ecc_addr),
    .ecc_fixed        (ecc_fixed),
    .ecc_class        (ecc_class),
    .ecc_bit          (ecc_bit),
    .ecc_column       (ecc_column),
    .scr_snoop_valid  (scr_snoop_valid),
    .scr_snoop_addr   (scr_snoop_addr),
    .scrub_memory     (scrub_memory),
    .fix_req_valid    (fix_req_valid),
    .fix_req_memory   (fix_req_memory),
    .fix_req_write    (fix_req_write),
    .fix_req_addr     (fix_req_addr),
    .fix_req_wdata    (fix_req_wdata),
    .fix_req_spare_row(fix_req_spare_row),
    .fix_req_spare_col(fix_req_spare_col),
    .fix_req_tag      (fix_req_tag),
    .fix_req_taken    (fix_req_taken),
    .scrub_quiet      (scrub_quiet),
    .fix_full         (fix_full),
    .hard_valid       (hard_valid),
    .hard_memory      (hard_memory),
    .hard_row         (hard_row),
    .hard_mux         (hard_mux),
    .hard_bit         (hard_bit),
    .hard_column      (hard_column),
    .hard_hist_row    (hard_hist_row),
    .hard_hist_col    (hard_hist_col),
    .fix_log_valid    (fix_log_valid),
    .fix_log_data     (fix_log_data),
    .fix_cancel       (fix_cancel),
    .fix_drop         (fix_drop),
    .state_reg        (state_reg)
);

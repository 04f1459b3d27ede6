// =============================================================================
// hb_scr_issue_checker.sv : engine access priority, guard and read latency
// =============================================================================

module hb_scr_issue_checker #(
    parameter int MEMORIES  = 16,
    parameter int ROW_BITS  = 10,
    parameter int WORD_BITS = 128
) (
    input logic clk,
    input logic rst_n,

    input logic [15:0] steal_cycles,

    // Every field of the channel is brought in, and not all of them are checked.
    // verilator lint_off UNUSEDSIGNAL
    input logic                                               mig_req_valid,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] mig_req_memory,
    input logic                                               mig_req_write,
    input logic [                               ROW_BITS+3:0] mig_req_addr,
    input logic [                              WORD_BITS-1:0] mig_req_wdata,
    input logic                                               mig_req_spare_row,
    input logic                                               mig_req_spare_col,
    input logic [                                        2:0] mig_req_tag,
    input logic                                               mig_req_taken,

    input logic                                               fix_req_valid,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] fix_req_memory,
    input logic                                               fix_req_write,
    input logic [                               ROW_BITS+3:0] fix_req_addr,
    input logic [                              WORD_BITS-1:0] fix_req_wdata,
    input logic                                               fix_req_spare_row,
    input logic                                               fix_req_spare_col,
    input logic [                                        2:0] fix_req_tag,
    input logic                                               fix_req_taken,

    input logic                                               walk_req_valid,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] walk_req_memory,
    input logic                                               walk_req_write,
    input logic [                               ROW_BITS+3:0] walk_req_addr,
    input logic [                              WORD_BITS-1:0] walk_req_wdata,
    input logic                                               walk_req_spare_row,
    input logic                                               walk_req_spare_col,
    input logic [                                        2:0] walk_req_tag,
    input logic                                               walk_req_taken,

    input logic [MEMORIES-1:0] fn_take,
    input logic [MEMORIES-1:0] steal,

    input logic                                               eng_valid,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] eng_memory,
    input logic                                               eng_write,
    input logic [                               ROW_BITS+3:0] eng_addr,
    input logic [                              WORD_BITS-1:0] eng_wdata,
    input logic                                               eng_spare_row,
    input logic                                               eng_spare_col,

    input logic                                               acc_taken,
    input logic                                               acc_write,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] acc_memory,
    input logic [                               ROW_BITS+3:0] acc_addr,
    input logic [                                        2:0] acc_tag,
    input logic                                               acc_spare_row,
    input logic                                               acc_spare_col,

    input logic                                               raw_valid,
    input logic [                                        2:0] raw_tag,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] raw_memory,
    input logic [                               ROW_BITS+3:0] raw_addr,

    input logic                                               ecc_valid,
    input logic [                                        2:0] ecc_tag,
    input logic [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] ecc_memory,
    input logic [                               ROW_BITS+3:0] ecc_addr
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam int ADDR_BITS = ROW_BITS + 4;
  localparam int META_BITS = 3 + MEM_BITS + ADDR_BITS;

  // ---------------------------------------------------------------- priority
  a_one_source_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {mig_req_taken, fix_req_taken, walk_req_taken}
  ));

  a_mig_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mig_req_taken == (acc_taken && mig_req_valid));

  a_fix_second :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fix_req_taken == (acc_taken && !mig_req_valid && fix_req_valid));

  a_walk_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   walk_req_taken == (acc_taken && !mig_req_valid && !fix_req_valid
                                      && walk_req_valid));

  a_valid_any_source :
  assert property (@(posedge clk) disable iff (!rst_n)
                   eng_valid == (mig_req_valid || fix_req_valid || walk_req_valid));

  a_granted_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   acc_taken == (eng_valid && !fn_take[eng_memory]));

  a_mig_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mig_req_valid |->
                   eng_memory == mig_req_memory && eng_write == mig_req_write
                   && eng_addr == mig_req_addr && eng_wdata == mig_req_wdata
                   && eng_spare_row == mig_req_spare_row && eng_spare_col == mig_req_spare_col
                   && acc_tag == mig_req_tag);

  a_fix_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !mig_req_valid && fix_req_valid |->
                   eng_memory == fix_req_memory && eng_write == fix_req_write
                   && eng_addr == fix_req_addr && eng_wdata == fix_req_wdata
                   && eng_spare_row == fix_req_spare_row && eng_spare_col == fix_req_spare_col
                   && acc_tag == fix_req_tag);

  a_walk_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !mig_req_valid && !fix_req_valid && walk_req_valid |->
                   eng_memory == walk_req_memory && eng_write == walk_req_write
                   && eng_addr == walk_req_addr && eng_wdata == walk_req_wdata
                   && eng_spare_row == walk_req_spare_row && eng_spare_col == walk_req_spare_col
                   && acc_tag == walk_req_tag);

  a_taken_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   acc_taken |->
                   acc_memory == eng_memory && acc_write == eng_write && acc_addr == eng_addr
                   && acc_spare_row == eng_spare_row && acc_spare_col == eng_spare_col);

  // ---------------------------------------------------------------- guard
  // Consecutive cycles in which the engine waited, counted here on their own.
  int   wait_count;
  logic ungranted;
  logic steal_due;

  assign ungranted = eng_valid && !acc_taken;
  assign steal_due = ungranted && steal_cycles != 16'd0 && wait_count + 1 == int'(steal_cycles);

  always_ff @(posedge clk) begin
    if (!rst_n || !ungranted || steal_due) begin
      wait_count <= 0;
    end else begin
      wait_count <= wait_count + 1;
    end
  end

  a_steal_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) (|steal) |-> steal_due);

  a_steal_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
                   steal_due |-> steal == (MEMORIES'(1) << eng_memory));

  a_steal_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (|steal) |=> !(|(steal & $past(steal))));

  a_no_steal_in_reset :
  assert property (@(posedge clk) !rst_n |-> steal == '0);

  // ---------------------------------------------------------------- read latency
  logic [          6:1] read_reg;
  logic [META_BITS-1:0] meta_reg [6:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_reg <= '0;
    end else begin
      read_reg <= {read_reg[5:1], acc_taken && !acc_write};
    end
    meta_reg[1] <= {acc_tag, acc_memory, acc_addr};
    for (int stage = 2; stage <= 6; stage++) meta_reg[stage] <= meta_reg[stage-1];
  end

  a_raw_at_three :
  assert property (@(posedge clk) disable iff (!rst_n) raw_valid == read_reg[3]);

  a_raw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   raw_valid |-> {raw_tag, raw_memory, raw_addr} == meta_reg[3]);

  a_ecc_at_six :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_valid == read_reg[6]);

  a_ecc_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ecc_valid |-> {ecc_tag, ecc_memory, ecc_addr} == meta_reg[6]);

  // ---------------------------------------------------------------- cover
  c_steal :
  cover property (@(posedge clk) disable iff (!rst_n) |steal);

  c_mig_over_walk :
  cover property (@(posedge clk) disable iff (!rst_n) mig_req_taken && walk_req_valid);

  c_fix_over_walk :
  cover property (@(posedge clk) disable iff (!rst_n) fix_req_taken && walk_req_valid);

endmodule

bind hb_scrub hb_scr_issue_checker #(
    .MEMORIES (MEMORIES),
    .ROW_BITS (ROW_BITS),
    .WORD_BITS(WORD_BITS)
) u_hb_scr_issue_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .steal_cycles      (steal_cycles),
    .mig_req_valid     (mig_req_valid),
    .mig_req_memory    (mig_req_memory),
    .mig_req_write     (mig_req_write),
    .mig_req_addr      (mig_req_addr),
    .mig_req_wdata     (mig_req_wdata),
    .mig_req_spare_row (mig_req_spare_row),
    .mig_req_spare_col (mig_req_spare_col),
    .mig_req_tag       (mig_req_tag),
    .mig_req_taken     (mig_req_taken),
    .fix_req_valid     (fix_req_valid),
    .fix_req_memory    (fix_req_memory),
    .fix_req_write     (fix_req_write),
    .fix_req_addr      (fix_req_addr),
    .fix_req_wdata     (fix_req_wdata),
    .fix_req_spare_row (fix_req_spare_row),
    .fix_req_spare_col (fix_req_spare_col),
    .fix_req_tag       (fix_req_tag),
    .fix_req_taken     (fix_req_taken),
    .walk_req_valid    (walk_req_valid),
    .walk_req_memory   (walk_req_memory),
    .walk_req_write    (walk_req_write),
    .walk_req_addr     (walk_req_addr),
    .walk_req_wdata    (walk_req_wdata),
    .walk_req_spare_row(walk_req_spare_row),
    .walk_req_spare_col(walk_req_spare_col),
    .walk_req_tag      (walk_req_tag),
    .walk_req_taken    (walk_req_taken),
    .fn_take           (fn_take),
    .steal             (steal),
    .eng_valid         (eng_valid),
    .eng_memory        (eng_memory),
    .eng_write         (eng_write),
    .eng_addr          (eng_addr),
    .eng_wdata         (eng_wdata),
    .eng_spare_row     (eng_spare_row),
    .eng_spare_col     (eng_spare_col),
    .acc_taken         (acc_taken),
    .acc_write         (acc_write),
    .acc_memory        (acc_memory),
    .acc_addr          (acc_addr),
    .acc_tag           (acc_tag),
    .acc_spare_row     (acc_spare_row),
    .acc_spare_col     (acc_spare_col),
    .raw_valid         (raw_valid),
    .raw_tag           (raw_tag),
    .raw_memory        (raw_memory),
    .raw_addr          (raw_addr),
    .ecc_valid         (ecc_valid),
    .ecc_tag           (ecc_tag),
    .ecc_memory        (ecc_memory),
    .ecc_addr          (ecc_addr)
);

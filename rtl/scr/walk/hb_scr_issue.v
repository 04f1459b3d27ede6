// =============================================================================
// hb_scr_issue.v : engine access priority and starvation guard
// =============================================================================

module hb_scr_issue #(
    parameter integer MEMORIES  = 16,
    parameter integer ROW_BITS  = 10,
    parameter integer WORD_BITS = 128
) (
    input wire clk,
    input wire rst_n,

    // guard limit, 0 turns the guard off
    input wire [15:0] steal_cycles,

    // migration requests
    input  wire                                               mig_req_valid,
    input  wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] mig_req_memory,
    input  wire                                               mig_req_write,
    input  wire [                               ROW_BITS+3:0] mig_req_addr,
    input  wire [                              WORD_BITS-1:0] mig_req_wdata,
    input  wire                                               mig_req_spare_row,
    input  wire                                               mig_req_spare_col,
    input  wire [                                        2:0] mig_req_tag,
    output wire                                               mig_req_taken,

    // fix requests
    input  wire                                               fix_req_valid,
    input  wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] fix_req_memory,
    input  wire                                               fix_req_write,
    input  wire [                               ROW_BITS+3:0] fix_req_addr,
    input  wire [                              WORD_BITS-1:0] fix_req_wdata,
    input  wire                                               fix_req_spare_row,
    input  wire                                               fix_req_spare_col,
    input  wire [                                        2:0] fix_req_tag,
    output wire                                               fix_req_taken,

    // walk requests
    input  wire                                               walk_req_valid,
    input  wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] walk_req_memory,
    input  wire                                               walk_req_write,
    input  wire [                               ROW_BITS+3:0] walk_req_addr,
    input  wire [                              WORD_BITS-1:0] walk_req_wdata,
    input  wire                                               walk_req_spare_row,
    input  wire                                               walk_req_spare_col,
    input  wire [                                        2:0] walk_req_tag,
    output wire                                               walk_req_taken,

    // functional accesses taken this cycle
    input wire [MEMORIES-1:0] fn_take,

    // engine access to the ports
    output wire                                               eng_valid,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] eng_memory,
    output wire                                               eng_write,
    output wire [                               ROW_BITS+3:0] eng_addr,
    output wire [                              WORD_BITS-1:0] eng_wdata,
    output wire                                               eng_spare_row,
    output wire                                               eng_spare_col,

    // access taken this cycle
    output wire                                               acc_taken,
    output wire                                               acc_write,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] acc_memory,
    output wire [                               ROW_BITS+3:0] acc_addr,
    output wire [                                        2:0] acc_tag,
    output wire                                               acc_spare_row,
    output wire                                               acc_spare_col,

    // one-cycle ready drop per memory
    output wire [MEMORIES-1:0] steal
);

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer ADDR_BITS = ROW_BITS + 4;

  // ------------------------------------------------------------ priority
  wire                 pick_mig = mig_req_valid;
  wire                 pick_fix = !mig_req_valid && fix_req_valid;
  wire                 pick_walk = !mig_req_valid && !fix_req_valid && walk_req_valid;

  reg  [ MEM_BITS-1:0] memory;
  reg                  write;
  reg  [ADDR_BITS-1:0] addr;
  reg  [WORD_BITS-1:0] wdata;
  reg                  spare_row;
  reg                  spare_col;
  reg  [          2:0] tag;

  always @* begin
    if (pick_mig) begin
      memory    = mig_req_memory;
      write     = mig_req_write;
      addr      = mig_req_addr;
      wdata     = mig_req_wdata;
      spare_row = mig_req_spare_row;
      spare_col = mig_req_spare_col;
      tag       = mig_req_tag;
    end else if (pick_fix) begin
      memory    = fix_req_memory;
      write     = fix_req_write;
      addr      = fix_req_addr;
      wdata     = fix_req_wdata;
      spare_row = fix_req_spare_row;
      spare_col = fix_req_spare_col;
      tag       = fix_req_tag;
    end else begin
      memory    = walk_req_memory;
      write     = walk_req_write;
      addr      = walk_req_addr;
      wdata     = walk_req_wdata;
      spare_row = walk_req_spare_row;
      spare_col = walk_req_spare_col;
      tag       = walk_req_tag;
    end
  end

  // The requesters' flops are not reset before the first reset edge, so no
  // access is offered or taken while rst_n is low.
  wire        valid = (mig_req_valid || fix_req_valid || walk_req_valid) && rst_n;
  wire        granted = valid && !fn_take[memory];

  // ------------------------------------------------------------ guard
  reg  [15:0] wait_reg;
  wire        waiting = valid && !granted;
  wire        limit = (steal_cycles != 16'd0) && (wait_reg + 16'd1 == steal_cycles);
  wire        steal_now = waiting && limit;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg <= 16'd0;
    end else if (!waiting || limit) begin
      wait_reg <= 16'd0;
    end else begin
      wait_reg <= wait_reg + 16'd1;
    end
  end

  genvar index;
  generate
    for (index = 0; index < MEMORIES; index = index + 1) begin : g_steal
      assign steal[index] = steal_now && (memory == index[MEM_BITS-1:0]);
    end
  endgenerate

  // ------------------------------------------------------------ outputs
  assign mig_req_taken  = granted && pick_mig;
  assign fix_req_taken  = granted && pick_fix;
  assign walk_req_taken = granted && pick_walk;

  assign eng_valid      = valid;
  assign eng_memory     = memory;
  assign eng_write      = write;
  assign eng_addr       = addr;
  assign eng_wdata      = wdata;
  assign eng_spare_row  = spare_row;
  assign eng_spare_col  = spare_col;

  assign acc_taken      = granted;
  assign acc_write      = write;
  assign acc_memory     = memory;
  assign acc_addr       = addr;
  assign acc_tag        = tag;
  assign acc_spare_row  = spare_row;
  assign acc_spare_col  = spare_col;

endmodule

// =============================================================================
// hb_tan_root_send.v : down-link packet sender
// =============================================================================

module hb_tan_root_send (
    input wire clk,
    input wire rst_n,

    // REG_REQ, held by the host port while it is sent
    input  wire        request_valid,
    input  wire [63:0] request_packet,
    input  wire [ 3:0] request_length,
    output wire        request_taken,

    // FUSE_RSP, copied when taken
    input  wire        response_valid,
    input  wire [ 7:0] response_id,
    input  wire        response_refused,
    input  wire [31:0] response_data,
    output wire        response_taken,

    // down flits to the link
    output wire       tx_valid,
    output wire [7:0] tx_flit
);

  // Shared codes, only some used here.
  // verilator lint_off UNUSEDPARAM
  `include "hb_tan_defs.vh"
  // verilator lint_on UNUSEDPARAM

  reg         sending_reg;
  reg         fuse_reg;
  reg         last_fuse_reg;
  reg  [ 2:0] index_reg;
  reg  [ 7:0] copy_id_reg;
  reg         copy_refused_reg;
  reg  [31:0] copy_data_reg;

  // ------------------------------------------------------------ arbiter
  // A packet started on an idle sender puts its flit 0 on the link at once.
  // One that follows back to back starts at index 0 in the next cycle.
  wire [ 3:0] length = fuse_reg ? TAN_LEN_FUSE_RSP : request_length;
  wire        final_flit = sending_reg & (({1'b0, index_reg} + 4'd1) == length);
  wire        boundary = ~sending_reg | final_flit;
  wire        pick_fuse = response_valid & (~request_valid | ~last_fuse_reg);
  wire        go = boundary & (request_valid | response_valid);
  wire        go_idle = go & ~sending_reg;

  assign request_taken  = go & ~pick_fuse;
  assign response_taken = go & pick_fuse;

  always @(posedge clk) begin
    if (!rst_n) begin
      sending_reg   <= 1'b0;
      fuse_reg      <= 1'b0;
      last_fuse_reg <= 1'b0;
      index_reg     <= 3'd0;
    end else if (boundary) begin
      sending_reg <= go;
      fuse_reg    <= pick_fuse;
      index_reg   <= go_idle ? 3'd1 : 3'd0;
      if (go) begin
        last_fuse_reg <= pick_fuse;
      end
    end else begin
      index_reg <= index_reg + 3'd1;
    end
  end

  // The FUSE_RSP is copied so the server can write its next answer while
  // this one is still being sent.
  always @(posedge clk) begin
    if (response_taken) begin
      copy_id_reg      <= response_id;
      copy_refused_reg <= response_refused;
      copy_data_reg    <= response_data;
    end
  end

  // ------------------------------------------------------------ flits
  wire [63:0] fuse_packet = {
    16'd0, copy_data_reg, 5'd0, copy_refused_reg, TAN_FUSE_RSP, copy_id_reg
  };
  wire [63:0] packet = fuse_reg ? fuse_packet : request_packet;

  wire [7:0] first_flit = pick_fuse ? response_id : request_packet[7:0];

  assign tx_valid = sending_reg | go_idle;
  assign tx_flit  = go_idle ? first_flit : packet[{index_reg, 3'd0}+:8];

endmodule

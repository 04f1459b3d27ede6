// =============================================================================
// hb_tan_link_rx.v : link input capture and flit position
// =============================================================================

module hb_tan_link_rx (
    input wire clk,
    input wire rst_n,

    // link input
    input wire       link_valid,
    input wire [7:0] link_flit,

    // captured flit
    output wire       rx_valid,
    output wire [7:0] rx_flit,
    output wire [2:0] rx_index,
    output wire       rx_last
);

  // Packet codes, only the types and lengths used here.
  // verilator lint_off UNUSEDPARAM
  `include "hb_tan_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [2:0] INDEX_HEADER = 3'd1;
  localparam integer HEADER_TYPE_LSB = TAN_PKT_TYPE_LSB - TAN_FLIT_BITS;
  localparam integer HEADER_FLAG = TAN_PKT_FLAG - TAN_FLIT_BITS;

  reg                       valid_reg;
  reg  [ TAN_FLIT_BITS-1:0] flit_reg;
  reg  [TAN_INDEX_BITS-1:0] index_reg;
  reg  [TAN_INDEX_BITS-1:0] final_reg;

  wire [               1:0] header_type = flit_reg[HEADER_TYPE_LSB+:2];
  wire                      header_flag = flit_reg[HEADER_FLAG];
  wire                      last = (index_reg > INDEX_HEADER) && (index_reg == final_reg);

  // ---------------------------------------------------------------- length
  // Lengths are taken modulo 8, so a write of eight flits ends at index 7.
  function automatic [TAN_INDEX_BITS-1:0] final_index;
    input [1:0] packet_type;
    input flag;
    begin
      case (packet_type)
        TAN_REG_REQ:  final_index = (flag ? TAN_LEN_REG_WRITE[2:0] : TAN_LEN_REG_READ[2:0]) - 3'd1;
        TAN_FUSE_RSP: final_index = TAN_LEN_FUSE_RSP[2:0] - 3'd1;
        TAN_FUSE_REQ: final_index = TAN_LEN_FUSE_REQ[2:0] - 3'd1;
        default:      final_index = TAN_LEN_REG_RSP[2:0] - 3'd1;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------- capture
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= link_valid;
    end
    flit_reg <= link_flit;
  end

  // ---------------------------------------------------------------- position
  // The count also clears in a cycle without valid, so a cut packet cannot
  // shift the packets after it.
  always @(posedge clk) begin
    if (!rst_n) begin
      index_reg <= 3'd0;
    end else if (!valid_reg || last) begin
      index_reg <= 3'd0;
    end else begin
      index_reg <= index_reg + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (valid_reg && index_reg == INDEX_HEADER) begin
      final_reg <= final_index(header_type, header_flag);
    end
  end

  assign rx_valid = valid_reg;
  assign rx_flit  = flit_reg;
  assign rx_index = index_reg;
  assign rx_last  = valid_reg && last;

endmodule

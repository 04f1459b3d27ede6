// =============================================================================
// hb_tan_root_host.v : host APB4 slave with one access in flight
// =============================================================================

module hb_tan_root_host #(
    parameter integer LEAVES = 16
) (
    input wire clk,
    input wire rst_n,

    // host APB
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [19:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // root registers
    output wire        reg_select,
    input  wire [31:0] reg_read_data,
    input  wire        reg_error,

    // REG_REQ to the down sender
    output wire        request_valid,
    output wire [63:0] request_packet,
    output wire [ 3:0] request_length,
    input  wire        request_taken,

    // REG_RSP from the link
    input  wire        response_valid,
    input  wire [47:0] response_packet,
    output wire        response_pop
);

  // Shared codes, only some used here.
  // verilator lint_off UNUSEDPARAM
  `include "hb_tan_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_WAIT = 2'd1;
  localparam [1:0] STATE_RESPOND = 2'd2;

  reg  [ 1:0] state_reg;
  reg  [ 1:0] state_next;
  reg         pending_reg;
  reg         pready_reg;
  reg         pslverr_reg;
  reg  [31:0] prdata_reg;

  // ------------------------------------------------------------ decode
  wire [ 7:0] target = s_apb_paddr[19:12];
  wire        idle = (state_reg == STATE_IDLE);
  wire        setup = idle & s_apb_psel & ~s_apb_penable;

  // An access phase met in IDLE was set up before a network reset. Its
  // request may already have been performed, so it is refused, not sent.
  wire        orphan = idle & s_apb_psel & s_apb_penable;

  wire        to_root = (target == TAN_ID_ROOT);
  wire        to_all = (target == TAN_ID_BROADCAST);
  wire        to_leaf = ({24'd0, target} < LEAVES);
  wire        to_network = to_leaf | (to_all & s_apb_pwrite);
  wire        refused = orphan | (setup & ~to_root & ~to_network);

  assign reg_select = setup & to_root;

  wire launch = setup & to_network;
  wire answer = (state_reg == STATE_WAIT) & response_valid;
  wire rsp_error = response_packet[TAN_PKT_FLAG];
  wire [31:0] rsp_data = response_packet[TAN_PKT_RDATA_LSB+:32];

  // ------------------------------------------------------------ state
  always @* begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (launch) begin
          state_next = STATE_WAIT;
        end else if (reg_select | refused) begin
          state_next = STATE_RESPOND;
        end
      end
      STATE_WAIT: begin
        if (response_valid) begin
          state_next = STATE_RESPOND;
        end
      end
      default: state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= STATE_IDLE;
      pending_reg <= 1'b0;
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
    end else begin
      state_reg   <= state_next;
      pending_reg <= (launch | pending_reg) & ~request_taken;
      pready_reg  <= (state_next == STATE_RESPOND);
      if (reg_select) begin
        pslverr_reg <= reg_error;
      end else if (refused) begin
        pslverr_reg <= 1'b1;
      end else if (answer) begin
        pslverr_reg <= rsp_error;
      end
    end
  end

  // ------------------------------------------------------------ read data
  always @(posedge clk) begin
    if (reg_select) begin
      prdata_reg <= (s_apb_pwrite | reg_error) ? 32'd0 : reg_read_data;
    end else if (refused) begin
      prdata_reg <= 32'd0;
    end else if (answer) begin
      prdata_reg <= rsp_data;
    end
  end

  // Any REG_RSP is taken at once. Only the one awaited can arrive, because
  // a single REG_REQ is in flight.
  assign response_pop = response_valid;

  // ------------------------------------------------------------ REG_REQ
  // The packet is read from the APB inputs, which the host holds stable
  // until PREADY, so the request needs no copy. It is offered already in
  // the setup cycle.
  wire [3:0] strobe = s_apb_pwrite ? s_apb_pstrb : 4'd0;

  assign request_valid = launch | pending_reg;
  assign request_length = s_apb_pwrite ? TAN_LEN_REG_WRITE : TAN_LEN_REG_READ;
  assign request_packet = {
    s_apb_pwdata, strobe, s_apb_paddr[11:0], 5'd0, s_apb_pwrite, TAN_REG_REQ, target
  };

  // ------------------------------------------------------------ outputs
  assign s_apb_prdata = prdata_reg;
  assign s_apb_pready = pready_reg & rst_n;
  assign s_apb_pslverr = pslverr_reg;

endmodule

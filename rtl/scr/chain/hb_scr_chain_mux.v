// =============================================================================
// hb_scr_chain_mux.v : repair chain sharing between controller and engine
// =============================================================================

module hb_scr_chain_mux #(
    parameter integer L = 16
) (
    input wire clk,
    input wire rst_n,

    // controller side
    input  wire ctrl_ready,
    input  wire c_shift,
    input  wire c_si,
    input  wire c_update,
    output wire c_so,

    // engine side
    input  wire e_request,
    output wire e_grant,
    input  wire e_shift,
    input  wire e_si,
    input  wire e_update,
    output wire e_so,

    // repair chain
    output wire m_chain_shift,
    output wire m_chain_si,
    output wire m_chain_update,
    input  wire s_chain_so,

    output wire reload_required
);

  localparam integer COUNT_BITS = $clog2(L + 1);
  localparam [COUNT_BITS-1:0] LAST_COUNT = L[COUNT_BITS-1:0];

  reg                   grant_reg;
  reg                   reload_required_reg;
  reg                   ready_seen_low_reg;
  reg  [COUNT_BITS-1:0] count_reg;

  wire                  engine_shift = grant_reg && e_shift;
  wire                  mid_rotation = (count_reg != {COUNT_BITS{1'b0}});

  // ------------------------------------------------------------ grant
  always @(posedge clk) begin
    if (!rst_n) begin
      grant_reg <= 1'b0;
    end else begin
      grant_reg <= e_request && ctrl_ready && (grant_reg || !reload_required_reg);
    end
  end

  // ------------------------------------------------------------ engine shift count
  // The count restarts whenever the controller is not ready, because its
  // reload rewrites the whole ring.
  always @(posedge clk) begin
    if (!rst_n || !ctrl_ready) begin
      count_reg <= {COUNT_BITS{1'b0}};
    end else if (engine_shift) begin
      count_reg <= (count_reg == LAST_COUNT) ? {COUNT_BITS{1'b0}} : count_reg + 1'b1;
    end
  end

  // ------------------------------------------------------------ reload required
  always @(posedge clk) begin
    if (!rst_n) begin
      reload_required_reg <= 1'b0;
      ready_seen_low_reg  <= 1'b0;
    end else if (grant_reg && !e_request && ctrl_ready && mid_rotation) begin
      reload_required_reg <= 1'b1;
      ready_seen_low_reg  <= 1'b0;
    end else if (reload_required_reg) begin
      if (!ctrl_ready) begin
        ready_seen_low_reg <= 1'b1;
      end else if (ready_seen_low_reg) begin
        reload_required_reg <= 1'b0;
        ready_seen_low_reg  <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------ chain select
  assign m_chain_shift   = grant_reg ? e_shift : c_shift;
  assign m_chain_si      = grant_reg ? e_si : c_si;
  assign m_chain_update  = grant_reg ? e_update : c_update;
  assign c_so            = !grant_reg && s_chain_so;
  assign e_so            = grant_reg && s_chain_so;
  assign e_grant         = grant_reg;
  assign reload_required = reload_required_reg;

endmodule

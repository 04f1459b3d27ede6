// =============================================================================
// hb_scr_fix.v : write-back, reread and soft or hard classification
// =============================================================================

module hb_scr_fix #(
    parameter integer MEMORIES  = 16,
    parameter integer ROW_BITS  = 10,
    parameter integer COL_BITS  = 10,
    parameter integer WORD_BITS = 128
) (
    input wire clk,
    input wire rst_n,

    // taken engine access
    input wire                  acc_taken,
    input wire                  acc_write,
    input wire [ROW_BITS+4-1:0] acc_addr,
    input wire [           2:0] acc_tag,

    // ecc result
    input wire                                               ecc_valid,
    input wire [                                        2:0] ecc_tag,
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] ecc_memory,
    input wire [                             ROW_BITS+4-1:0] ecc_addr,
    input wire [                              WORD_BITS-1:0] ecc_fixed,
    input wire [                                        1:0] ecc_class,
    input wire [                                        6:0] ecc_bit,
    input wire [                               COL_BITS-1:0] ecc_column,

    // functional writes to the scrub memory
    input wire                                               scr_snoop_valid,
    input wire [                             ROW_BITS+4-1:0] scr_snoop_addr,
    input wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] scrub_memory,

    // engine request
    output wire                                               fix_req_valid,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] fix_req_memory,
    output wire                                               fix_req_write,
    output wire [                             ROW_BITS+4-1:0] fix_req_addr,
    output wire [                              WORD_BITS-1:0] fix_req_wdata,
    output wire                                               fix_req_spare_row,
    output wire                                               fix_req_spare_col,
    output wire [                                        2:0] fix_req_tag,
    input  wire                                               fix_req_taken,

    // slot state for the walk
    output wire scrub_quiet,
    output wire fix_full,

    // hard cell report
    output wire                                               hard_valid,
    output wire [((MEMORIES > 1) ? $clog2(MEMORIES) : 1)-1:0] hard_memory,
    output wire [                               ROW_BITS-1:0] hard_row,
    output wire [                                        3:0] hard_mux,
    output wire [                                        6:0] hard_bit,
    output wire [                               COL_BITS-1:0] hard_column,
    output wire                                               hard_hist_row,
    output wire                                               hard_hist_col,

    // log entry and counter pulses
    output wire        fix_log_valid,
    output wire [31:0] fix_log_data,
    output wire [ 1:0] fix_cancel,
    output wire        fix_drop
);

  // verilator lint_off UNUSEDPARAM
  `include "hb_scr_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MEM_BITS = (MEMORIES > 1) ? $clog2(MEMORIES) : 1;
  localparam integer ADDR_BITS = ROW_BITS + SCR_MUX_BITS;
  localparam integer STAGES = 6;
  localparam integer SLOTS = SCR_FIX_SLOTS;

  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_WBACK = 2'd1;
  localparam [1:0] SLOT_REREAD = 2'd2;
  localparam [1:0] SLOT_WAIT = 2'd3;

  // log entry, with the row and column fields zero-extended
  function [31:0] log_entry;
    input [3:0] kind;
    input [MEM_BITS-1:0] memory;
    input [ROW_BITS-1:0] row;
    input [SCR_LINE_FIELD-1:0] column_field;
    input [3:0] detail;
    reg [SCR_LINE_FIELD-1:0] row_field;
    reg [3:0] memory_field;
    begin
      row_field = {SCR_LINE_FIELD{1'b0}};
      memory_field = 4'd0;
      row_field[ROW_BITS-1:0] = row;
      memory_field[MEM_BITS-1:0] = memory;
      log_entry = {kind, memory_field, row_field, column_field, detail};
    end
  endfunction

  function [SCR_LINE_FIELD-1:0] column_field;
    input [COL_BITS-1:0] column;
    begin
      column_field = {SCR_LINE_FIELD{1'b0}};
      column_field[COL_BITS-1:0] = column;
    end
  endfunction

  // ------------------------------------------------------------ tracker
  // A tracked read taken in cycle t sits in stage k during cycle t+k, so the
  // last stage lines up with its ecc result in cycle t+6.
  reg     [          STAGES-1:0] stage_valid_reg;
  reg     [          STAGES-1:0] stage_reread_reg;
  reg     [          STAGES-1:0] stage_slot_reg;
  reg     [          STAGES-1:0] stage_dirty_reg;
  reg     [STAGES*ADDR_BITS-1:0] stage_addr_reg;

  wire                           scrub_read = (acc_tag == TAG_WALK) || (acc_tag == TAG_EVENT);
  wire                           reread_read = (acc_tag == TAG_REREAD);
  wire                           track = acc_taken && !acc_write && (scrub_read || reread_read);

  reg     [          STAGES-1:0] stage_hit;
  integer                        k;

  always @* begin
    for (k = 0; k < STAGES; k = k + 1) begin
      stage_hit[k] = scr_snoop_valid && (stage_addr_reg[k*ADDR_BITS+:ADDR_BITS] == scr_snoop_addr);
    end
  end

  // ------------------------------------------------------------ slots
  // Every slot belongs to scrub_memory, which only changes while the unit is
  // quiet, so the slots keep no memory field.
  reg  [           SLOTS*2-1:0] state_reg;
  reg  [   SLOTS*ADDR_BITS-1:0] addr_reg;
  reg  [   SLOTS*WORD_BITS-1:0] word_reg;
  reg  [SLOTS*SCR_BIT_BITS-1:0] bit_reg;
  reg  [    SLOTS*COL_BITS-1:0] column_reg;
  reg  [             SLOTS-1:0] event_reg;
  reg                           older_reg;

  wire [             SLOTS-1:0] busy;
  wire [             SLOTS-1:0] pending;
  wire [             SLOTS-1:0] slot_hit;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot_state
      assign busy[g] = (state_reg[g*2+:2] != SLOT_FREE);
      assign pending[g] = (state_reg[g*2+:2] == SLOT_WBACK) || (state_reg[g*2+:2] == SLOT_REREAD);
      assign slot_hit[g] = pending[g] && scr_snoop_valid &&
          (addr_reg[g*ADDR_BITS+:ADDR_BITS] == scr_snoop_addr);
    end
  endgenerate

  // ------------------------------------------------------------ request
  // The oldest slot with an access to make is served.
  wire served = (pending[0] && pending[1]) ? older_reg : pending[1];
  wire [1:0] served_state = state_reg[served*2+:2];

  // Gated with the reset, because the slot states still hold their old
  // values in the first reset cycle.
  assign fix_req_valid     = |pending && rst_n;
  assign fix_req_memory    = scrub_memory;
  assign fix_req_write     = (served_state == SLOT_WBACK);
  assign fix_req_addr      = addr_reg[served*ADDR_BITS+:ADDR_BITS];
  assign fix_req_wdata     = word_reg[served*WORD_BITS+:WORD_BITS];
  assign fix_req_spare_row = 1'b0;
  assign fix_req_spare_col = 1'b0;
  assign fix_req_tag       = (served_state == SLOT_WBACK) ? TAG_WBACK : TAG_REREAD;

  // ------------------------------------------------------------ ecc result
  wire result = ecc_valid && stage_valid_reg[STAGES-1];
  wire result_reread = stage_reread_reg[STAGES-1];
  wire result_slot = stage_slot_reg[STAGES-1];
  wire result_dirty = stage_dirty_reg[STAGES-1] || stage_hit[STAGES-1];
  wire result_clean = (ecc_class == CLS_CLEAN);
  wire result_corrected = (ecc_class == CLS_CORRECTED);
  wire result_event = (ecc_tag == TAG_EVENT);

  wire scrub_result = result && !result_reread;
  wire scrub_uncorr = scrub_result && !result_clean && !result_corrected;
  wire scrub_fix = scrub_result && result_corrected;
  wire scrub_cancel = scrub_fix && result_dirty;
  wire allocate = scrub_fix && !result_dirty && !(&busy);
  wire drop = scrub_fix && !result_dirty && (&busy);
  wire alloc_slot = busy[0];

  wire reread_result = result && result_reread;
  wire [SCR_BIT_BITS-1:0] reread_bit = bit_reg[result_slot*SCR_BIT_BITS+:SCR_BIT_BITS];
  wire reread_hard = reread_result && result_corrected && (ecc_bit == reread_bit);
  wire reread_uncorr = reread_result && !result_clean && !result_corrected;

  // ------------------------------------------------------------ slot updates
  reg [SLOTS*2-1:0] state_next;
  integer s;

  always @* begin
    state_next = state_reg;
    for (s = 0; s < SLOTS; s = s + 1) begin
      case (state_reg[s*2+:2])
        SLOT_FREE: begin
          if (allocate && (alloc_slot == s[0])) begin
            state_next[s*2+:2] = SLOT_WBACK;
          end
        end
        SLOT_WBACK: begin
          if (slot_hit[s]) begin
            state_next[s*2+:2] = SLOT_FREE;
          end else if (fix_req_taken && (served == s[0])) begin
            state_next[s*2+:2] = SLOT_REREAD;
          end
        end
        SLOT_REREAD: begin
          if (slot_hit[s]) begin
            state_next[s*2+:2] = SLOT_FREE;
          end else if (fix_req_taken && (served == s[0])) begin
            state_next[s*2+:2] = SLOT_WAIT;
          end
        end
        default: begin
          if (reread_result && (result_slot == s[0])) begin
            state_next[s*2+:2] = SLOT_FREE;
          end
        end
      endcase
    end
  end

  wire alloc_other_busy = (state_next[(1-alloc_slot)*2+:2] != SLOT_FREE);
  wire older_busy = (state_next[older_reg*2+:2] != SLOT_FREE);
  wire younger_busy = (state_next[(1-older_reg)*2+:2] != SLOT_FREE);
  reg  older_next;

  always @* begin
    older_next = older_reg;
    if (allocate) begin
      older_next = alloc_other_busy ? !alloc_slot : alloc_slot;
    end else if (!older_busy && younger_busy) begin
      older_next = !older_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= {(SLOTS * 2) {1'b0}};
      older_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      older_reg <= older_next;
    end
  end

  // slot contents, valid while the slot is busy
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot_data
      always @(posedge clk) begin
        if (allocate && (alloc_slot == g)) begin
          addr_reg[g*ADDR_BITS+:ADDR_BITS]      <= ecc_addr;
          word_reg[g*WORD_BITS+:WORD_BITS]      <= ecc_fixed;
          bit_reg[g*SCR_BIT_BITS+:SCR_BIT_BITS] <= ecc_bit;
          column_reg[g*COL_BITS+:COL_BITS]      <= ecc_column;
          event_reg[g]                          <= result_event;
        end
      end
    end
  endgenerate

  // ------------------------------------------------------------ tracker shift
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {STAGES{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], track};
    end
  end

  always @(posedge clk) begin
    stage_reread_reg <= {stage_reread_reg[STAGES-2:0], reread_read};
    stage_slot_reg   <= {stage_slot_reg[STAGES-2:0], served};
    stage_dirty_reg  <= {stage_dirty_reg[STAGES-2:0] | stage_hit[STAGES-2:0], 1'b0};
    stage_addr_reg   <= {stage_addr_reg[(STAGES-1)*ADDR_BITS-1:0], acc_addr};
  end

  // ------------------------------------------------------------ hard history
  wire [MEM_BITS-1:0] cell_memory = scrub_memory;
  wire [ADDR_BITS-1:0] cell_addr = addr_reg[result_slot*ADDR_BITS+:ADDR_BITS];
  wire [ROW_BITS-1:0] cell_row = cell_addr[ADDR_BITS-1:SCR_MUX_BITS];
  wire [SCR_MUX_BITS-1:0] cell_mux = cell_addr[SCR_MUX_BITS-1:0];
  wire [COL_BITS-1:0] cell_column = column_reg[result_slot*COL_BITS+:COL_BITS];
  wire cell_event = event_reg[result_slot];
  wire same_row;
  wire same_column;

  hb_scr_history #(
      .MEMORIES(MEMORIES),
      .ROW_BITS(ROW_BITS),
      .COL_BITS(COL_BITS),
      .CELLS   (SCR_HISTORY)
  ) u_history (
      .clk          (clk),
      .rst_n        (rst_n),
      .query_memory (cell_memory),
      .query_row    (cell_row),
      .query_column (cell_column),
      .same_row     (same_row),
      .same_column  (same_column),
      .insert       (reread_hard),
      .insert_memory(cell_memory),
      .insert_row   (cell_row),
      .insert_column(cell_column)
  );

  // ------------------------------------------------------------ log entry
  wire [ROW_BITS-1:0] scrub_row = ecc_addr[ADDR_BITS-1:SCR_MUX_BITS];
  wire [SCR_LINE_FIELD-1:0] scrub_mux_field = {
    {(SCR_LINE_FIELD - SCR_MUX_BITS) {1'b0}}, ecc_addr[SCR_MUX_BITS-1:0]
  };
  wire [SCR_LINE_FIELD-1:0] cell_mux_field = {{(SCR_LINE_FIELD - SCR_MUX_BITS) {1'b0}}, cell_mux};
  reg [31:0] entry;

  always @* begin
    if (scrub_uncorr) begin
      entry = log_entry(LOG_UNCORR, ecc_memory, scrub_row, scrub_mux_field, {3'd0, result_event});
    end else if (reread_uncorr) begin
      entry = log_entry(LOG_UNCORR, cell_memory, cell_row, cell_mux_field, {3'd0, cell_event});
    end else if (reread_hard) begin
      entry =
          log_entry(LOG_HARD, cell_memory, cell_row, column_field(cell_column), {3'd0, cell_event});
    end else begin
      entry =
          log_entry(LOG_SOFT, cell_memory, cell_row, column_field(cell_column), {3'd0, cell_event});
    end
  end

  // ------------------------------------------------------------ outputs
  reg log_valid_reg;
  reg [31:0] log_data_reg;
  reg [1:0] cancel_reg;
  reg drop_reg;
  reg hard_valid_reg;
  reg [MEM_BITS-1:0] hard_memory_reg;
  reg [ROW_BITS-1:0] hard_row_reg;
  reg [SCR_MUX_BITS-1:0] hard_mux_reg;
  reg [SCR_BIT_BITS-1:0] hard_bit_reg;
  reg [COL_BITS-1:0] hard_column_reg;
  reg hard_hist_row_reg;
  reg hard_hist_col_reg;

  wire [1:0] cancel_sum = {1'b0, scrub_cancel} + {1'b0, slot_hit[0]} + {1'b0, slot_hit[1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      log_valid_reg  <= 1'b0;
      cancel_reg     <= 2'd0;
      drop_reg       <= 1'b0;
      hard_valid_reg <= 1'b0;
    end else begin
      log_valid_reg  <= scrub_uncorr || reread_result;
      cancel_reg     <= cancel_sum;
      drop_reg       <= drop;
      hard_valid_reg <= reread_hard;
    end
  end

  always @(posedge clk) begin
    log_data_reg <= entry;
    if (reread_hard) begin
      hard_memory_reg   <= cell_memory;
      hard_row_reg      <= cell_row;
      hard_mux_reg      <= cell_mux;
      hard_bit_reg      <= reread_bit;
      hard_column_reg   <= cell_column;
      hard_hist_row_reg <= same_row;
      hard_hist_col_reg <= same_column;
    end
  end

  assign scrub_quiet   = !(|stage_valid_reg) && !(|busy);
  assign fix_full      = &busy;

  assign hard_valid    = hard_valid_reg;
  assign hard_memory   = hard_memory_reg;
  assign hard_row      = hard_row_reg;
  assign hard_mux      = hard_mux_reg;
  assign hard_bit      = hard_bit_reg;
  assign hard_column   = hard_column_reg;
  assign hard_hist_row = hard_hist_row_reg;
  assign hard_hist_col = hard_hist_col_reg;

  assign fix_log_valid = log_valid_reg;
  assign fix_log_data  = log_data_reg;
  assign fix_cancel    = cancel_reg;
  assign fix_drop      = drop_reg;

endmodule

// =============================================================================
// hb_apb_driver.svh : APB4 master for the register port
// =============================================================================

// ------------------------------------------------------------- register map
localparam bit [11:0] REG_CTRL        = 12'h000;
localparam bit [11:0] REG_MEM_MASK    = 12'h004;
localparam bit [11:0] REG_OPTIONS     = 12'h008;
localparam bit [11:0] REG_STATUS      = 12'h00C;
localparam bit [11:0] REG_IRQ_STATUS  = 12'h010;
localparam bit [11:0] REG_IRQ_ENABLE  = 12'h014;
localparam bit [11:0] REG_FUSE_TIMING = 12'h018;
localparam bit [11:0] REG_FUSE_STATUS = 12'h01C;
localparam bit [11:0] REG_LATENCY     = 12'h020;
localparam bit [11:0] REG_STALLS      = 12'h024;
localparam bit [11:0] REG_FAILS       = 12'h028;
localparam bit [11:0] REG_RESULT      = 12'h040;
localparam bit [11:0] REG_MCODE       = 12'h100;

// ------------------------------------------------------------- field values
localparam bit [31:0] CTRL_START     = 32'h1;
localparam bit [31:0] CTRL_ABORT     = 32'h2;
localparam bit [31:0] CTRL_TEST_ONLY = 32'h4;
localparam bit [31:0] CTRL_FUSE_PROG = 32'h8;
localparam bit [31:0] STATUS_BUSY    = 32'h1;
localparam bit [31:0] STATUS_DONE    = 32'h2;
localparam bit [31:0] STATUS_ERROR   = 32'h4;
localparam bit [31:0] STATUS_READY   = 32'h8;
localparam bit [31:0] IRQ_DONE       = 32'h1;
localparam bit [31:0] IRQ_ERROR      = 32'h2;
localparam bit [31:0] IRQ_REFUSED    = 32'h4;
localparam bit [31:0] IRQ_READY      = 32'h8;
localparam bit [31:0] RESULT_FIELDS  = 32'h000F_7777;
localparam bit [31:0] FAILS_LIMIT    = 32'h00FF_FFFF;

// RESULT[m] fields
function automatic int result_state(bit [31:0] result);
  return int'(result[2:0]);
endfunction

function automatic int result_reason(bit [31:0] result);
  return int'(result[6:4]);
endfunction

function automatic int result_rows(bit [31:0] result);
  return int'(result[10:8]);
endfunction

function automatic int result_cols(bit [31:0] result);
  return int'(result[14:12]);
endfunction

function automatic int result_unfused(bit [31:0] result);
  return int'(result[19:16]);
endfunction

class hb_apb_driver;
  virtual hb_tb_if vif;
  int              wait_limit = 64;

  function new(virtual hb_tb_if vif);
    this.vif = vif;
  endfunction

  // Signals change one time unit after the edge so the design never races
  // the testbench.
  task idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endtask

  task setup(bit write, bit [11:0] address, bit [31:0] data, bit [3:0] strobe);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = address;
    vif.pwdata  = write ? data : 32'h0;
    vif.pstrb   = write ? strobe : 4'h0;
    vif.pprot   = 3'd2;
  endtask

  // Completes the access whose setup phase is on the bus now. Returns 0 when
  // PREADY stays low for wait_limit cycles.
  task finish(output bit [31:0] read_data, output bit error, output bit completed);
    int waited = 0;
    @(posedge vif.clk);
    #1 vif.penable = 1'b1;
    completed = 1'b0;
    forever begin
      @(negedge vif.clk);
      if (vif.pready === 1'b1) begin
        read_data = vif.prdata;
        error     = vif.pslverr;
        completed = 1'b1;
        break;
      end
      if (++waited >= wait_limit) break;
    end
    @(posedge vif.clk);
    #1 idle();
  endtask

  task transfer(bit write, bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                output bit [31:0] read_data, output bit error, output bit completed);
    @(posedge vif.clk);
    #1 setup(write, address, data, strobe);
    finish(read_data, error, completed);
  endtask
endclass

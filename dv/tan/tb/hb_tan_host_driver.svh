// =============================================================================
// hb_tan_host_driver.svh : APB4 master for the 20-bit host port
// =============================================================================

function automatic bit [19:0] tan_address(int id, bit [11:0] offset);
  return {id[7:0], offset};
endfunction

class hb_tan_host_driver;
  virtual hb_tan_host_if vif;
  int                    wait_limit = 4000;

  // Edges of the last transfer: the one that sampled its setup phase and the
  // one that sampled PREADY.
  longint                setup_cycle;
  longint                ready_cycle;

  function new(virtual hb_tan_host_if vif);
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

  task setup(bit write, bit [19:0] address, bit [31:0] data, bit [3:0] strobe);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = address;
    vif.pwdata  = write ? data : 32'h0;
    vif.pstrb   = write ? strobe : 4'h0;
    vif.pprot   = 3'd2;
    setup_cycle = vif.cycle + 1;
  endtask

  // Completes the access whose setup phase is on the bus now. completed is 0
  // when PREADY stays low for wait_limit cycles.
  task finish(output bit [31:0] read_data, output bit error, output bit completed);
    int waited = 0;
    @(posedge vif.clk);
    #1 vif.penable = 1'b1;
    completed = 1'b0;
    read_data = 32'h0;
    error     = 1'b0;
    forever begin
      @(negedge vif.clk);
      if (vif.pready === 1'b1) begin
        read_data   = vif.prdata;
        error       = vif.pslverr;
        completed   = 1'b1;
        ready_cycle = vif.cycle + 1;
        break;
      end
      if (++waited >= wait_limit) break;
    end
    @(posedge vif.clk);
    #1 idle();
  endtask

  // One transfer. With now set the setup phase goes on the bus at once,
  // which a caller uses one time unit after an edge, for example in the
  // first cycle after a reset.
  task transfer(bit write, bit [19:0] address, bit [31:0] data, bit [3:0] strobe,
                output bit [31:0] read_data, output bit error, output bit completed,
                input bit now = 0);
    if (!now) begin
      @(posedge vif.clk);
      #1;
    end
    setup(write, address, data, strobe);
    finish(read_data, error, completed);
  endtask

  // cycles with PSEL high, the PREADY cycle included
  function longint round_trip();
    return ready_cycle - setup_cycle + 1;
  endfunction
endclass

// =============================================================================
// hb_scr_apb.svh : APB4 master for the engine registers
// =============================================================================

class hb_scr_apb;
  virtual hb_scr_tb_if vif;
  semaphore            lock;
  int                  wait_limit = 64;
  int                  failures;
  string               last_failure;

  function new(virtual hb_scr_tb_if vif);
    this.vif = vif;
    lock     = new(1);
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

  task transfer(bit write, bit [11:0] address, bit [31:0] data, output bit [31:0] read_data,
                output bit error);
    bit late;
    transfer_at(write, address, data, 0, read_data, error, late);
  endtask

  // The setup phase is placed in cycle setup_cycle of vif.cycle, or in the
  // next free cycle with late set when that cycle has passed.
  task transfer_at(bit write, bit [11:0] address, bit [31:0] data, longint setup_cycle,
                   output bit [31:0] read_data, output bit error, output bit late);
    int waited = 0;
    bit done = 0;
    lock.get();
    do begin
      @(posedge vif.clk);
      #1;
    end while (vif.cycle < setup_cycle);
    late = vif.cycle != setup_cycle && setup_cycle != 0;
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = address;
    vif.pwdata  = write ? data : 32'h0;
    vif.pstrb   = write ? 4'hF : 4'h0;
    vif.pprot   = 3'd2;
    @(posedge vif.clk);
    #1 vif.penable = 1'b1;
    read_data = '0;
    error     = 1'b0;
    forever begin
      @(negedge vif.clk);
      if (vif.pready === 1'b1) begin
        read_data = vif.prdata;
        error     = vif.pslverr === 1'b1;
        done      = 1'b1;
        break;
      end
      if (++waited >= wait_limit) break;
    end
    @(posedge vif.clk);
    #1 idle();
    lock.put();
    if (!done) begin
      failures++;
      last_failure = $sformatf("APB %s of %h: PREADY low for %0d cycles", write ? "write" : "read",
                               address, wait_limit);
    end
  endtask

  task write(bit [11:0] address, bit [31:0] data);
    bit [31:0] ignored;
    bit        error;
    transfer(1'b1, address, data, ignored, error);
    if (error) begin
      failures++;
      last_failure = $sformatf("APB write of %h: PSLVERR", address);
    end
  endtask

  task read(bit [11:0] address, output bit [31:0] data);
    bit error;
    transfer(1'b0, address, 32'h0, data, error);
    if (error) begin
      failures++;
      last_failure = $sformatf("APB read of %h: PSLVERR", address);
    end
  endtask
endclass

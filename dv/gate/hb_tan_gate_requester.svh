// =============================================================================
// hb_tan_gate_requester.svh : controller fuse port stand-in of one leaf
// =============================================================================

class hb_tan_gate_requester;
  int                    leaf;
  virtual hb_tan_leaf_if vif;
  string                 errors[$];
  int                    limit = 3000;

  bit                    requesting;
  longint                drop_cycle;

  function new(int leaf, virtual hb_tan_leaf_if vif);
    this.leaf  = leaf;
    this.vif   = vif;
    drop_cycle = -10;
  endfunction

  task idle();
    vif.fuse_read      = 1'b0;
    vif.fuse_prog      = 1'b0;
    vif.fuse_addr      = '0;
    vif.fuse_prog_addr = '0;
  endtask

  // One access, driven one time unit after an edge. The request is held
  // until its own count has expired and wait is low, then both requests
  // stay low for at least one edge.
  task access(bit pulse, int address, int count, output bit [31:0] data,
              output bit answered);
    int     held = 0;
    longint arrival = -1;

    while (vif.cycle <= drop_cycle) begin
      @(posedge vif.clk);
      #1;
    end
    answered   = 1'b0;
    data       = 32'h0;
    requesting = 1'b1;
    if (pulse) begin
      vif.fuse_prog      = 1'b1;
      vif.fuse_prog_addr = 12'(address);
    end else begin
      vif.fuse_read = 1'b1;
      vif.fuse_addr = 7'(address);
    end

    forever begin
      @(negedge vif.clk);
      held++;
      if (vif.fuse_wait === 1'b0 && arrival < 0) begin
        arrival = vif.cycle + 1;
        data    = vif.fuse_rdata;
      end else if (vif.fuse_wait === 1'b0 && vif.fuse_rdata !== data) begin
        errors.push_back($sformatf("leaf %0d read data changed from %08h to %08h at cycle %0d",
                                   leaf, data, vif.fuse_rdata, vif.cycle + 1));
      end
      if (vif.fuse_wait !== 1'b0 && arrival >= 0)
        errors.push_back($sformatf("leaf %0d wait rose at cycle %0d before the request dropped",
                                   leaf, vif.cycle + 1));
      if (held >= count && vif.fuse_wait === 1'b0) begin
        answered = 1'b1;
        data     = vif.fuse_rdata;
        break;
      end
      if (held >= limit) begin
        errors.push_back($sformatf("leaf %0d access to %0d (program %0d) not answered in %0d cycles",
                                   leaf, address, pulse, limit));
        break;
      end
    end

    @(posedge vif.clk);
    #1 idle();
    requesting = 1'b0;
    drop_cycle = vif.cycle;
  endtask

  // Wait may be low only while a request is high and in the cycle after it
  // drops.
  task watch();
    forever begin
      @(negedge vif.clk);
      if (vif.rst_n === 1'b1 && !requesting && vif.cycle > drop_cycle && vif.fuse_wait !== 1'b1)
        errors.push_back($sformatf("leaf %0d wait low at cycle %0d with no request", leaf,
                                   vif.cycle + 1));
    end
  endtask
endclass

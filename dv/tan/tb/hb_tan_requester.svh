// =============================================================================
// hb_tan_requester.svh : controller fuse port stand-in for one leaf
// =============================================================================

class hb_tan_requester;
  int                    leaf;
  virtual hb_tan_leaf_if vif;
  hb_tan_ref             model;
  hb_tan_rng             rng;
  string                 errors[$];

  // state
  bit                    busy;
  bit                    requesting;
  longint                drop_cycle;   // edge after which both requests went low
  bit                    checking;

  // results of the last access
  bit                    answered;
  bit [31:0]             data;
  int                    held;         // cycles the request was high
  longint                raise_cycle;  // first edge that saw the request
  longint                arrival;      // first edge that saw wait low
  int                    wait_cycles;  // request rise to wait low, both counted

  // totals
  int                    accesses;
  int                    answers;
  int                    abandons;
  int                    worst_held;
  int                    worst_wait;

  function new(int leaf, virtual hb_tan_leaf_if vif, hb_tan_ref model, hb_tan_rng rng);
    this.leaf  = leaf;
    this.vif   = vif;
    this.model = model;
    this.rng   = rng;
    drop_cycle = -10;
  endfunction

  task idle();
    vif.fuse_read      = 1'b0;
    vif.fuse_prog      = 1'b0;
    vif.fuse_addr      = 7'(rng.next());
    vif.fuse_prog_addr = 12'(rng.next());
  endtask

  // True when a request may rise now, one time unit after an edge: no
  // access is running, the controller is out of reset and both requests
  // were low at the last edge. Marks the requester busy.
  function bit claim();
    if (busy || vif.ctrl_rst_n !== 1'b1 || vif.cycle <= drop_cycle) return 0;
    busy = 1'b1;
    return 1;
  endfunction

  // Waits until claim succeeds, at most limit cycles.
  task claim_wait(int limit = 100000);
    while (!claim() && limit-- > 0) begin
      @(posedge vif.clk);
      #1;
    end
  endtask

  // One access after a successful claim. The request is held until its own
  // count has expired and wait is low, or until a controller reset.
  task run(bit pulse, int address, int count);
    answered    = 1'b0;
    data        = 32'h0;
    held        = 0;
    arrival     = -1;
    wait_cycles = -1;
    requesting  = 1'b1;
    raise_cycle = vif.cycle + 1;
    accesses++;
    if (pulse) begin
      vif.fuse_prog      = 1'b1;
      vif.fuse_prog_addr = 12'(address);
    end else begin
      vif.fuse_read = 1'b1;
      vif.fuse_addr = 7'(address);
    end
    model.fuse_request(leaf, pulse, address, raise_cycle);

    forever begin
      @(negedge vif.clk);
      held++;
      // A network reset raises wait, and the held request becomes a new access.
      if (vif.rst_n !== 1'b1) arrival = -1;
      if (vif.fuse_wait === 1'b0 && arrival < 0 && vif.rst_n === 1'b1) begin
        arrival     = vif.cycle + 1;
        wait_cycles = held;
        data        = vif.fuse_rdata;
      end else if (vif.fuse_wait === 1'b0 && arrival >= 0 && vif.fuse_rdata !== data) begin
        errors.push_back($sformatf("leaf %0d read data changed from %08h to %08h at cycle %0d",
                                   leaf, data, vif.fuse_rdata, vif.cycle + 1));
      end
      if (vif.fuse_wait !== 1'b0 && arrival >= 0 && vif.ctrl_rst_n === 1'b1)
        errors.push_back($sformatf("leaf %0d wait rose at cycle %0d before the request dropped",
                                   leaf, vif.cycle + 1));
      if (vif.ctrl_rst_n !== 1'b1) begin
        model.fuse_abandon(leaf);
        abandons++;
        break;
      end
      if (held >= count && vif.fuse_wait === 1'b0) begin
        answered = 1'b1;
        data     = vif.fuse_rdata;
        answers++;
        if (held > worst_held) worst_held = held;
        if (wait_cycles > worst_wait) worst_wait = wait_cycles;
        void'(model.fuse_answer(leaf, data, vif.cycle + 1, arrival));
        break;
      end
    end

    @(posedge vif.clk);
    #1 idle();
    requesting = 1'b0;
    drop_cycle = vif.cycle;
    busy       = 1'b0;
  endtask

  task access(bit pulse, int address, int count);
    claim_wait();
    run(pulse, address, count);
  endtask

  // Wait may only be low while a request is high and in the cycle after it
  // drops. Runs from the first network reset on.
  task watch();
    checking = 1'b1;
    forever begin
      @(negedge vif.clk);
      if (vif.rst_n === 1'b1 && !requesting && vif.cycle > drop_cycle && vif.fuse_wait !== 1'b1)
        errors.push_back($sformatf("leaf %0d wait low at cycle %0d with no request", leaf,
                                   vif.cycle + 1));
    end
  endtask
endclass

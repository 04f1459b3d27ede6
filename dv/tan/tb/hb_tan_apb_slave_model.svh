// =============================================================================
// hb_tan_apb_slave_model.svh : stand-in register file and transfer log
// =============================================================================

class hb_tan_apb_transfer;
  int        leaf;
  bit        write;
  bit [11:0] paddr;
  bit [31:0] pwdata;
  bit [ 3:0] pstrb;
  bit [ 2:0] pprot;
  bit [31:0] prdata;
  bit        pslverr;
  bit        completed;  // ended with PREADY
  longint    setup_cycle;
  longint    end_cycle;

  function string describe();
    return $sformatf("leaf %0d %s 0x%03h data 0x%08h strobe %h at cycle %0d", leaf,
                     write ? "write" : "read", paddr, write ? pwdata : prdata, pstrb, setup_cycle);
  endfunction
endclass

class hb_tan_apb_slave_model;
  int                 leaf;
  bit [31:0]          words[1024];
  hb_tan_apb_transfer log[$];
  string              errors[$];
  int                 wait_percent;  // chance of a wait state per access cycle

  function new(int leaf, hb_tan_rng rng);
    this.leaf = leaf;
    foreach (words[k]) words[k] = rng.next();
  endfunction

  // Offsets with bit 11 set stand for registers the controller refuses.
  function bit refuses(bit [11:0] paddr);
    return paddr[11];
  endfunction

  function bit [31:0] value(bit [11:0] paddr);
    return refuses(paddr) ? 32'h0 : words[paddr[11:2]];
  endfunction

  function void apply(hb_tan_apb_transfer transfer);
    bit [31:0] word = words[transfer.paddr[11:2]];
    for (int k = 0; k < 4; k++)
      if (transfer.pstrb[k]) word[k*8+:8] = transfer.pwdata[k*8+:8];
    words[transfer.paddr[11:2]] = word;
  endfunction

  function int transfers_since(int mark);
    return log.size() - mark;
  endfunction
endclass

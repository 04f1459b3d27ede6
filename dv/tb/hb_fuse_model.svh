// =============================================================================
// hb_fuse_model.svh : one-time fuse storage, pulse log and port errors
// =============================================================================

class hb_fuse_model;
  int    fuse_bits;
  int    access_cycles;
  int    pulse_cycles;
  bit    fuse[];
  int    pulses;
  int    reprogrammed;
  int    reads;
  int    pulse_address[$];
  string errors[$];

  // Set only by a model that answers with a wait, as a leaf does. The
  // overdue flags mark an access held by wait after the own count, and
  // pulse_started holds the cycle in which each pulse rose.
  hb_fuse_latency latency;
  longint         cycle;
  bit             overdue_read;
  bit             overdue_pulse;
  longint         pulse_started[$];

  function new(int fuse_bits, int access_cycles, int pulse_cycles);
    this.fuse_bits     = fuse_bits;
    this.access_cycles = access_cycles;
    this.pulse_cycles  = pulse_cycles;
    fuse               = new[fuse_bits];
  endfunction

  function bit [31:0] word(int address);
    bit [31:0] value = '0;
    for (int k = 0; k < 32; k++)
      if (address * 32 + k < fuse_bits) value[k] = fuse[address*32+k];
    return value;
  endfunction

  function void preload_word(int address, bit [31:0] value);
    for (int k = 0; k < 32; k++) fuse[address*32+k] = value[k];
  endfunction

  function void preload_bit(int address, bit value);
    fuse[address] = value;
  endfunction

  function void erase();
    foreach (fuse[k]) fuse[k] = 1'b0;
  endfunction

  function void clear_log();
    pulses       = 0;
    reprogrammed = 0;
    reads        = 0;
    pulse_address.delete();
    pulse_started.delete();
    errors.delete();
  endfunction

  function void note_read();
    reads++;
  endfunction

  function void pulse(int address, int length);
    pulses++;
    pulse_address.push_back(address);
    if (address >= fuse_bits) begin
      errors.push_back($sformatf("pulse on bit %0d outside the array", address));
      return;
    end
    if (length < pulse_cycles) begin
      errors.push_back($sformatf("pulse on bit %0d lasted %0d cycles", address, length));
      return;
    end
    if (fuse[address]) reprogrammed++;
    fuse[address] = 1'b1;
  endfunction
endclass

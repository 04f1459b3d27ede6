// =============================================================================
// hb_tan_fuse_box_model.svh : shared fuse box contents, access log, errors
// =============================================================================

// One access seen at the fuse box port
class hb_tan_box_access;
  bit     pulse;
  int     address;      // word of a read, bit of a pulse
  int     length;       // cycles held
  longint start_cycle;  // first edge that saw it
  longint end_cycle;    // last edge that saw it
  bit     cut;          // a network reset came during it

  function new(bit pulse, int address, longint start_cycle);
    this.pulse       = pulse;
    this.address     = address;
    this.start_cycle = start_cycle;
  endfunction
endclass

class hb_tan_fuse_box_model;
  int               fuse_bits;
  int               access_cycles;
  int               pulse_cycles;
  bit               fuse[];

  // per word and per bit, accesses started since clear_counts
  int               read_count[];
  int               pulse_count[];
  int               reads;
  int               pulses;
  int               cut_accesses;
  int               reprogrammed;

  // the access on the port now, null when idle
  hb_tan_box_access active;
  // Every finished access, oldest first. A consumer pops them.
  hb_tan_box_access log[$];
  // Every access since clear_counts, kept for measurements.
  hb_tan_box_access history[$];
  bit               keep_history = 1;
  string            errors[$];

  function new(int fuse_bits, int access_cycles, int pulse_cycles);
    this.fuse_bits     = fuse_bits;
    this.access_cycles = access_cycles;
    this.pulse_cycles  = pulse_cycles;
    fuse               = new[fuse_bits];
    read_count         = new[fuse_bits / 32];
    pulse_count        = new[fuse_bits];
  endfunction

  function bit [31:0] word(int address);
    bit [31:0] value = '0;
    for (int k = 0; k < 32; k++) value[k] = fuse[address*32+k];
    return value;
  endfunction

  function void preload_word(int address, bit [31:0] value);
    for (int k = 0; k < 32; k++) fuse[address*32+k] = value[k];
  endfunction

  function void erase();
    foreach (fuse[k]) fuse[k] = 1'b0;
  endfunction

  function void clear_counts();
    foreach (read_count[k]) read_count[k] = 0;
    foreach (pulse_count[k]) pulse_count[k] = 0;
    reads        = 0;
    pulses       = 0;
    cut_accesses = 0;
    reprogrammed = 0;
    history.delete();
  endfunction

  function void started(hb_tan_box_access access);
    active = access;
    if (access.pulse) pulse_count[access.address]++;
    else read_count[access.address]++;
    if (keep_history) history.push_back(access);
  endfunction

  // Called when an access ends. A full pulse sets its bit.
  function void finished(hb_tan_box_access access);
    string what = $sformatf("%s %0d from cycle %0d", access.pulse ? "pulse on bit" :
                            "read of word", access.address, access.start_cycle);
    log.push_back(access);
    active = null;
    if (access.cut) cut_accesses++;
    if (access.pulse) begin
      if (access.length >= pulse_cycles) begin
        pulses++;
        if (fuse[access.address]) reprogrammed++;
        fuse[access.address] = 1'b1;
      end else if (!access.cut) begin
        errors.push_back($sformatf("%s lasted %0d cycles, the box needs %0d", what,
                                   access.length, pulse_cycles));
      end
    end else begin
      if (access.length >= access_cycles) reads++;
      else if (!access.cut)
        errors.push_back($sformatf("%s lasted %0d cycles, the box needs %0d", what,
                                   access.length, access_cycles));
    end
  endfunction

  function int pulses_on(int bit_address);
    return pulse_count[bit_address];
  endfunction

  function int reads_of(int word_address);
    return read_count[word_address];
  endfunction
endclass

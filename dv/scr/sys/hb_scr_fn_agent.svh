// =============================================================================
// hb_scr_fn_agent.svh : functional traffic and read checks of one memory
// =============================================================================

typedef struct {
  bit        write;
  int        address;
  scr_word_t data;
} hb_scr_access_t;

typedef struct {
  longint    due;
  int        address;
  bit        known;
  scr_word_t expected;
} hb_scr_read_t;

class hb_scr_fn_agent;
  virtual hb_scr_sys_if vif;
  hb_scoreboard         sb;
  hb_rng                rng;
  int                   memory;
  int                   width;
  int                   rows;
  int                   cm;
  int                   word_bits;
  int                   addr_bits;

  // traffic shape
  bit                   running;
  int                   load = 40;
  int                   write_share = 30;

  // last codeword per address, exact reads, unwritten words
  scr_word_t            shadow[int];
  bit                   exact[int];
  bit                   protect[int];

  // directed accesses, served before random traffic
  hb_scr_access_t       script[$];

  bit                   request;
  bit                   scripted;
  hb_scr_access_t       current;
  hb_scr_read_t         pending[$];
  longint               taken[$];
  longint               held[$];

  int                   reads_checked;
  int                   reads_corrected;
  int                   writes_taken;
  longint               ready_low;

  function new(virtual hb_scr_sys_if vif, hb_scoreboard sb, int memory, int width, int rows,
               int cm, int word_bits, int addr_bits, longint unsigned seed);
    this.vif       = vif;
    this.sb        = sb;
    this.memory    = memory;
    this.width     = width;
    this.rows      = rows;
    this.cm        = cm;
    this.word_bits = word_bits;
    this.addr_bits = addr_bits;
    rng            = new(seed * 64'd7907 + 64'(memory) * 64'd131 + 64'd5);
  endfunction

  function scr_word_t mask();
    return (scr_word_t'(1) << width) - 1;
  endfunction

  function int address(int row, int mux);
    return (row << 4) | mux;
  endfunction

  function scr_word_t random_codeword();
    return scr_encode(width, rng.wide());
  endfunction

  function void forget();
    shadow.delete();
    exact.delete();
  endfunction

  function bit took(longint cycle);
    foreach (taken[k]) if (taken[k] == cycle) return 1;
    return 0;
  endfunction

  // cycles with the request held by ready low, from the given cycle on
  function int ready_low_after(longint cycle);
    int count = 0;
    foreach (held[k]) if (held[k] >= cycle) count++;
    return count;
  endfunction

  // The run of consecutive held cycles that contains the given cycle: its
  // length, and its first and last cycle. The length is 0 when the request
  // was not held in that cycle.
  function int held_run(longint cycle, output longint first, output longint last);
    bit at[longint];
    foreach (held[k]) at[held[k]] = 1'b1;
    first = cycle;
    last  = cycle;
    if (!at.exists(cycle)) return 0;
    while (at.exists(first - 1)) first--;
    while (at.exists(last + 1)) last++;
    return int'(last - first + 1);
  endfunction

  function bit busy();
    return script.size() > 0 || request || pending.size() > 0;
  endfunction

  // ---------------------------------------------------------------- sampling
  function void sample();
    longint now = vif.cycle;

    while (pending.size() > 0 && pending[0].due <= now) check_read(pending.pop_front());

    if (vif.fn_ce[memory] === 1'b1 && vif.fn_ready[memory] === 1'b1) begin
      taken.push_back(now);
      if (taken.size() > 64) void'(taken.pop_front());
      if (current.write) begin
        shadow[current.address] = current.data & mask();
        writes_taken++;
      end else begin
        hb_scr_read_t read;
        read.due      = now + 2;
        read.address  = current.address;
        read.known    = shadow.exists(current.address);
        read.expected = read.known ? shadow[current.address] : '0;
        pending.push_back(read);
      end
      request = 0;
    end else if (vif.fn_ce[memory] === 1'b1) begin
      ready_low++;
      held.push_back(now);
      if (held.size() > 64) void'(held.pop_front());
    end
  endfunction

  function void check_read(hb_scr_read_t read);
    scr_word_t word = scr_word_t'(vif.fn_rdata[memory*word_bits+:64]) & mask();
    scr_word_t diff;
    int        wrong;
    if (!read.known) return;
    diff  = word ^ read.expected;
    wrong = $countones(diff);
    reads_checked++;
    if (wrong == 1) reads_corrected++;
    if (exact.exists(read.address))
      void'(sb.check(wrong == 0, $sformatf(
                     "memory %0d word 0x%0h read %h, last written %h, expected without error",
                     memory, read.address, word, read.expected)));
    else
      void'(sb.check(wrong <= 1, $sformatf(
                     "memory %0d word 0x%0h read %h, last written %h (%0d bits differ)", memory,
                     read.address, word, read.expected, wrong)));
  endfunction

  // ----------------------------------------------------------------- driving
  function void choose();
    if (script.size() > 0) begin
      current  = script.pop_front();
      request  = 1;
      scripted = 1;
      return;
    end
    scripted = 0;
    if (!running || rng.below(100) >= load) return;
    current.address = address(rng.below(rows), rng.below(cm));
    current.write   = rng.below(100) < write_share && !protect.exists(current.address);
    current.data    = current.write ? random_codeword() : '0;
    request         = 1;
  endfunction

  function void drive();
    if (request && !running && !scripted) request = 0;
    if (!request) choose();
    vif.fn_ce[memory] = request;
    vif.fn_we[memory] = request && current.write;
    for (int k = 0; k < addr_bits; k++) vif.fn_addr[memory*addr_bits+k] = current.address[k];
    for (int k = 0; k < word_bits; k++) vif.fn_wdata[memory*word_bits+k] = current.data[k];
  endfunction

  // Requests change one time unit after the rising edge and are sampled at
  // the falling edge, so neither races the design's flops.
  task run();
    forever begin
      @(negedge vif.clk);
      sample();
      @(posedge vif.clk);
      #1 drive();
    end
  endtask
endclass

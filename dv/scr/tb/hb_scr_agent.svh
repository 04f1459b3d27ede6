// =============================================================================
// hb_scr_agent.svh : functional traffic and read checks of one memory
// =============================================================================

typedef struct {
  bit        write;
  int        word;
  scr_word_t data;
} hb_scr_request_t;

typedef struct {
  longint    due;
  int        word;
  scr_word_t expected;
  bit        poisoned;
} hb_scr_pending_t;

class hb_scr_agent;
  int                  memory;
  hb_scr_group         group;
  virtual hb_scr_tb_if vif;
  hb_rng               rng;
  hb_scr_scoreboard    sb;

  // traffic shape
  int                  busy;
  int                  writes = 50;
  int                  row_low;
  int                  row_high;
  int                  fixed_mux = -1;
  bit                  protect   [int];
  hb_scr_request_t     directed  [$];

  // state
  bit                  active;
  hb_scr_request_t     current;
  scr_word_t           shadow    [];
  bit                  poison    [];
  hb_scr_pending_t     pending   [$];
  bit                  previous_rst_n;

  // statistics
  longint              reads_taken;
  longint              writes_taken;
  longint              reads_checked;
  longint              low_cycles;
  int                  low_run;
  int                  max_low_run;
  longint              run_start [$];
  int                  run_length[$];
  longint              last_take;
  longint              recent_takes[$];
  longint              last_write_cycle;
  longint              write_cycles[$];
  int                  last_write_word;

  function new(int memory, hb_scr_group group, virtual hb_scr_tb_if vif, hb_rng rng,
               hb_scr_scoreboard sb);
    this.memory = memory;
    this.group  = group;
    this.vif    = vif;
    this.rng    = rng;
    this.sb     = sb;
    row_low     = 0;
    row_high    = group.rows[memory] - 1;
    shadow      = new[group.words(memory)];
    poison      = new[group.words(memory)];
    last_write_word = -1;
  endfunction

  function int word_of(int row, int mux);
    return row * group.cm[memory] + mux;
  endfunction

  function bit [13:0] address_of(int word);
    return 14'(((word / group.cm[memory]) << 4) | (word % group.cm[memory]));
  endfunction

  function scr_word_t random_codeword();
    return scr_encode(group.width[memory], rng.wide());
  endfunction

  function void push_write(int row, int mux, scr_word_t data);
    directed.push_back('{1'b1, word_of(row, mux), data});
  endfunction

  function void push_read(int row, int mux);
    directed.push_back('{1'b0, word_of(row, mux), '0});
  endfunction

  function int pick_word();
    for (int tries = 0; tries < 50; tries++) begin
      int row = rng.range(row_low, row_high);
      int word = word_of(row, fixed_mux >= 0 ? fixed_mux : rng.below(group.cm[memory]));
      if (!protect.exists(word)) return word;
    end
    return -1;
  endfunction

  // ------------------------------------------------------------------ drive
  // A request that was not taken stays on the port, as a master that keeps
  // its chip enable high through a stall.
  function void drive();
    if (!active) begin
      if (directed.size() > 0) begin
        current = directed.pop_front();
        active  = 1;
      end else if (busy > 0 && rng.chance(busy)) begin
        int word = pick_word();
        if (word >= 0) begin
          current.write = rng.chance(writes);
          current.word  = word;
          current.data  = current.write ? random_codeword() : '0;
          active        = 1;
        end
      end
    end
    vif.fn_ce[memory]    = active;
    vif.fn_we[memory]    = active && current.write;
    vif.fn_addr[memory]  = active ? address_of(current.word) : 14'h0;
    vif.fn_wdata[memory] = active && current.write ? current.data : 128'h0;
  endfunction

  // ----------------------------------------------------------------- sample
  function void sample(longint cycle);
    logic ready = vif.fn_ready[memory];

    if (ready !== 1'b1 && ready !== 1'b0)
      sb.error($sformatf("memory %0d: s_fn_ready unknown in cycle %0d", memory, cycle));
    if ((!vif.rst_n || !previous_rst_n) && ready !== 1'b1)
      sb.error($sformatf("memory %0d: s_fn_ready low in or just after engine reset, cycle %0d",
                         memory, cycle));
    previous_rst_n = vif.rst_n;

    if (ready === 1'b1) begin
      if (low_run > 0) begin
        run_start.push_back(cycle - low_run);
        run_length.push_back(low_run);
      end
      low_run = 0;
    end else begin
      low_cycles++;
      low_run++;
      if (low_run > max_low_run) max_low_run = low_run;
    end

    if (active && ready === 1'b1) begin
      last_take = cycle;
      recent_takes.push_back(cycle);
      if (recent_takes.size() > 32) void'(recent_takes.pop_front());
      if (current.write) begin
        shadow[current.word] = current.data;
        poison[current.word] = 0;
        writes_taken++;
        last_write_cycle = cycle;
        last_write_word  = current.word;
        if (write_cycles.size() < 100000) write_cycles.push_back(cycle);
      end else begin
        pending.push_back('{cycle + 2, current.word, shadow[current.word], poison[current.word]});
        reads_taken++;
      end
      active = 0;
    end

    while (pending.size() > 0 && pending[0].due <= cycle) begin
      hb_scr_pending_t read = pending.pop_front();
      check_read(read, vif.fn_rdata[memory]);
    end
  endfunction

  // A read decodes, within one correctable error, to the last data written.
  function void check_read(hb_scr_pending_t read, logic [127:0] data);
    scr_decode_t decoded;
    reads_checked++;
    if (read.poisoned) return;
    if ($isunknown(data & ((128'h1 << group.width[memory]) - 1))) begin
      sb.error($sformatf("memory %0d word %0d: read data unknown", memory, read.word));
      return;
    end
    decoded = scr_decode(group.width[memory], data);
    void'(sb.check(decoded.kind != CLASS_UNCORR && decoded.fixed == read.expected,
                   $sformatf("memory %0d row %0d mux %0d: read %h (class %0d), expected %h",
                             memory, read.word / group.cm[memory], read.word % group.cm[memory],
                             data & ((128'h1 << group.width[memory]) - 1), decoded.kind,
                             read.expected)));
  endfunction

  function bit took(longint cycle);
    foreach (recent_takes[k]) if (recent_takes[k] == cycle) return 1;
    return 0;
  endfunction

  function bit idle();
    return !active && directed.size() == 0 && pending.size() == 0;
  endfunction
endclass

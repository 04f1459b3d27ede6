// =============================================================================
// hb_tan_ref_pkg.sv : access network transaction-level reference model
// =============================================================================

package hb_tan_ref_pkg;

  // The shared header carries every code of the network, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "hb_tan_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Fields are narrow vectors and the model keeps them in int.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  // One package holds every class of the model.
  /* verilator lint_off DECLFILENAME */
  // Members are read by the testbench through class handles.
  /* verilator lint_off UNUSEDSIGNAL */

  // Kinds of host access
  localparam int TAN_HOST_ROOT      = 0;
  localparam int TAN_HOST_UNICAST   = 1;
  localparam int TAN_HOST_BROADCAST = 2;
  localparam int TAN_HOST_REFUSED   = 3;

  // Two settings of FUSE_TIMING count for an access that starts within this
  // many cycles of a write to it, because the root applies the write a cycle
  // or two away from the PREADY the host sees.
  localparam int TAN_TIMING_SLACK = 8;

  // ==========================================================================
  // One fuse request of a leaf
  // ==========================================================================
  class hb_tan_ref_request;
    int        leaf;
    bit        pulse;
    int        address;        // controller word (read) or bit (pulse)
    bit        in_window;
    int        box_address;    // fuse box word or bit
    longint    request_cycle;  // first edge that sees the request, -1 after a reissue
    longint    start_cycle;    // first edge of its box access
    bit        abandoned;      // dropped by a controller reset
    bit        deferred;       // made while an abandoned request was still owed
    int        accesses;       // box accesses since the last network reset
    bit [31:0] data;

    function new(int leaf, bit pulse, int address, longint request_cycle);
      this.leaf          = leaf;
      this.pulse         = pulse;
      this.address       = address;
      this.request_cycle = request_cycle;
      start_cycle        = -1;
    endfunction

    function string describe();
      return $sformatf("leaf %0d %s %0d", leaf, pulse ? "program bit" : "read word", address);
    endfunction
  endclass

  // ==========================================================================
  // Network model
  // ==========================================================================
  class hb_tan_ref;
    // build
    int                 leaves;
    int                 fuse_box_bits;
    int                 read_cycles_reset;
    int                 pulse_cycles_reset;
    int                 win_base[];
    int                 win_size[];

    // root registers
    bit [4:0]           read_field;
    bit [15:0]          pulse_field;
    longint             fuse_reads;
    longint             fuse_pulses;
    longint             refused;
    int                 refused_id;
    bit                 irq_refused;
    // A W1C clear that may have met a refusal in flight leaves
    // IRQ_STATUS.REFUSED unknown until the next refusal or clear.
    bit                 irq_refused_unknown;
    longint             last_clear_cycle;
    bit [1:0]           irq_enable;
    bit                 leaf_irq[];
    bit                 leaf_ready[];

    // FUSE_TIMING history as (cycle, read, pulse), newest last
    longint             timing_cycle[$];
    int                 timing_read[$];
    int                 timing_pulse[$];

    // fuse box image
    bit                 fuse[];

    // requests in flight per leaf, oldest first
    hb_tan_ref_request  flight[][$];
    hb_tan_ref_request  answered[$];
    longint             reset_cycle;
    int                 resets;

    // Identifiers that REFUSED_ID may hold. Refusals of abandoned requests
    // are not seen by the testbench, so each adds a candidate.
    int                 refused_candidates[$];
    // Refusals of requests that were dropped before the leaf could send
    // them may or may not have happened, so REFUSED may exceed the count.
    int                 refused_slack;
    longint             last_refusal_arrival;

    // statistics
    longint             worst_wait;
    int                 worst_wait_leaf;
    longint             old_accesses;

    // prints every event when set
    bit                 trace;

    // findings
    int                 checks;
    string              errors[$];

    function new(int leaves, int fuse_box_bits, int read_cycles_reset, int pulse_cycles_reset);
      this.leaves             = leaves;
      this.fuse_box_bits      = fuse_box_bits;
      this.read_cycles_reset  = read_cycles_reset;
      this.pulse_cycles_reset = pulse_cycles_reset;
      win_base                = new[leaves];
      win_size                = new[leaves];
      leaf_irq                = new[leaves];
      leaf_ready              = new[leaves];
      flight                  = new[leaves];
      fuse                    = new[fuse_box_bits];
      reset_cycle             = 0;
      worst_wait              = -1;
      worst_wait_leaf         = -1;
      network_reset(0);
      resets                  = 0;
    endfunction

    function void set_window(int leaf, int base, int size);
      win_base[leaf] = base;
      win_size[leaf] = size;
    endfunction

    function bit check(bit ok, string what);
      checks++;
      if (!ok) errors.push_back(what);
      return ok;
    endfunction

    // ======================================================================
    // Window map
    // ======================================================================
    function bit read_inside(int leaf, int word);
      if (leaf < 0 || leaf >= leaves) return 0;
      return longint'(word) * 32 < win_size[leaf];
    endfunction

    function bit program_inside(int leaf, int bit_address);
      if (leaf < 0 || leaf >= leaves) return 0;
      return bit_address < win_size[leaf];
    endfunction

    function int box_word(int leaf, int word);
      return win_base[leaf] / 32 + word;
    endfunction

    function int box_bit(int leaf, int bit_address);
      return win_base[leaf] + bit_address;
    endfunction

    // leaf whose window holds a box bit, -1 for none
    function int window_of(int box_bit_address);
      for (int leaf = 0; leaf < leaves; leaf++)
        if (box_bit_address >= win_base[leaf] && box_bit_address < win_base[leaf] + win_size[leaf])
          return leaf;
      return -1;
    endfunction

    function void preload_word(int word, bit [31:0] value);
      for (int k = 0; k < 32; k++) fuse[word*32+k] = value[k];
    endfunction

    function bit [31:0] word(int box_word_address);
      bit [31:0] value = '0;
      for (int k = 0; k < 32; k++) value[k] = fuse[box_word_address*32+k];
      return value;
    endfunction

    // ======================================================================
    // Root registers
    // ======================================================================
    function int read_cycles_of(int field);
      return (field == 0 || field > 16) ? 16 : field;
    endfunction

    function int pulse_cycles_of(int field);
      return field == 0 ? 1 : field;
    endfunction

    function bit [31:0] timing_value();
      return {pulse_field, 11'd0, read_field};
    endfunction

    function void set_leaf_levels(int leaf, bit irq, bit ready);
      leaf_irq[leaf]   = irq;
      leaf_ready[leaf] = ready;
    endfunction

    function bit any_leaf_irq();
      foreach (leaf_irq[k]) if (leaf_irq[k]) return 1;
      return 0;
    endfunction

    function bit all_leaf_ready();
      foreach (leaf_ready[k]) if (!leaf_ready[k]) return 0;
      return 1;
    endfunction

    function bit [31:0] irq_status();
      return {30'd0, any_leaf_irq(), irq_refused};
    endfunction

    function bit expected_irq();
      return |(irq_status() & {30'd0, irq_enable});
    endfunction

    function longint saturate(longint count);
      return count > 32'hFFFF_FFFF ? 32'hFFFF_FFFF : count;
    endfunction

    function bit root_offset_listed(bit [11:0] offset);
      return offset[1:0] == 2'b00 && offset <= TAN_REG_READY;
    endfunction

    function bit root_offset_writable(bit [11:0] offset);
      return offset == TAN_REG_FUSE_TIMING || offset == TAN_REG_IRQ_STATUS ||
             offset == TAN_REG_IRQ_ENABLE;
    endfunction

    function bit [31:0] root_value(bit [11:0] offset);
      case (offset)
        TAN_REG_LEAVES:      return 32'(leaves);
        TAN_REG_FUSE_BITS:   return 32'(fuse_box_bits);
        TAN_REG_FUSE_TIMING: return timing_value();
        TAN_REG_FUSE_READS:  return 32'(saturate(fuse_reads));
        TAN_REG_FUSE_PULSES: return 32'(saturate(fuse_pulses));
        TAN_REG_REFUSED:     return 32'(saturate(refused));
        TAN_REG_REFUSED_ID:  return 32'(refused_id);
        TAN_REG_IRQ_STATUS:  return irq_status();
        TAN_REG_IRQ_ENABLE:  return {30'd0, irq_enable};
        TAN_REG_READY:       return {31'd0, all_leaf_ready()};
        default:             return 32'h0;
      endcase
    endfunction

    // Performs an access to identifier 255 and gives the host's result.
    function void root_access(bit write, bit [11:0] offset, bit [31:0] write_data,
                              bit [3:0] strobe, output bit [31:0] read_data, output bit error,
                              input longint cycle = 0);
      read_data = 32'h0;
      error     = 1'b0;
      if (!root_offset_listed(offset)) begin
        error = 1'b1;
        return;
      end
      if (!write) begin
        read_data = root_value(offset);
        return;
      end
      if (strobe != 4'hF || !root_offset_writable(offset)) begin
        error = 1'b1;
        return;
      end
      case (offset)
        TAN_REG_FUSE_TIMING: begin
          read_field  = write_data[4:0];
          pulse_field = write_data[31:16];
          note_timing(cycle);
        end
        TAN_REG_IRQ_STATUS: if (write_data[TAN_IRQ_REFUSED]) clear_refused(cycle);
        TAN_REG_IRQ_ENABLE: irq_enable = write_data[1:0];
        default: ;
      endcase
    endfunction

    function void note_timing(longint cycle);
      timing_cycle.push_back(cycle);
      timing_read.push_back(read_cycles_of(read_field));
      timing_pulse.push_back(pulse_cycles_of(pulse_field));
      while (timing_cycle.size() > 4) begin
        void'(timing_cycle.pop_front());
        void'(timing_read.pop_front());
        void'(timing_pulse.pop_front());
      end
    endfunction

    // An access length is right when it matches the setting in force at its
    // start, or the one before when the change is very recent.
    function bit length_ok(bit pulse, int length, longint start);
      for (int k = timing_cycle.size() - 1; k >= 0; k--) begin
        int want = pulse ? timing_pulse[k] : timing_read[k];
        if (timing_cycle[k] <= start + TAN_TIMING_SLACK && length == want) return 1;
        if (timing_cycle[k] + TAN_TIMING_SLACK <= start) return 0;
      end
      return 0;
    endfunction

    // ======================================================================
    // Host accesses
    // ======================================================================
    function int host_kind(bit write, bit [19:0] address);
      int id = address[19:12];
      if (id == TAN_ID_ROOT) return TAN_HOST_ROOT;
      if (id == TAN_ID_BROADCAST) return write ? TAN_HOST_BROADCAST : TAN_HOST_REFUSED;
      if (id >= leaves) return TAN_HOST_REFUSED;
      return TAN_HOST_UNICAST;
    endfunction

    // leaves that must see one APB transfer for this access
    function void host_targets(bit write, bit [19:0] address, ref int targets[$]);
      targets.delete();
      case (host_kind(write, address))
        TAN_HOST_UNICAST:   targets.push_back(int'(address[19:12]));
        TAN_HOST_BROADCAST: for (int leaf = 0; leaf < leaves; leaf++) targets.push_back(leaf);
        default: ;
      endcase
    endfunction

    // The transfer a leaf performs for a host access
    function void leaf_transfer(bit write, bit [19:0] address, bit [31:0] write_data,
                                bit [3:0] strobe, output bit [11:0] paddr,
                                output bit [31:0] pwdata, output bit [3:0] pstrb,
                                output bit [2:0] pprot);
      paddr  = address[11:0];
      pwdata = write ? write_data : 32'h0;
      pstrb  = write ? strobe : 4'h0;
      pprot  = 3'd0;
    endfunction

    // Host result of a unicast access. performed: the leaf's transfer ended
    // with PREADY (the controller was out of reset throughout).
    function void unicast_result(bit write, bit performed, bit pslverr, bit [31:0] prdata,
                                 output bit [31:0] read_data, output bit error);
      error     = !performed || pslverr;
      read_data = (error || write) ? 32'h0 : prdata;
    endfunction

    // Host result of a broadcast write, merged over every leaf
    function void broadcast_result(bit performed[], bit pslverr[], output bit [31:0] read_data,
                                   output bit error);
      error     = 1'b0;
      read_data = 32'h0;
      for (int leaf = 0; leaf < leaves; leaf++)
        if (!performed[leaf] || pslverr[leaf]) error = 1'b1;
    endfunction

    // ======================================================================
    // Network reset
    // ======================================================================
    // Call at the first edge that samples the reset, after every answer that
    // edge samples.
    function void network_reset(longint cycle);
      if (trace) $display("model %0d: network reset", cycle);
      read_field           = read_cycles_reset[4:0];
      pulse_field          = pulse_cycles_reset[15:0];
      timing_cycle.delete();
      timing_read.delete();
      timing_pulse.delete();
      note_timing(cycle);
      fuse_reads           = 0;
      fuse_pulses          = 0;
      refused              = 0;
      refused_slack        = 0;
      refused_id           = 0;
      irq_refused          = 1'b0;
      irq_refused_unknown  = 1'b0;
      last_clear_cycle     = -1000;
      irq_enable           = 2'b00;
      last_refusal_arrival = -1;
      reset_cycle          = cycle;
      refused_candidates.delete();
      refused_candidates.push_back(0);
      resets++;

      // Requests still held are issued again after the reset, and abandoned
      // ones are lost with the leaf's state.
      for (int leaf = 0; leaf < leaves; leaf++) begin
        hb_tan_ref_request keep[$];
        foreach (flight[leaf][k]) begin
          hb_tan_ref_request r = flight[leaf][k];
          if (r.abandoned) continue;
          r.accesses      = 0;
          r.request_cycle = -1;
          r.start_cycle   = -1;
          keep.push_back(r);
        end
        flight[leaf] = keep;
      end
    endfunction

    // ======================================================================
    // Fuse requests
    // ======================================================================
    function void fuse_request(int leaf, bit pulse, int address, longint cycle);
      hb_tan_ref_request r = new(leaf, pulse, address, cycle);
      if (trace) $display("model %0d: request %s", cycle, r.describe());
      r.in_window   = pulse ? program_inside(leaf, address) : read_inside(leaf, address);
      r.box_address = pulse ? box_bit(leaf, address) : box_word(leaf, address);
      r.deferred    = flight[leaf].size() > 0;
      foreach (flight[leaf][k])
        void'(check(flight[leaf][k].abandoned,
                    $sformatf("leaf %0d: new request while %s is unanswered", leaf,
                              flight[leaf][k].describe())));
      flight[leaf].push_back(r);
    endfunction

    // The requester dropped its request in a controller reset.
    function void fuse_abandon(int leaf);
      if (trace) $display("model: leaf %0d abandons", leaf);
      foreach (flight[leaf][k]) if (!flight[leaf][k].abandoned) flight[leaf][k].abandoned = 1'b1;
    endfunction

    // Responses reach the leaves in service order, because two FUSE_RSP are
    // further apart at the root than the depths of any two leaves differ, so
    // the refusal that arrived last is the one REFUSED_ID holds.
    function void count_refusal(int leaf, bit seen, longint arrival = -1,
                                longint request_cycle = -1);
      refused++;
      irq_refused = 1'b1;
      if (seen ? arrival <= last_clear_cycle + TAN_TIMING_SLACK : request_cycle <= last_clear_cycle)
        irq_refused_unknown = 1'b1;
      else
        irq_refused_unknown = 1'b0;
      if (!seen) begin
        refused_candidates.push_back(leaf);
        return;
      end
      if (arrival >= last_refusal_arrival) begin
        last_refusal_arrival = arrival;
        refused_id           = leaf;
        refused_candidates.delete();
        refused_candidates.push_back(leaf);
      end
    endfunction

    // A refusal still in flight can land on either side of the clear.
    function void clear_refused(longint cycle);
      irq_refused         = 1'b0;
      irq_refused_unknown = 1'b0;
      last_clear_cycle    = cycle;
      foreach (flight[leaf])
        foreach (flight[leaf][k]) if (!flight[leaf][k].in_window) irq_refused_unknown = 1'b1;
    endfunction

    // IRQ_STATUS bits the testbench can predict now
    function bit [31:0] irq_status_mask();
      return irq_refused_unknown ? 32'hFFFF_FFFE : 32'hFFFF_FFFF;
    endfunction

    function bit irq_known();
      return !(irq_refused_unknown && irq_enable[TAN_IRQ_REFUSED] && !(any_leaf_irq() &&
               irq_enable[TAN_IRQ_LEAF]));
    endfunction

    // Abandoned requests at the head of a leaf's queue that are settled by
    // now: refusals are counted, and an unserved access is an error.
    function void settle_abandoned(int leaf, string when);
      while (flight[leaf].size() > 0 && flight[leaf][0].abandoned) begin
        hb_tan_ref_request r = flight[leaf][0];
        if (r.in_window && r.accesses == 0 && !r.deferred)
          void'(check(0, $sformatf("%s: abandoned %s had no box access", when, r.describe())));
        settle_abandoned_one(leaf);
      end
    endfunction

    // A completed or cut access seen at the fuse box port. start and finish
    // are the first and last edges that saw it. cut: ended by a network reset.
    function void box_access(bit pulse, int address, int length, longint start, longint finish,
                             bit cut);
      int                bit_address = pulse ? address : address * 32;
      int                leaf = window_of(bit_address);
      hb_tan_ref_request r;
      int                slot = -1;
      string             what = $sformatf("box %s %0d at cycle %0d", pulse ? "pulse on bit" :
                                          "read of word", address, start);

      if (trace) $display("model: %s, %0d cycles%s", what, length, cut ? ", cut" : "");
      if (!check(leaf >= 0, $sformatf("%s is in no window", what))) return;

      // An access that began before the last network reset belongs to a
      // request that is issued again, so it is only matched, not counted.
      if (start < reset_cycle) begin
        old_accesses++;
        // A pulse the reset cut after the box's width has still set its bit.
        if (pulse && length >= pulse_cycles_reset) fuse[address] = 1'b1;
        return;
      end

      // Abandoned requests ahead of it that were refused or already served
      // were answered before it started.
      while (flight[leaf].size() > 0 && flight[leaf][0].abandoned &&
             (!flight[leaf][0].in_window || flight[leaf][0].accesses > 0))
        settle_abandoned_one(leaf);
      // A deferred abandoned request that this access does not match was
      // never sent and is dropped.
      for (int k = 0; k < flight[leaf].size(); k++) begin
        hb_tan_ref_request waiting = flight[leaf][k];
        if (waiting.accesses != 0) continue;
        if (waiting.abandoned && waiting.deferred &&
            !(waiting.in_window && waiting.pulse == pulse && waiting.box_address == address)) begin
          if (!waiting.in_window) begin
            refused_slack++;
            refused_candidates.push_back(leaf);
            if (!irq_refused) irq_refused_unknown = 1'b1;
          end
          flight[leaf].delete(k);
          k--;
          continue;
        end
        slot = k;
        break;
      end
      if (!check(slot >= 0, $sformatf("%s has no request of leaf %0d waiting", what, leaf))) return;
      r = flight[leaf][slot];
      if (!check(r.in_window && r.pulse == pulse && r.box_address == address,
                 $sformatf("%s does not answer %s (in_window %0d, box address %0d)", what,
                           r.describe(), r.in_window, r.box_address)))
        return;
      if (cut) return;

      void'(check(length_ok(pulse, length, start),
                  $sformatf("%s lasted %0d cycles, FUSE_TIMING gives %0d", what, length,
                            pulse ? pulse_cycles_of(pulse_field) : read_cycles_of(read_field))));
      r.accesses++;
      r.start_cycle = start;
      if (r.request_cycle >= 0 && start - r.request_cycle > worst_wait) begin
        worst_wait      = start - r.request_cycle;
        worst_wait_leaf = leaf;
      end
      if (pulse) begin
        fuse[address] = 1'b1;
        fuse_pulses++;
      end else begin
        r.data = word(address);
        fuse_reads++;
      end
      if (r.abandoned) flight[leaf].delete(slot);
    endfunction

    // A deferred request dropped before the leaf sent it was never made, so
    // its refusal is uncertain.
    function void settle_abandoned_one(int leaf);
      hb_tan_ref_request r = flight[leaf][0];
      if (!r.in_window && r.deferred) begin
        refused_slack++;
        refused_candidates.push_back(leaf);
        if (!irq_refused) irq_refused_unknown = 1'b1;
      end else if (!r.in_window) begin
        count_refusal(leaf, 0, -1, r.request_cycle);
      end
      flight[leaf].delete(0);
    endfunction

    // The requester sampled its answer at edge cycle, and the leaf had
    // dropped wait first at edge arrival. Returns the request it answers.
    function hb_tan_ref_request fuse_answer(int leaf, bit [31:0] data, longint cycle,
                                            longint arrival = -1);
      hb_tan_ref_request r;
      if (trace) $display("model %0d: leaf %0d answer %08h, wait low at %0d", cycle, leaf, data,
                          arrival);
      settle_abandoned(leaf, $sformatf("leaf %0d answer at cycle %0d", leaf, cycle));
      if (!check(flight[leaf].size() > 0,
                 $sformatf("leaf %0d answered at cycle %0d with no request", leaf, cycle)))
        return null;
      r = flight[leaf].pop_front();
      answered.push_back(r);
      if (r.in_window) begin
        void'(check(r.accesses == 1, $sformatf("%s answered after %0d box accesses", r.describe(),
                                               r.accesses)));
        void'(check(data == r.data, $sformatf("%s read 0x%08h, expected 0x%08h", r.describe(),
                                              data, r.data)));
      end else begin
        void'(check(data == 32'h0, $sformatf("refused %s read 0x%08h", r.describe(), data)));
        count_refusal(leaf, 1, arrival < 0 ? cycle : arrival);
      end
      return r;
    endfunction

    // Nothing may be in flight once every requester has been idle long
    // enough, except abandoned refusals, which are counted now.
    function void settle(string when);
      for (int leaf = 0; leaf < leaves; leaf++) begin
        settle_abandoned(leaf, when);
        void'(check(flight[leaf].size() == 0,
                    $sformatf("%s: leaf %0d still has %0d requests in flight", when, leaf,
                              flight[leaf].size())));
        flight[leaf].delete();
      end
    endfunction

    function bit refused_ok(longint value);
      return value >= saturate(refused) && value <= saturate(refused + refused_slack);
    endfunction

    function bit refused_id_ok(int value);
      foreach (refused_candidates[k]) if (refused_candidates[k] == value) return 1;
      return 0;
    endfunction
  endclass

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */
endpackage

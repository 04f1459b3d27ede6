// =============================================================================
// hb_fuse_leaf.sv : fuse array answering through a network leaf wait
// =============================================================================

module hb_fuse_leaf
  import hb_tb_pkg::*;
#(
    parameter int FUSE_BITS     = 1024,
    parameter int ACCESS_CYCLES = 5,
    parameter int PULSE_CYCLES  = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           ready,
    input  logic                           read,
    input  logic [$clog2(FUSE_BITS)-6:0]   address,
    output logic [31:0]                    read_data,
    input  logic                           program_pulse,
    input  logic [$clog2(FUSE_BITS)-1:0]   program_address,
    output logic                           waiting,

    // register port, watched for FUSE_TIMING writes
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic [11:0]                    paddr,
    input  logic [31:0]                    pwdata,
    input  logic [3:0]                     pstrb,
    input  logic                           pready,
    input  logic                           pslverr
);
  // ------------------------------------------------------------------ states
  localparam int IDLE     = 0;
  localparam int ASKED    = 1;
  localparam int ANSWERED = 2;
  localparam int ORPHAN   = 3;

  localparam bit [11:0] TIMING_ADDRESS = 12'h018;
  localparam bit [31:0] TIMING_RESET   = 32'h0040_0010;
  localparam int        RELOAD_READ    = 16;

  hb_fuse_model    model;
  hb_rng           noise;
  longint unsigned seed;

  int              state;
  longint          cycle;
  bit              seen_reset;
  bit              reset_taken;
  bit              previous_reset;
  bit              previous_low;
  bit   [31:0]     timing;

  // request as the controller raised it
  bit              fresh;
  longint          rise;

  // access as the leaf took it
  bit              is_pulse;
  bit              reload_read;
  int              access_address;
  int              own;
  longint          answer_at;
  bit   [31:0]     answer;

  initial begin
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    model = new(FUSE_BITS, ACCESS_CYCLES, PULSE_CYCLES);
    model.latency = new(seed);

    // default profile, for reproducing a run under other answers
    void'($value$plusargs("FUSE_LATENCY=%d", model.latency.profile));
    void'($value$plusargs("FUSE_FIXED=%d", model.latency.fixed));
    hb_tb_pkg::fuse = model;
    noise = new(seed * 64'd1000003 + 64'd7);
    state        = IDLE;
    timing       = TIMING_RESET;
    previous_low = 1'b1;
    waiting      = 1'b1;
  end

  // ----------------------------------------------------------------- helpers
  function automatic int own_count(bit pulse);
    if (pulse) return timing[31:16] == 0 ? 1 : int'(timing[31:16]);
    if (!ready) return RELOAD_READ;
    return (timing[4:0] == 0 || timing[4:0] > RELOAD_READ) ? RELOAD_READ : int'(timing[4:0]);
  endfunction

  function automatic string kind_name(bit pulse);
    return pulse ? "pulse" : "read";
  endfunction

  function automatic int current_address(bit pulse);
    return pulse ? int'(program_address) : int'(address);
  endfunction

  // The controller's count and the answer end the access together, so its
  // last cycle is the later of the two.
  function automatic void finish(longint last);
    longint expected = rise + own - 1;
    int     length = int'(last - rise + 1);
    if (answer_at > expected) expected = answer_at;
    if (last < answer_at)
      model.errors.push_back($sformatf(
          "%s of %0d ended in its cycle %0d with wait high, answer due in cycle %0d",
          kind_name(is_pulse), access_address, length, answer_at - rise + 1));
    else if (last != expected)
      model.errors.push_back($sformatf(
          "%s of %0d lasted %0d cycles, expected %0d (own count %0d, answer in cycle %0d)",
          kind_name(is_pulse), access_address, length, expected - rise + 1, own,
          answer_at - rise + 1));
    if (is_pulse) model.pulse(access_address, length);
    if (reload_read && length > RELOAD_READ) model.latency.reload_excess += length - 14;
  endfunction

  function automatic void take(bit pulse);
    int latency;
    is_pulse       = pulse;
    access_address = current_address(pulse);
    own            = own_count(pulse);
    reload_read    = !pulse && !ready;
    latency        = model.latency.draw(own);
    answer_at      = cycle + latency - 1;
    fresh          = 1'b0;
    state          = ASKED;
    if (!pulse) model.note_read();
    else model.pulse_started.push_back(rise);

    // An answer still owed from before a reset holds this access back.
    if (rise < cycle) model.latency.late_since_reset++;
  endfunction

  // ------------------------------------------------------------ leaf model
  // The controller takes its reset at the rising edge. A power-up reset of
  // one cycle is over before the first falling edge, so there the edge that
  // took it stands for the reset.
  always @(posedge clk) reset_taken <= !rst_n;

  // Requests change after the rising edge and the controller samples at the
  // next one, so the leaf looks and answers at the falling edge.
  always @(negedge clk) begin
    bit request;
    bit in_reset;
    cycle++;
    model.cycle = cycle;
    request  = read || program_pulse;
    in_reset = !rst_n || (!seen_reset && reset_taken);

    if (!seen_reset || in_reset) begin
      if (seen_reset && previous_reset && request)
        model.errors.push_back("fuse access during reset");
      if (in_reset) seen_reset = 1'b1;
      if (in_reset) model.latency.late_since_reset = 0;
      if (in_reset) model.latency.reload_excess = 0;

      // A reset before the answer leaves the request in flight, and the
      // answer is discarded when it comes.
      if (state == ASKED) state = ORPHAN;
      else if (state == ANSWERED) state = IDLE;
      timing         = TIMING_RESET;
      fresh          = 1'b0;
      model.overdue_read  = 1'b0;
      model.overdue_pulse = 1'b0;
      previous_low   = 1'b1;
      previous_reset = in_reset;
      waiting   <= 1'b1;
      read_data <= noise.next();
    end else begin
      if (read && program_pulse) model.errors.push_back("read and program together");

      // controller request edges
      if (request && previous_low) begin
        fresh = 1'b1;
        rise  = cycle;
      end

      // The root has already pulsed the array for an orphan pulse, in full.
      if (state == ORPHAN && cycle > answer_at) begin
        if (is_pulse) model.pulse(access_address, PULSE_CYCLES);
        state = IDLE;
      end

      // access in progress
      if (state == ASKED || state == ANSWERED) begin
        if (!request) begin
          finish(cycle - 1);
          state = IDLE;
        end else if (program_pulse != is_pulse) begin
          model.errors.push_back($sformatf("%s of %0d followed by a %s with no low cycle between",
                                           kind_name(is_pulse), access_address,
                                           kind_name(program_pulse)));
          finish(cycle - 1);
          state = IDLE;
        end else if (current_address(is_pulse) != access_address) begin
          model.errors.push_back($sformatf("address changed from %0d to %0d during a %s",
                                           access_address, current_address(is_pulse),
                                           kind_name(is_pulse)));
          finish(cycle - 1);
          state = IDLE;
        end
      end

      // A leaf would not see a request without a low cycle before it and
      // would hang, so it is reported once and taken to keep the run going.
      if (state == IDLE && request) begin
        if (!fresh)
          model.errors.push_back($sformatf("%s of %0d started with no low cycle before it",
                                           kind_name(program_pulse),
                                           current_address(program_pulse)));
        if (!fresh) rise = cycle;
        take(program_pulse);
      end

      if (state == ASKED && cycle >= answer_at) begin
        state = ANSWERED;
        if (!is_pulse) answer = model.word(access_address);
      end
      model.overdue_read  = state == ASKED && !is_pulse && cycle >= rise + own - 1;
      model.overdue_pulse = state == ASKED && is_pulse && cycle >= rise + own - 1;

      // FUSE_TIMING writes that complete take effect for later accesses.
      if (psel && penable && pready && pwrite && !pslverr && paddr == TIMING_ADDRESS &&
          pstrb == 4'hF)
        timing = pwdata;

      previous_low   = !request;
      previous_reset = 1'b0;
      waiting   <= state != ANSWERED;
      read_data <= (state == ANSWERED && !is_pulse) ? answer : noise.next();
    end
  end
endmodule

// =============================================================================
// hb_fuse_array.sv : fuse array with timed read and program port
// =============================================================================

module hb_fuse_array
  import hb_tb_pkg::*;
#(
    parameter int FUSE_BITS     = 4096,
    parameter int ACCESS_CYCLES = 5,
    parameter int PULSE_CYCLES  = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           read,
    input  logic [$clog2(FUSE_BITS)-6:0]   address,
    output logic [31:0]                    read_data,
    input  logic                           program_pulse,
    input  logic [$clog2(FUSE_BITS)-1:0]   program_address
);
  hb_fuse_model                     model;
  bit                               previous_read;
  bit   [$clog2(FUSE_BITS)-6:0]     previous_address;
  int                               held;
  bit                               previous_pulse;
  bit   [$clog2(FUSE_BITS)-1:0]     previous_pulse_address;
  int                               pulse_length;
  bit                               previous_rst_n;
  bit                               seen_reset;
  hb_rng                            noise;

  longint unsigned                  seed;

  // Read data that is not yet valid is noise drawn from the test seed.
  initial begin
    previous_rst_n = 1'b1;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    model = new(FUSE_BITS, ACCESS_CYCLES, PULSE_CYCLES);
    hb_tb_pkg::fuse = model;
    noise = new(seed * 64'd1000003 + 64'd7);
  end

  // cycles the current read has been held, this cycle included
  function automatic int held_now();
    if (!read) return 0;
    return (previous_read && address == previous_address) ? held + 1 : 1;
  endfunction

  // The design samples at the clock edge, so the data is set up half a cycle
  // earlier from the count that includes the current cycle.
  always @(negedge clk) begin
    if (read && held_now() >= ACCESS_CYCLES) read_data <= model.word(int'(address));
    else read_data <= noise.next();
  end

  // Nothing is checked before the first reset edge, and a reset cuts any
  // read or pulse without an error.
  always @(posedge clk) begin
    if (!seen_reset || !rst_n) begin
      if (seen_reset && !previous_rst_n && (read || program_pulse))
        model.errors.push_back("fuse access during reset");
      if (!rst_n) seen_reset <= 1'b1;
      held           <= 0;
      pulse_length   <= 0;
      previous_read  <= 1'b0;
      previous_pulse <= 1'b0;
    end else begin
      if (read && program_pulse) model.errors.push_back("read and program together");

      // read
      if (previous_read && held < ACCESS_CYCLES && (!read || address != previous_address))
        model.errors.push_back($sformatf("read of word %0d ended after %0d cycles",
                                         previous_address, held));
      if (read && !(previous_read && address == previous_address)) model.note_read();

      // program
      if (previous_pulse && (!program_pulse || program_address != previous_pulse_address))
        model.pulse(int'(previous_pulse_address), pulse_length);
      if (program_pulse && previous_pulse && program_address != previous_pulse_address)
        model.errors.push_back($sformatf("address changed from %0d to %0d during a pulse",
                                         previous_pulse_address, program_address));

      held           <= held_now();
      pulse_length   <= !program_pulse ? 0 :
          (previous_pulse && program_address == previous_pulse_address) ? pulse_length + 1 : 1;
      previous_read  <= read;
      previous_pulse <= program_pulse;
    end
    previous_address       <= address;
    previous_pulse_address <= program_address;
    previous_rst_n         <= rst_n;
  end
endmodule

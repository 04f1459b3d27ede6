// =============================================================================
// hb_tan_fuse_box.sv : fuse box macro model with port rule checks
// =============================================================================

module hb_tan_fuse_box
  import hb_tan_tb_pkg::*;
#(
    parameter int FUSE_BITS     = 8192,
    parameter int ACCESS_CYCLES = 6,
    parameter int PULSE_CYCLES  = 12
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         read,
    input  logic [$clog2(FUSE_BITS)-6:0] address,
    output logic [31:0]                  read_data,
    input  logic                         program_pulse,
    input  logic [$clog2(FUSE_BITS)-1:0] program_address
);
  hb_tan_fuse_box_model model;
  hb_tan_box_access     current;
  hb_tan_rng            noise;
  longint               cycle;
  bit                   seen_reset;
  bit                   previous_rst_n;
  bit                   trace;
  longint unsigned      seed;

  // Read data that is not yet valid is noise drawn from the test seed.
  initial begin
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    trace = $test$plusargs("TAN_BOX_TRACE");
    model = new(FUSE_BITS, ACCESS_CYCLES, PULSE_CYCLES);
    hb_tan_tb_pkg::fuse_box = model;
    noise = new(seed * 64'd1000033 + 64'd11);
    cycle = 0;
    previous_rst_n = 1'b1;
    current = null;
  end

  function automatic bit same_access();
    if (current == null) return 0;
    if (current.pulse) return program_pulse && !read && int'(program_address) == current.address;
    return read && !program_pulse && int'(address) == current.address;
  endfunction

  // The root samples at the clock edge, so the data is set up half a cycle
  // earlier from the count that includes the current cycle.
  always @(negedge clk) begin
    int held;
    held = same_access() ? current.length + 1 : (read ? 1 : 0);
    if (read && !program_pulse && held >= ACCESS_CYCLES) read_data <= model.word(int'(address));
    else read_data <= noise.next();
  end

  // Nothing is checked before the first reset edge. A port still high at the
  // first reset edge is legal, because the root's flops clear at that edge.
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (trace && (read || program_pulse))
      $display("box edge %0d: read %0d word %0d data %08h program %0d bit %0d", cycle, read,
               address, read_data, program_pulse, program_address);
    if (!rst_n) seen_reset = 1'b1;
    if (seen_reset) begin
      if (read && program_pulse)
        model.errors.push_back($sformatf("read and program together at cycle %0d", cycle));
      if (!rst_n && !previous_rst_n && (read || program_pulse))
        model.errors.push_back($sformatf("fuse box port driven during reset at cycle %0d", cycle));

      // An access that ends at a reset edge was cut by the reset.
      if (current != null && !same_access()) begin
        if (!rst_n) current.cut = 1'b1;
        if (read || program_pulse)
          model.errors.push_back($sformatf(
              "%s %0d from cycle %0d followed at cycle %0d without an idle cycle",
              current.pulse ? "pulse on bit" : "read of word", current.address,
              current.start_cycle, cycle));
        model.finished(current);
        current = null;
      end else if (current != null) begin
        current.length++;
        current.end_cycle = cycle;
        if (!rst_n) current.cut = 1'b1;
      end

      if (current == null && (read || program_pulse) && !(read && program_pulse)) begin
        current = new(program_pulse, program_pulse ? int'(program_address) : int'(address), cycle);
        current.length    = 1;
        current.end_cycle = cycle;
        current.cut       = !rst_n;
        model.started(current);
      end
    end
    previous_rst_n = rst_n;
  end
endmodule

// =============================================================================
// hb_tan_test_broadcast.sv : broadcast writes and their merged error
// =============================================================================

class hb_tan_test_broadcast extends hb_tan_test_base;
  function new(hb_tan_stress_env env);
    super.new(env);
  endfunction

  task check_leaves(bit [11:0] offset, string when);
    bit [31:0] data;
    for (int leaf = 0; leaf < 4; leaf++) env.read(tan_address(leaf, offset), data);
    void'(env.sb.check(1, when));
  endtask

  task body();
    bit [31:0] data;
    bit        error;
    bit [31:0] value;
    bit [11:0] offset;

    // plain broadcasts, full and partial strobes
    repeat (4) begin
      bit [3:0] strobe = rng().chance(50) ? 4'hF : 4'(rng().range(1, 15));
      offset = plain_offset();
      value  = rng().next();
      env.host_access(1'b1, tan_address(TAN_ID_BROADCAST, offset), value, strobe, data, error);
      void'(env.sb.compare(error, 0, "broadcast PSLVERR"));
      for (int leaf = 0; leaf < 4; leaf++) begin
        hb_tan_apb_transfer transfer = slaves[leaf].log[slaves[leaf].log.size()-1];
        void'(env.sb.check(transfer.write && transfer.paddr == offset && transfer.pwdata == value,
                           $sformatf("leaf %0d took the broadcast", leaf)));
      end
      check_leaves(offset, "broadcast read back");
    end

    // every controller refuses the offset
    env.host_access(1'b1, tan_address(TAN_ID_BROADCAST, 12'h804), rng().next(), 4'hF, data, error);
    void'(env.sb.compare(error, 1, "broadcast refused by every controller"));

    // one controller in reset gives the merged error
    for (int leaf = 0; leaf < 4; leaf++) begin
      env.next_cycle();
      env.ctrl_reset_begin(leaf);
      env.cycles(3);
      offset = plain_offset();
      env.host_access(1'b1, tan_address(TAN_ID_BROADCAST, offset), rng().next(), 4'hF, data,
                      error);
      void'(env.sb.compare(error, 1, $sformatf("broadcast with leaf %0d in reset", leaf)));
      env.host_access(1'b0, tan_address(leaf, offset), 0, 0, data, error);
      void'(env.sb.compare(error, 1, $sformatf("read of leaf %0d in reset", leaf)));
      env.next_cycle();
      env.ctrl_reset_end(leaf);
      // first cycle after the controller reset
      env.host_access(1'b0, tan_address(leaf, offset), 0, 0, data, error, 1);
      void'(env.sb.compare(error, 0, $sformatf("read of leaf %0d after its reset", leaf)));
    end

    // broadcasts back to back with unicasts between
    repeat (6) begin
      offset = plain_offset();
      env.write(tan_address(TAN_ID_BROADCAST, offset), rng().next());
      env.write(tan_address(rng().below(4), offset), rng().next());
      env.write(tan_address(TAN_ID_BROADCAST, plain_offset()), rng().next());
      check_leaves(offset, "mixed writes read back");
    end
  endtask
endclass

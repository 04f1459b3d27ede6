// =============================================================================
// hb_scr_tests_pkg.sv : engine tests and the run entry point
// =============================================================================

// Test classes take the environment under the name of the member they set.
/* verilator lint_off VARHIDDEN */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package hb_scr_tests_pkg;
  import hb_scr_ref_pkg::*;
  import hb_scr_tb_pkg::*;

  `include "hb_scr_test_base.svh"
  `include "hb_scr_tests_scrub.svh"
  `include "hb_scr_tests_repair.svh"
  `include "hb_scr_tests_race.svh"
  `include "hb_scr_tests_reset.svh"
  `include "hb_scr_tests_random.svh"
  `include "hb_scr_tests_model.svh"
  `include "hb_scr_tests_extra.svh"
  `include "hb_scr_tests_meet.svh"

  // reset test with one-cycle resets
  function automatic hb_scr_test one_cycle(hb_scr_reset_test test);
    test.short_reset = 1;
    return test;
  endfunction

  function automatic hb_scr_test create(string name, hb_scr_env env);
    case (name)
      "soft_scrub":         begin hb_scr_soft_scrub test = new(env); return test; end
      "event_first":        begin hb_scr_event_first test = new(env); return test; end
      "uncorrectable":      begin hb_scr_uncorrectable test = new(env); return test; end
      "event_overflow":     begin hb_scr_event_overflow test = new(env); return test; end
      "log_overflow":       begin hb_scr_log_overflow test = new(env); return test; end
      "throughput":         begin hb_scr_throughput test = new(env); return test; end
      "guard":              begin hb_scr_guard test = new(env); return test; end
      "hard_row":           begin hb_scr_hard_row test = new(env); return test; end
      "hard_column":        begin hb_scr_hard_column test = new(env); return test; end
      "column_second":      begin hb_scr_column_second test = new(env); return test; end
      "kind_forced":        begin hb_scr_kind_forced test = new(env); return test; end
      "crossing_cell":      begin hb_scr_crossing_cell test = new(env); return test; end
      "fallback_kind":      begin hb_scr_fallback_kind test = new(env); return test; end
      "all_spares":         begin hb_scr_all_spares test = new(env); return test; end
      "spare_bad_row":      begin hb_scr_spare_bad_row test = new(env); return test; end
      "spare_bad_column":   begin hb_scr_spare_bad_column test = new(env); return test; end
      "spare_bad_crossing": begin hb_scr_spare_bad_crossing test = new(env); return test; end
      "sw_repair":          begin hb_scr_sw_repair test = new(env); return test; end
      "sw_refused":         begin hb_scr_sw_refused test = new(env); return test; end
      "clear_event":        begin hb_scr_clear_event test = new(env); return test; end
      "log_read_event":     begin hb_scr_log_read_event test = new(env); return test; end
      "sw_no_spare":        begin hb_scr_sw_no_spare test = new(env); return test; end
      "sw_no_spare_bad":    begin hb_scr_sw_no_spare_bad test = new(env); return test; end
      "hard_no_spare_bad":  begin hb_scr_hard_no_spare_bad test = new(env); return test; end
      "init_chain":         begin hb_scr_init_chain test = new(env); return test; end
      "repair_latency":     begin hb_scr_repair_latency test = new(env); return test; end
      "update_window":      begin hb_scr_update_window test = new(env); return test; end
      "race_writeback":     begin hb_scr_race_writeback test = new(env); return test; end
      "race_reread":        begin hb_scr_race_reread test = new(env); return test; end
      "race_copy":          begin hb_scr_race_copy test = new(env); return test; end
      "mirror_full":        begin hb_scr_mirror_full test = new(env); return test; end
      "race_rmw":           begin hb_scr_race_rmw test = new(env); return test; end
      "reset_fix":          begin hb_scr_reset_fix test = new(env); return test; end
      "reset_test":         begin hb_scr_reset_test_phase test = new(env); return test; end
      "reset_copy":         begin hb_scr_reset_copy test = new(env); return test; end
      "reset_rotation":     begin hb_scr_reset_rotation test = new(env); return test; end
      "reset_window":       begin hb_scr_reset_window test = new(env); return test; end
      "reset_fix_short":    begin hb_scr_reset_fix test = new(env); return one_cycle(test); end
      "reset_test_short":   begin hb_scr_reset_test_phase test = new(env); return one_cycle(test); end
      "reset_copy_short":   begin hb_scr_reset_copy test = new(env); return one_cycle(test); end
      "reset_rotation_short": begin hb_scr_reset_rotation test = new(env); return one_cycle(test); end
      "reset_window_short": begin hb_scr_reset_window test = new(env); return one_cycle(test); end
      "abort_restore":      begin hb_scr_abort_restore test = new(env); return test; end
      "random":             begin hb_scr_random test = new(env); return test; end
      "traffic":            begin hb_scr_traffic test = new(env); return test; end
      "log_race":           begin hb_scr_log_race test = new(env); return test; end
      "registers":          begin hb_scr_registers test = new(env); return test; end
      "copy_uncorr":        begin hb_scr_copy_uncorr test = new(env); return test; end
      "abort_early":        begin hb_scr_abort_early test = new(env); return test; end
      "sw_wait":            begin hb_scr_sw_wait test = new(env); return test; end
      "fix_drop":           begin hb_scr_fix_drop test = new(env); return test; end
      "event_hard":         begin hb_scr_event_hard test = new(env); return test; end
      "check_fail":         begin hb_scr_check_fail test = new(env); return test; end
      "model_fix_same_cycle": begin
        hb_scr_model_fix_same_cycle test = new(env);
        return test;
      end
      "model_queue_full_late": begin
        hb_scr_model_queue_full_late test = new(env);
        return test;
      end
      "model_window_first_cycle": begin
        hb_scr_model_window_first_cycle test = new(env);
        return test;
      end
      "model_mirror_starves_copy": begin
        hb_scr_model_mirror_starves_copy test = new(env);
        return test;
      end
      "model_rmw_after_writeback": begin
        hb_scr_model_rmw_after_writeback test = new(env);
        return test;
      end
      "model_shadow_cancel": begin
        hb_scr_model_shadow_cancel test = new(env);
        return test;
      end
      default:              return null;
    endcase
  endfunction

  task automatic run(virtual hb_scr_tb_if vif, string build, string name, int seed,
                     output bit passed);
    hb_scr_env  env = new(vif, build, name, seed);
    hb_scr_test test = create(name, env);
    if (test == null) begin
      $display("FAIL %s/%s seed=%0d: no such test", build, name, seed);
      passed = 0;
      return;
    end
    test.run(passed);
  endtask
endpackage
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */

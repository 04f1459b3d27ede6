// =============================================================================
// hb_test_random.sv : random faults, uniform and clustered, on a seed
// =============================================================================

class hb_test_random extends hb_test_base;
  function new(hb_env env);
    super.new(env);
  endfunction

  virtual function int pick_memory();
    int large_choice[4] = '{12, 9, 5, 2};
    int small_choice[3] = '{1, 2, 0};
    if (env.build.is_large) return large_choice[env.seed % 4];
    return small_choice[env.seed % 3];
  endfunction

  // One fault of a random kind on main cell (row, col), or in a spare.
  function void place(int m, int row, int col, bit in_spare);
    hb_sram_model model = srams[m];
    hb_area_e     area = AREA_MAIN;
    int           line = row;
    int           position = col;
    int           kind = env.rng.below(10);

    if (in_spare) begin
      case (env.rng.below(3))
        0: if (model.spare_rows > 0) begin
          area = AREA_SPARE_ROW;
          line = env.rng.below(model.spare_rows);
        end
        1: if (model.spare_cols > 0) begin
          area     = AREA_SPARE_COL;
          position = env.rng.below(model.spare_cols);
        end
        default: if (model.spare_rows > 0 && model.spare_cols > 0) begin
          area     = AREA_CROSS;
          line     = env.rng.below(model.spare_rows);
          position = env.rng.below(model.spare_cols);
        end
      endcase
    end

    if (kind < 6) model.stuck_at(area, line, position, env.rng.next() [0]);
    else if (kind < 8) model.transition_at(area, line, position, env.rng.next() [0]);
    else begin
      // The aggressor shares the victim's area. A spare cell coupled to the
      // main array is only disturbed by the array test, after the spare test
      // has passed it, and no march can see that before the spare is used.
      int aggressor_line = line;
      int aggressor_position = position;
      while (aggressor_line == line && aggressor_position == position) begin
        aggressor_line = area == AREA_SPARE_ROW || area == AREA_CROSS ?
            env.rng.below(model.spare_rows) : env.rng.below(model.rows);
        aggressor_position = area == AREA_SPARE_COL || area == AREA_CROSS ?
            env.rng.below(model.spare_cols) : env.rng.below(model.cols);
        if (area == AREA_CROSS && model.spare_rows * model.spare_cols < 2) break;
      end
      if (aggressor_line != line || aggressor_position != position)
        model.coupling(area, line, position, area, aggressor_line, aggressor_position,
                       env.rng.range(TRIGGER_ANY, TRIGGER_FALL), env.rng.next() [0],
                       env.rng.next() [0]);
      else model.stuck_at(area, line, position, env.rng.next() [0]);
    end
  endfunction

  task body();
    int m = pick_memory();
    int state;
    int spares = env.build.sr_m[m] + env.build.sc_m[m];
    int count = env.rng.range(1, 2 * spares);
    int placed = 0;

    env.options = 3'(env.rng.below(8));
    env.use_irq = env.rng.next() [0];

    // Odd seeds program at the fuse array's shortest read and pulse.
    if (env.seed % 2 == 1) env.fuse_timing = 32'h0008_0005;
    bring_up();

    while (placed < count) begin
      hb_sram_model model = srams[m];
      if (env.rng.chance(30)) begin
        // cluster on one line
        bit on_row = env.rng.next() [0];
        int line = on_row ? env.rng.below(model.rows) : env.rng.below(model.cols);
        int size = env.rng.range(2, 5);
        for (int k = 0; k < size && placed < count; k++, placed++)
          if (on_row) place(m, line, env.rng.below(model.cols), 1'b0);
          else place(m, env.rng.below(model.rows), line, 1'b0);
      end else begin
        place(m, env.rng.below(model.rows), env.rng.below(model.cols), env.rng.chance(15));
        placed++;
      end
    end
    env.sb.note($sformatf("memory %0d, %0d faults, options %0d", m, count, env.options));
    foreach (srams[m].faults[f]) env.sb.note(srams[m].fault_text(srams[m].faults[f]));
    env.repair_flow(m, state);
    void'(env.sb.check(state != RES_NOT_RUN, "memory was tested"));
  endtask
endclass

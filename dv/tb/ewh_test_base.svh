virtual class ewh_test;
  ewh_env    env;
  ewh_tb_cfg cfg;

  function new(ewh_env env);
    this.env = env;
    this.cfg = env.cfg;
  endfunction

  pure virtual task body();

  virtual function void configure();
  endfunction

  task run();
    int unsigned interval;
    configure();
    env.reset_system(6);
    if ($test$plusargs("predictor")) set_predictor(1);
    if ($value$plusargs("ecc_flip_rate=%d", interval) && interval > 0) begin
      env.flips = new(env, interval);
      fork
        env.flips.run();
      join_none
    end
    if ($value$plusargs("tag_flip_rate=%d", interval) && interval > 0) begin
      env.tag_flips = new(env);
      fork
        env.tag_flips.run(interval);
      join_none
    end
    body();
  endtask

  function ewh_script script(int agent);
    ewh_script created = new(cfg, agent);
    return created;
  endfunction

  function void submit(ewh_program generated);
    env.cores[generated.agent/2].add_program(generated.agent % 2, generated);
  endfunction

  function void random_traffic(ewh_traffic traffic, int programs, bit [Agents-1:0] agents);
    for (int agent = 0; agent < Agents; agent++) begin
      if (!agents[agent]) continue;
      for (int i = 0; i < programs; i++) begin
        ewh_program generated = new(cfg, traffic, agent);
        if (!generated.randomize()) env.error("test", "program randomization failed");
        submit(generated);
      end
    end
  endfunction

  task run_programs(longint limit);
    env.wait_finished(limit);
  endtask

  task finish();
    env.final_check();
    if (!env.stopped && !env.errors_planned) check_error_registers();
  endtask

  // A run without planted errors must leave every error register at zero. With random single
  // flips, a core whose flipped word was surely read must have counted a corrected error, and
  // nothing may be uncorrectable.
  task check_error_registers();
    logic [31:0] version;
    env.apb[0].read_value(ewh_apb_driver::VersionOffset, version);
    if (version < ewh_apb_driver::ErrorVersion) begin
      env.note($sformatf("error registers not checked: VERSION %h has none", version));
      return;
    end
    for (int c = 0; c < Cores; c++) begin
      ewh_apb_driver apb = env.apb[c];
      logic [31:0] corrected, status, tag_corrected;
      int unsigned made = env.flips != null ? env.flips.made[c] : 0;
      int unsigned reads = env.flips != null ? env.flips.certain_reads[c] : 0;
      int unsigned tag_made = env.tag_flips != null ? env.tag_flips.made[c] : 0;
      apb.read_value(ewh_apb_driver::ErrTagCorrectedOffset, tag_corrected);
      apb.read_expect(ewh_apb_driver::ErrTagUncorrectedOffset, 32'h0);
      apb.read_expect(ewh_apb_driver::ErrDataUncorrectedOffset, 32'h0);
      apb.read_value(ewh_apb_driver::ErrDataCorrectedOffset, corrected);
      apb.read_value(ewh_apb_driver::ErrStatusOffset, status);
      if (env.tag_flips != null) env.tag_flips.check_counter(c, tag_corrected, status);
      else if (tag_corrected != 0)
        env.error($sformatf("core %0d errors", c), $sformatf(
                  "ERR_TAG_CORRECTED %0d with no tag flip made", tag_corrected));
      if ((status & 32'h16) != 0 || (made + tag_made == 0 && status != 0))
        env.error($sformatf("core %0d errors", c), $sformatf("ERR_STATUS %h after the run", status
                  ));
      if (made == 0 && (corrected != 0 || (tag_made == 0 && status[0])))
        env.error($sformatf("core %0d errors", c), $sformatf(
                  "ERR_DATA_CORRECTED %0d and ERR_STATUS %h with no flip made", corrected, status));
      if (reads > 0 && (corrected == 0 || !status[0]))
        env.error($sformatf("core %0d errors", c), $sformatf(
                  "ERR_DATA_CORRECTED %0d and ERR_STATUS %h after %0d hits on flipped words",
                  corrected,
                  status,
                  reads
                  ));
      if (made > 0)
        $display(
            "figure: core %0d flipped words = %0d, hits on them = %0d, ERR_DATA_CORRECTED = %0d (no target)",
            c,
            made,
            reads,
            corrected
        );
    end
    if (env.flips != null) begin
      int unsigned made = 0, reads = 0;
      for (int c = 0; c < Cores; c++) begin
        made += env.flips.made[c];
        reads += env.flips.certain_reads[c];
      end
      // without a hit on a flipped word the counter check above has nothing to compare
      if (made == 0 || reads == 0)
        env.error("flips", $sformatf(
                  "%0d flipped words and %0d hits on them, so ERR_DATA_CORRECTED was not checked",
                  made,
                  reads
                  ));
    end
    if (env.tag_flips != null) env.tag_flips.summary();
  endtask

  // a measured figure against the requirement's target
  function void figure(string name, real value, real target, bit at_least, string unit = "");
    bit met = at_least ? value >= target : value <= target;
    $display("figure: %s = %0.3f%s (target %s %0.3f%s) %s", name, value, unit,
             at_least ? ">=" : "<=", target, unit, met ? "met" : "MISSED");
    if (!met)
      env.error("figure", $sformatf("%s %0.3f misses its target %0.3f", name, value, target));
  endfunction

  // a figure the requirements give no target for
  function void measured(string name, real value, string unit = "");
    $display("figure: %s = %0.3f%s (no target)", name, value, unit);
  endfunction

  task apb_write(int core, logic [11:0] addr, logic [31:0] data, bit refused = 0);
    env.apb[core].write_expect(addr, data, refused);
  endtask

  task set_modes(bit older_wins, bit way_masks, bit spill);
    for (int c = 0; c < Cores; c++)
    apb_write(c, ewh_apb_driver::ControlOffset, {28'b0, cfg.predictor, spill, way_masks, older_wins});
    cfg.older_wins = older_wins;
    cfg.way_masks = way_masks;
    cfg.spill = spill;
  endtask

  // Clearing the field ends every hold from the cycle after the access phase.
  task set_predictor(bit on, int core = -1);
    for (int c = 0; c < Cores; c++) begin
      if (core >= 0 && c != core) continue;
      apb_write(c, ewh_apb_driver::ControlOffset,
                {28'b0, on, cfg.spill, cfg.way_masks, cfg.older_wins});
      env.cores[c].predictor_on = on;
      if (!on)
        for (int t = 0; t < 2; t++)
        if (env.cores[c].threads[t].hold_end > env.cycle)
          env.cores[c].threads[t].hold_end = env.cycle;
    end
    cfg.predictor = on;
  endtask

  task set_predictor_fields(int unsigned backoff_limit, int unsigned fallback_run);
    for (int c = 0; c < Cores; c++)
    apb_write(c, ewh_apb_driver::PredictorOffset, {16'b0, 8'(fallback_run), 5'b0, 3'(backoff_limit)});
    cfg.backoff_limit = backoff_limit;
    cfg.fallback_run  = fallback_run;
  endtask

  task set_hold_cap(int unsigned cycles);
    for (int c = 0; c < Cores; c++) apb_write(c, ewh_apb_driver::HoldCapOffset, 32'(cycles));
    cfg.hold_cap = cycles;
  endtask

  // HELD_BEGINS and HELD_CYCLES against the held cycles the core driver saw
  task check_held_counters(int core, int thread);
    ewh_thread_state st = env.cores[core].threads[thread];
    env.apb[core].read_expect(env.apb[core].held_begins_offset(thread), st.held_begins);
    env.apb[core].read_expect(env.apb[core].held_cycles_offset(thread), st.held_cycles);
  endtask

  task set_way_masks(int core, logic [7:0] thread0, logic [7:0] thread1);
    apb_write(core, 12'h010, {16'b0, thread1, thread0});
  endtask

  task wait_flag(int flag);
    while (!env.flags.exists(flag) && !env.stopped) env.wait_cycles(1);
  endtask
endclass

class ewh_env;
  ewh_tb_cfg         cfg;
  ewh_model          model;
  ewh_core_driver    cores                [Cores];
  ewh_home_node      home;
  ewh_apb_driver     apb                  [Cores];
  virtual ewh_sys_if sys;

  longint            cycle;
  timestamp_t        current_time;
  timestamp_t        previous_time;
  longint            last_progress;
  int                errors;
  bit                stopped;
  event              cycle_done;
  int unsigned       next_tx_id;
  bit                flags[int];
  bit                reset_active                  = 1;
  longint            release_edge                  = -10;
  bit                poke_during_reset;
  longint unsigned   reset_cycles_checked;
  string             test_name;

  function new();
    cfg   = new();
    model = new(this);
    home  = new(this);
    for (int c = 0; c < Cores; c++) begin
      cores[c] = new(this, c);
      apb[c]   = new(this, c);
    end
  endfunction

  function void error(string unit, string message);
    errors++;
    if (errors <= cfg.error_limit) $display("ERROR cycle %0d [%s] %s", cycle, unit, message);
    if (errors == cfg.error_limit) begin
      $display("ERROR cycle %0d error limit reached, stopping", cycle);
      stopped = 1;
    end
  endfunction

  function void note(string message);
    $display("cycle %0d: %s", cycle, message);
  endfunction

  function void progress(longint now);
    last_progress = now;
  endfunction

  function timestamp_t time_now();
    return sys.time_base;
  endfunction

  // sample everything, then drive everything

  task run();
    forever begin
      @(posedge sys.clk);
      cycle++;
      previous_time = current_time;
      current_time = sys.time_base;
      if (reset_active || cycle <= release_edge + 2) begin
        check_reset_outputs();
        if (reset_active && poke_during_reset) poke();
        if (!reset_active && cycle == release_edge + 2) begin
          home.cycle(cycle);
          for (int c = 0; c < Cores; c++) cores[c].drive(cycle);
          last_progress = cycle;
        end
        ->cycle_done;
        continue;
      end
      for (int c = 0; c < Cores; c++) cores[c].sample(cycle);
      home.cycle(cycle);
      for (int c = 0; c < Cores; c++) cores[c].drive(cycle);
      watchdog();
      ->cycle_done;
    end
  endtask

  function void watchdog();
    bit busy = !home.quiet();
    for (int c = 0; c < Cores; c++) if (!cores[c].finished()) busy = 1;
    if (!busy) last_progress = cycle;
    if (busy && cycle - last_progress > cfg.hang_cycles && !stopped) begin
      error("watchdog", $sformatf("no transfer for %0d cycles", cfg.hang_cycles));
      dump_state();
      stopped = 1;
    end
  endfunction

  function void dump_state();
    for (int c = 0; c < Cores; c++) begin
      for (int t = 0; t < 2; t++) begin
        ewh_thread_state st = cores[c].threads[t];
        string op = st.pc < st.ops.size() ? st.ops[st.pc].describe() : "end";
        $display(
            "  core %0d thread %0d: %s depth %0d pc %0d (%s) loads %0d replays %0d cmd %0d ack %0d empty %0d",
            c, t, st.state.name(), st.depth, st.pc, op, st.loads.size(), st.replays.size(),
            st.cmd_waiting, st.ack_needed, st.empty_seen);
        foreach (st.loads[id])
        $display(
            "    load %0d %h accepted %0d transactional %0d dead %0d replay %0d",
            id,
            st.loads[id].op.addr,
            st.loads[id].accepted,
            st.loads[id].transactional,
            st.loads[id].dead,
            st.loads[id].replay
        );
      end
      $display("  core %0d fabric: snoops %0d fills %0d writes %0d out snp %0d rsp %0d dat %0d", c,
               home.snoops[c].size(), home.fills[c].size(), home.write_requests[c].size(),
               home.out_snp[c].size(), home.out_rsp[c].size(), home.out_dat[c].size());
    end
    foreach (home.lines[line])
    if (home.lines[line].active != null)
      $display(
          "  line %h busy with %s of core %0d, %0d waiting, snoops pending %0d",
          line,
          home.lines[line].active.req.op.name(),
          home.lines[line].active.cache,
          home.lines[line].waiting.size(),
          home.lines[line].active.pending
      );
  endfunction

  // reset

  function void check_reset_outputs();
    if (cycle < 2) return;
    reset_cycles_checked++;
    for (int c = 0; c < Cores; c++) begin
      virtual ewh_core_if core_vif = cores[c].vif;
      virtual ewh_fabric_if fabric_vif = home.vif[c];
      virtual ewh_apb_if apb_vif = apb[c].vif;
      if (core_vif.load_req_ready !== '0 || core_vif.store_req_ready !== '0 ||
          core_vif.tx_cmd_ready !== '0 || core_vif.load_rsp_valid !== '0 ||
          core_vif.tx_rsp_valid !== '0 || core_vif.store_buffer_empty !== '1)
        error($sformatf("core %0d reset", c), $sformatf(
              "core side in reset: load ready %b store ready %b command ready %b load valid %b tx valid %b empty %b",
              core_vif.load_req_ready,
              core_vif.store_req_ready,
              core_vif.tx_cmd_ready,
              core_vif.load_rsp_valid,
              core_vif.tx_rsp_valid,
              core_vif.store_buffer_empty
              ));
      if (fabric_vif.req_valid !== 1'b0 || fabric_vif.rsp_out_valid !== 1'b0 ||
          fabric_vif.dat_out_valid !== 1'b0 || fabric_vif.snp_ready !== 1'b0 ||
          fabric_vif.rsp_in_ready !== 1'b0 || fabric_vif.dat_in_ready !== 1'b0)
        error($sformatf("core %0d reset", c), $sformatf(
              "fabric side in reset: request %b response %b data %b snoop ready %b response ready %b data ready %b",
              fabric_vif.req_valid,
              fabric_vif.rsp_out_valid,
              fabric_vif.dat_out_valid,
              fabric_vif.snp_ready,
              fabric_vif.rsp_in_ready,
              fabric_vif.dat_in_ready
              ));
      if (apb_vif.pready !== 1'b0 || apb_vif.pslverr !== 1'b0)
        error($sformatf("core %0d reset", c), "APB ready or error in reset");
    end
  endfunction

  // every input offers a transfer while reset holds, none may be taken
  function void poke();
    for (int c = 0; c < Cores; c++) begin
      virtual ewh_core_if core_vif = cores[c].vif;
      virtual ewh_fabric_if fabric_vif = home.vif[c];
      load_req_t load = '0;
      store_req_t store = '0;
      tx_cmd_t command = '0;
      fab_snp_t snoop = '0;
      load.addr  = 40'h00_0300_0000 + paddr_t'(8 * $urandom_range(63));
      load.size  = SizeDouble;
      store.addr = 40'h00_0300_0000;
      store.mask = '1;
      command.op = TxBegin;
      snoop.op   = SnpUnique;
      snoop.line = line_of(40'h00_0300_0000);
      core_vif.load_req_valid <= '1;
      core_vif.load_req <= {load, load};
      core_vif.store_req_valid <= 1'b1;
      core_vif.store_req <= store;
      core_vif.tx_cmd_valid <= 1'b1;
      core_vif.tx_cmd <= command;
      fabric_vif.snp_valid <= 1'b1;
      fabric_vif.snp <= snoop;
      fabric_vif.rsp_in_valid <= 1'b1;
      fabric_vif.rsp_in <= '0;
      fabric_vif.dat_in_valid <= 1'b1;
      fabric_vif.dat_in <= '0;
    end
  endfunction

  // the home node keeps its memory and forgets everything in flight
  task reset_assert();
    @(cycle_done);
    sys.rst_n <= 1'b0;
    reset_active = 1;
    for (int c = 0; c < Cores; c++) begin
      cores[c].reset();
      cores[c].idle();
      apb[c].idle();
    end
    home.reset();
    home.idle();
    model.rebase(home.memory);
  endtask

  // returns in the cycle of the release, two cycles before the logic leaves reset
  task reset_release();
    for (int c = 0; c < Cores; c++) cores[c].idle();
    home.idle();
    sys.rst_n <= 1'b1;
    reset_active = 0;
    release_edge = cycle;
  endtask

  task reset_system(int hold);
    reset_assert();
    repeat (hold) @(cycle_done);
    reset_release();
    repeat (2) @(cycle_done);
  endtask

  task set_time(timestamp_t value);
    @(cycle_done);
    sys.time_value <= value;
    sys.time_load  <= 1'b1;
    @(cycle_done);
    sys.time_load <= 1'b0;
  endtask

  // waiting

  task wait_cycles(int count);
    repeat (count) @(cycle_done);
  endtask

  function bit all_finished();
    for (int c = 0; c < Cores; c++) if (!cores[c].finished()) return 0;
    return 1;
  endfunction

  function bit buffers_empty();
    for (int c = 0; c < Cores; c++) if (cores[c].vif.store_buffer_empty !== 2'b11) return 0;
    return 1;
  endfunction

  task wait_finished(longint limit);
    longint start = cycle;
    while (!all_finished() && !stopped) begin
      @(cycle_done);
      if (cycle - start > limit) begin
        error("test", $sformatf("programs not finished after %0d cycles", limit));
        dump_state();
        stopped = 1;
      end
    end
  endtask

  task wait_quiet(longint limit);
    longint start = cycle;
    while (!(all_finished() && buffers_empty() && home.quiet()) && !stopped) begin
      @(cycle_done);
      if (cycle - start > limit) begin
        error("test", $sformatf("system not quiet after %0d cycles", limit));
        dump_state();
        stopped = 1;
      end
    end
  endtask

  // flush every cached line to the home node and compare memory with the model
  task final_check();
    line_addr_t touched[line_addr_t];
    int failures = 0;
    wait_quiet(50000);
    if (stopped) return;
    wait_cycles(4);
    home.start_flush(cycle);
    wait_quiet(50000);
    if (stopped) return;
    foreach (model.history[chunk]) touched[line_of(chunk)] = line_of(chunk);
    foreach (home.memory[line]) touched[line] = line;
    foreach (touched[line]) begin
      string failure = model.check_line(line, home.line_data(line), cycle, cycle);
      if (failure != "") begin
        failures++;
        if (failures <= 3) error("memory", $sformatf("final memory of line %h: %s", line, failure));
      end
    end
    void'(model.recheck(3));
    note($sformatf("final memory checked on %0d lines", touched.size()));
  endtask

  function void report(string name);
    longint unsigned
        loads = 0, hits = 0, misses = 0, replays = 0, stores = 0, commits = 0, aborts = 0;
    int commit_latency = 0, abort_latency = 0, interrupt_latency = 0;
    for (int c = 0; c < Cores; c++) begin
      loads += cores[c].loads_ok;
      hits += cores[c].hits;
      misses += cores[c].misses;
      replays += cores[c].replays;
      stores += cores[c].stores_accepted;
      commits += cores[c].commits;
      aborts += cores[c].aborts;
      if (cores[c].commit_latency_max > commit_latency)
        commit_latency = cores[c].commit_latency_max;
      if (cores[c].abort_latency_max > abort_latency) abort_latency = cores[c].abort_latency_max;
      if (cores[c].interrupt_latency_max > interrupt_latency)
        interrupt_latency = cores[c].interrupt_latency_max;
    end
    $display(
        "figures: cycles %0d loads %0d (hits %0d at %0d cycles, misses %0d, replays %0d) stores %0d",
        cycle, loads, hits, HitLatency, misses, replays, stores);
    $display(
        "figures: commits %0d aborts %0d, commit latency max %0d, abort latency max %0d, interrupt abort latency max %0d",
        commits, aborts, commit_latency, abort_latency, interrupt_latency);
    for (int c = 0; c < Cores; c++) begin
      string causes = "";
      foreach (cores[c].abort_causes[cause])
      causes = {causes, $sformatf(" %s %0d", cause.name(), cores[c].abort_causes[cause])};
      if (causes != "") $display("figures: core %0d aborts:%s", c, causes);
    end
    $display(
        "figures: model bytes checked %0d (%0d with one legal value), transactional bytes %0d, line bytes %0d",
        model.bytes_checked, model.bytes_exact, model.tx_bytes_checked, model.line_bytes_checked);
    $display("figures: snoops %0d retries %0d refusals %0d snoop data %0d stale write-backs %0d",
             home.snoops_sent, home.snoop_retries, home.snoop_refusals, home.snoop_data,
             home.stale_write_backs);
    if (errors == 0) $display("TEST PASSED %s", name);
    else $display("TEST FAILED %s (%0d errors)", name, errors);
  endfunction
endclass

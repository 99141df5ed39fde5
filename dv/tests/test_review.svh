// a snoop that aborts the writer of a line must not carry the writer's data
class test_dr1_snoop_aborts_writer extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    ewh_script writer = script(0);
    ewh_script thief = script(2);
    for (int i = 0; i < 30; i++) begin
      paddr_t line = line_address(5 + i % 6, 800);
      if (i % 2) writer.store_random(line + 48);
      else writer.load(line);
      writer.fence();
      writer.tx_begin();
      writer.store_random(line + 16 * (i % 4), 16'h3C3C);
      writer.delay(60);
      writer.tx_commit(1, 0);
      thief.delay(20 + $urandom_range(50));
      if (i % 3 == 0) thief.load(line + 16 * (i % 4));
      else thief.store_random(line, 16'h0001);
      thief.fence();
    end
    submit(writer);
    submit(thief);
    run_programs(100000);
    finish();
    if (!env.cores[0].abort_causes.exists(CauseConflict))
      env.error("test", "the writer was never aborted by a snoop");
  endtask
endclass

// snoops, loads and store drains meeting on one line at every cycle offset
class test_dr2_snoop_alignment extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.fabric_random = 0;
    cfg.latency_min   = 1;
  endfunction

  virtual task body();
    ewh_script holder = script(0);
    ewh_script drainer = script(1);
    ewh_script remote = script(2);
    for (int i = 0; i < 48; i++) begin
      paddr_t line = line_address(90, 900 + i % 3);
      holder.tx_begin();
      holder.load(line);
      holder.store_random(line + 16, 16'h00F0);
      holder.delay(8);
      holder.tx_commit();
      holder.fence();
      drainer.delay(i % 8);
      drainer.store_random(line + 32, 16'h0F00);
      drainer.load(line + 32);
      remote.delay(i % 16);
      if (i % 2) remote.store_random(line, 16'h000F);
      else remote.load(line + 16);
      remote.delay(10);
    end
    submit(holder);
    submit(drainer);
    submit(remote);
    run_programs(100000);
    finish();
  endtask
endclass

// the abort cycle swept across the load and drain stages of a transaction
class test_dr3_abort_sweep extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.fabric_random = 0;
    cfg.latency_min   = 2;
  endfunction

  virtual task body();
    ewh_script victim = script(0);
    ewh_script observer = script(2);
    for (int i = 0; i < 40; i++) begin
      paddr_t line = line_address(100 + i % 4, 1000);
      if (i % 2) victim.store_random(line);
      victim.load(line);
      victim.fence();
      victim.tx_begin();
      victim.store_random(line + 16 * (i % 4), 16'h5A5A);
      victim.load(line + 16 * (i % 4));
      victim.delay(i / 4);
      victim.interrupt(2);
      victim.store_random(line + 16 * ((i + 1) % 4), 16'hFFFF);
      victim.delay(12);
      victim.tx_commit(1, 0);
      observer.delay(25);
      observer.load(line + 16 * (i % 4));
      observer.load(line + 16 * ((i + 1) % 4) + 8);
    end
    submit(victim);
    submit(observer);
    run_programs(100000);
    finish();
    if (!env.cores[0].abort_causes.exists(CauseInterrupt))
      env.error("test", "no interrupt abort happened");
  endtask
endclass

// two write-backs of one line, the first acknowledged late, while a snoop asks for it
class test_dr4_two_writebacks extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.wb_ack_delay = 150;
  endfunction

  virtual task body();
    ewh_script writer = script(0);
    ewh_script reader = script(2);
    for (int i = 0; i < 8; i++) begin
      int set = 110 + i;
      paddr_t line = line_address(set, 1100);
      writer.store_random(line);
      writer.fence();
      writer.tx_begin();
      writer.store_random(line + 16, 16'hF00F);
      writer.tx_commit();
      writer.fence();
      writer.store_random(line + 32, 16'h00FF);
      for (int way = 0; way < 9; way++)
      writer.store_random(line_address(set, 1101 + way), 16'h0001);
      writer.fence();
      reader.delay(60 + $urandom_range(80));
      reader.load(line + 16);
      reader.load(line + 32);
      reader.delay(150);
    end
    submit(writer);
    submit(reader);
    run_programs(150000);
    finish();
    if (env.home.write_cleans == 0) env.error("test", "no WriteClean was sent");
  endtask
endclass

// BEGIN, COMMIT and ABORT in each cycle between an abort and its ACK
class test_dr5_commands_after_abort extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    ewh_script core0 = script(0);
    ewh_script check = script(2);
    env.cores[0].threads[0].auto_ack = 0;
    for (int i = 0; i < 24; i++) begin
      paddr_t line = line_address(60 + i % 8, 1200);
      core0.command(OpBegin);
      core0.store_random(line, 16'h00FF);
      core0.interrupt(2);
      core0.delay(i % 8);
      case (i % 3)
        0: core0.command(OpBegin);
        1: core0.command(OpCommit);
        default: core0.command(OpAbort, 8'(i));
      endcase
      core0.store_random(line + 16, 16'hFF00);
      core0.load(line);
      core0.command(i % 2 ? OpCommit : OpBegin);
      core0.delay(8);
      core0.command(OpAck);
      core0.store_random(line + 32, 16'h0F0F);
      core0.fence();
      check.delay(30);
      check.load(line);
      check.load(line + 16);
      check.load(line + 32);
    end
    submit(core0);
    submit(check);
    run_programs(100000);
    env.cores[0].threads[0].auto_ack = 1;
    finish();
  endtask
endclass

// a full store buffer of partial stores drains after its commit point while
// another core's read of one of its lines arrives
class test_dr11_commit_full_buffer extends ewh_test;
  bit          round_lines[line_addr_t];
  longint      commit_cycle = -1;
  bit          draining;
  line_addr_t  snooped[int];
  int unsigned retries_in_drain;
  longint      retried_commits[$];
  int          drains[$];
  int unsigned full_rounds;
  bit          monitoring;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.fabric_random = 0;
    cfg.latency_min   = 2;
  endfunction

  // owned lines stay at sets 16 and up, clear of the held lines at sets 3 to 14. With a
  // set index wrapped by the reduced build, an owned line can be the round's held line, and
  // its access before BEGIN then waits for a fill that is released only after BEGIN.
  function paddr_t owned_line(int round, int i);
    return line_address(16 + (7 * i) % (Sets - 16), 4000 + round);
  endfunction

  // a SnpRetry of core 0 for a line of thread 0's committed transaction while its
  // store buffer still drains
  task monitor();
    virtual ewh_core_if core_vif = env.cores[0].vif;
    virtual ewh_fabric_if fabric_vif = env.home.vif[0];
    while (monitoring) begin
      @(env.cycle_done);
      if (draining && core_vif.store_buffer_empty[0]) begin
        draining = 0;
        drains.push_back(int'(env.cycle - commit_cycle));
      end
      if (fabric_vif.snp_valid && fabric_vif.snp_ready)
        snooped[int'(fabric_vif.snp.id)] = fabric_vif.snp.line;
      if (fabric_vif.rsp_out_valid && fabric_vif.rsp_out_ready &&
          fabric_vif.rsp_out.op == RspSnpRetry && draining &&
          snooped.exists(int'(fabric_vif.rsp_out.id)) &&
          round_lines.exists(snooped[int'(fabric_vif.rsp_out.id)])) begin
        retries_in_drain++;
        retried_commits.push_back(commit_cycle);
      end
      if (core_vif.tx_cmd_valid && core_vif.tx_cmd_ready[0] && core_vif.tx_cmd.thread == 0 &&
          core_vif.tx_cmd.op == TxCommit) begin
        commit_cycle = env.cycle;
        draining = 1;
      end
    end
  endtask

  virtual task body();
    ewh_script writer = script(0);
    ewh_script reader = script(2);
    int rounds = 12;
    for (int round = 0; round < rounds; round++) begin
      paddr_t head = line_address(3 + round, 4000 + round);
      env.home.hold_fills(line_of(head));

      // fifteen owned lines, dirty before BEGIN in every other round, then a store
      // to a missing line ahead of fifteen partial stores to them, so that all
      // sixteen wait for its fill
      for (int i = 0; i < 15; i++) begin
        if (round % 2) writer.load(owned_line(round, i));
        else writer.store_random(owned_line(round, i));
      end
      writer.fence();
      writer.tx_begin();
      writer.store_random(head, 16'h00F0);
      for (int i = 0; i < 15; i++)
      writer.store_random(owned_line(round, i) + 16 * (i % 4), 16'h0FF0);
      writer.signal(10 * round + 1);
      writer.tx_commit();
      writer.fence();
      writer.wait_for(10 * round + 3);

      reader.wait_for(10 * round + 2);
      for (int i = 14; i >= 10; i--)
      reader.load(owned_line(round, i) + 16 * (i % 4) + 4, SizeWord);
      reader.fence();
      reader.signal(10 * round + 3);
    end
    submit(writer);
    submit(reader);
    monitoring = 1;
    fork
      monitor();
    join_none

    for (int round = 0; round < rounds; round++) begin
      paddr_t head = line_address(3 + round, 4000 + round);
      longint released;
      round_lines.delete();
      for (int i = 0; i < 15; i++) round_lines[line_of(owned_line(round, i))] = 1;
      wait_flag(10 * round + 1);
      env.wait_cycles(8);
      if (env.cores[0].vif.store_req_ready[0] === 1'b0) full_rounds++;
      released = env.cycle;
      env.home.release_fills(line_of(head), env.cycle);
      while (commit_cycle <= released && !env.stopped) env.wait_cycles(1);
      env.wait_cycles(round % 3);
      env.flags[10*round+2] = 1;
      wait_flag(10 * round + 3);
    end
    run_programs(100000);
    finish();
    monitoring = 0;

    // count only retries behind a COMMIT that did commit
    retries_in_drain = 0;
    foreach (retried_commits[i])
    foreach (env.model.committed[j])
    if (env.model.committed[j].agent == 0 && env.model.committed[j].commit_accepted == retried_commits[i])
      retries_in_drain++;
    figure("commit latency with 16 partial stores", real'(env.cores[0].commit_latency_max), 4.0, 0,
           " cycles");
    env.note($sformatf(
             "rounds with a full store buffer %0d of %0d, snoop retries during committed drains %0d",
             full_rounds,
             rounds,
             retries_in_drain
             ));
    begin
      string text = "";
      foreach (drains[i]) text = {text, $sformatf(" %0d", drains[i])};
      env.note({"cycles from COMMIT acceptance to an empty store buffer:", text});
    end
    if (full_rounds == 0) env.error("test", "the store buffer of thread 0 was never full");
    if (retries_in_drain == 0) env.error("test", "no snoop met a committed drain");
  endtask
endclass

// the timestamp is kept across conflict aborts only
class test_dr12_timestamps extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    ewh_script core0 = script(0);
    ewh_script rival = script(2);
    for (int i = 0; i < 6; i++) begin
      core0.tx_begin();
      for (int way = 0; way < 10; way++) core0.store_random(line_address(30 + i, 1400 + way));
      core0.tx_commit(1, 0);
      core0.delay(20);
      core0.tx_begin();
      core0.load(line_address(80 + i, 1450));
      core0.delay(200);
      core0.tx_commit();
      rival.delay(250);
      rival.store_random(line_address(80 + i, 1450));
      rival.delay(200);
    end
    submit(core0);
    submit(rival);
    env.home.log_ages = 1;
    run_programs(200000);
    finish();
    check_ages();
  endtask

  // every transactional request names the age of its transaction, fresh after a
  // capacity abort or a commit and the first attempt's after a conflict abort
  function void check_ages();
    ewh_thread_state st = env.cores[0].threads[0];
    int capacity = 0;
    if (env.cores[0].abort_causes.exists(CauseCapacity))
      capacity = env.cores[0].abort_causes[CauseCapacity];
    if (capacity == 0) env.error("test", "no capacity abort happened");
    foreach (env.home.age_log[i]) begin
      ewh_age_entry entry = env.home.age_log[i];
      if (entry.core != 0 || entry.thread != 0) continue;
      if (entry.timestamp != entry.expected)
        env.error("core 0 fabric request", $sformatf(
                  "request of line %h in cycle %0d has timestamp %h, the transaction's age is %h",
                  entry.line,
                  entry.cycle,
                  entry.timestamp,
                  entry.expected
                  ));
    end
  endfunction
endclass

// one thread alone reaches all 16 misses in flight
class test_dr13_sixteen_misses extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.fill_delay = 150;
  endfunction

  virtual task body();
    ewh_script core0 = script(0);
    for (int i = 0; i < 24; i++) core0.load(line_address(i, 1500) + 8);
    submit(core0);
    run_programs(50000);
    finish();
    figure("misses in flight of a thread running alone", real'(env.home.in_flight_max[0]), 16.0, 1);
  endtask
endclass

// an outer BEGIN right behind stores that miss waits for the empty buffer
class test_sr_begin_waits_stores extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.latency_min = 10;
    cfg.latency_max = 40;
  endfunction

  virtual task body();
    for (int t = 0; t < 2; t++) begin
      ewh_script thread = script(t);
      for (int i = 0; i < 20; i++) begin
        thread.store_random(line_address(i, 1600 + t), 16'h00FF);
        thread.store_random(line_address(i + 20, 1600 + t));
        thread.tx_begin();
        thread.load(line_address(i, 1600 + t));
        thread.store_random(line_address(i, 1600 + t) + 16);
        thread.tx_commit();
      end
      submit(thread);
    end
    run_programs(100000);
    finish();
  endtask
endclass

// a miss of a line waits for the write-back of that line
class test_sr_miss_waits_writeback extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.wb_ack_delay = 80;
  endfunction

  virtual task body();
    ewh_script core0 = script(0);
    for (int i = 0; i < 6; i++) begin
      int set = 3 + 17 * i;
      for (int round = 0; round < 3; round++) begin
        for (int way = 0; way < 10; way++)
        core0.store_random(line_address(set, 1700 + way), 16'h8001);
        for (int way = 0; way < 10; way++) core0.load(line_address(set, 1700 + way));
      end
    end
    core0.fence();
    submit(core0);
    run_programs(200000);
    finish();
  endtask
endclass

// two cores whose commits sit behind older stores to each other's lines
class test_sr_commits_behind_stores extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int c = 0; c < 2; c++) begin
      ewh_script core = script(2 * c);
      for (int i = 0; i < 30; i++) begin
        paddr_t mine = line_address(120 + i % 4, 1800 + c);
        paddr_t theirs = line_address(120 + i % 4, 1801 - c);
        core.store_random(theirs, 16'h0001 << (2 * c));
        core.store_random(mine + 16, 16'h0001 << c);
        core.fence();
        core.tx_begin();
        core.store_random(mine, 16'h0F00);
        core.load(theirs + 8);
        core.tx_commit();
      end
      submit(core);
    end
    run_programs(200000);
    finish();
  endtask
endclass

// fills into a set whose ways hold S lines with upgrades in flight
class test_sr_fills_with_upgrades extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.latency_min = 5;
    cfg.latency_max = 25;
  endfunction

  virtual task body();
    ewh_script upgrader = script(0);
    ewh_script filler = script(1);
    ewh_script sharer = script(2);
    for (int round = 0; round < 8; round++) begin
      int set = 50 + round;
      for (int way = 0; way < 8; way++) begin
        sharer.load(line_address(set, 1900 + way));
        upgrader.load(line_address(set, 1900 + way));
      end
      upgrader.fence();
      for (int way = 0; way < 8; way++)
      upgrader.store_random(line_address(set, 1900 + way), 16'h00F0);
      filler.delay(40);
      for (int way = 0; way < 6; way++) filler.load(line_address(set, 1950 + way));
      filler.tx_begin();
      filler.load(line_address(set, 1960));
      filler.tx_commit();
      sharer.delay(30);
    end
    submit(upgrader);
    submit(filler);
    submit(sharer);
    run_programs(200000);
    finish();
  endtask
endclass

// a load stream of one thread on both ports cannot starve the other thread
class test_sr_load_stream_fairness extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.load_idle_percent = 0;
    cfg.store_idle_percent = 0;
    cfg.loads_in_flight = 32;
  endfunction

  virtual task body();
    ewh_script streamer = script(0);
    ewh_script worker = script(1);
    longint start;
    for (int i = 0; i < 4; i++) streamer.load(line_address(i * 4, 2000));
    streamer.fence();
    for (int i = 0; i < 12000; i++) streamer.load(line_address((i % 4) * 4, 2000) + 8 * (i % 8));
    for (int i = 0; i < 40; i++) begin
      worker.store_random(line_address(i % 4 * 4 + 1, 2001), 16'h0FF0);
      worker.load(line_address(i, 2002));
      worker.store_random(line_address(i % 4 * 4, 2000) + 32, 16'h0003);
    end
    worker.fence();
    submit(streamer);
    submit(worker);
    start = env.cycle;
    while (!env.cores[0].threads[1].finished() && !env.stopped && env.cycle - start < 20000)
      env.wait_cycles(1);
    if (!env.cores[0].threads[1].finished())
      env.error("test", "the other thread did not finish within 20000 cycles of a load stream");
    else
      env.note($sformatf(
               "other thread finished after %0d cycles while the stream ran", env.cycle - start));
    env.cores[0].threads[0].programs.delete();
    env.cores[0].threads[0].pc = env.cores[0].threads[0].ops.size();
    run_programs(50000);
    finish();
  endtask
endclass

// transactions and ages across the wrap of the time base
class test_sr_age_wrap extends ewh_test;
  bit older_wins;

  function new(ewh_env env, bit older_wins);
    super.new(env);
    this.older_wins = older_wins;
  endfunction

  virtual function void configure();
    cfg.make_pools(8, 32, 16);
  endfunction

  virtual task body();
    ewh_traffic traffic = new();
    env.set_time(48'hFFFF_FFFF_FC00);
    if (older_wins) set_modes(1, 0, 0);
    traffic.tx_percent = 70;
    traffic.hot_percent = 50;
    traffic.explicit_abort_percent = 0;
    traffic.interrupt_percent = 0;
    random_traffic(traffic, 6, '1);
    run_programs(300000);
    finish();
    if (env.current_time > 48'hFFFF_FFFF_FC00) env.error("test", "the time base did not wrap");
  endtask
endclass

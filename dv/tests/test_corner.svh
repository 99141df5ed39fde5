function automatic paddr_t line_address(int set, int tag);
  line_addr_t line = {tag_t'(tag), set_t'(set)};
  return line_base(line);
endfunction

// a snoop that meets a fill still pending in the MSHR for a transactional read
class test_corner_snoop_pending_fill extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.make_pools(4, 8, 8);
    cfg.broadcast_snoops = 1;
    cfg.latency_min = 4;
    cfg.latency_max = 24;
  endfunction

  virtual task body();
    ewh_script reader = script(0);
    ewh_script writer = script(2);
    ewh_script other = script(4);
    for (int i = 0; i < 60; i++) begin
      paddr_t line = line_address(10 + i % 4, 300);
      writer.wait_for(i);
      writer.delay($urandom_range(3));
      writer.store_random(line + 16 * $urandom_range(3), 16'($urandom()) | 16'h1);
      writer.fence();
      writer.signal(1000 + i);
      reader.tx_begin();
      reader.signal(i);
      reader.load(line);
      reader.load(line + 40);
      reader.delay($urandom_range(12));
      reader.tx_commit();
      reader.wait_for(1000 + i);
      other.delay($urandom_range(30));
      other.load(line + 8);
    end
    submit(reader);
    submit(writer);
    submit(other);
    run_programs(100000);
    finish();
    env.note($sformatf(
             "snoops that met a pending read: %0d, transactional %0d",
             env.home.snoops_on_pending,
             env.home.snoops_on_pending_tx
             ));
    if (env.home.snoops_on_pending_tx == 0)
      env.error("test", "no snoop met a pending transactional read");
  endtask
endclass

// transactional stores to lines that were dirty before BEGIN, committed or aborted
class test_corner_dirty_before_begin extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    ewh_script writer = script(0);
    ewh_script reader = script(2);
    for (int i = 0; i < 24; i++) begin
      paddr_t line = line_address(20 + i, 400);
      writer.store_random(line);
      writer.store_random(line + 32, 16'h00FF);
      writer.fence();
      writer.tx_begin();
      writer.store_random(line + 16 * (i % 4), 16'h0F0F);
      writer.load(line);
      writer.delay($urandom_range(20));
      if (i % 2) writer.tx_abort(8'(i));
      else writer.tx_commit();
      writer.fence();
      reader.delay($urandom_range(40));
      reader.load(line);
      reader.load(line + 16 * (i % 4));
      reader.load(line + 32);
    end
    submit(writer);
    submit(reader);
    run_programs(100000);
    finish();
    env.note($sformatf("WriteClean requests %0d", env.home.write_cleans));
    if (env.home.write_cleans == 0) env.error("test", "no WriteClean was sent");
  endtask
endclass

// an abort while a fill and a write-back of the same thread are in flight
class test_corner_abort_fill_writeback extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.latency_min  = 6;
    cfg.latency_max  = 30;
    cfg.wb_ack_delay = 40;
  endfunction

  virtual task body();
    ewh_script core0 = script(0);
    ewh_script check = script(2);
    for (int i = 0; i < 10; i++) begin
      int set = 40 + i;
      for (int way = 0; way < 8; way++) core0.store_random(line_address(set, 500 + way), 16'hFF00);
      core0.fence();
      core0.tx_begin();
      core0.load(line_address(set, 520));
      core0.delay(40 + $urandom_range(20));
      core0.load(line_address(set, 521));
      core0.store_random(line_address(set + 64, 522));
      core0.delay($urandom_range(4));
      if (i % 3 == 2) begin
        core0.interrupt(3);
        core0.delay(20);
        core0.tx_commit(1, 0);
      end else core0.tx_abort(8'hA0 + 8'(i));
      core0.fence();
      for (int way = 0; way < 8; way++) check.load(line_address(set, 500 + way) + 8);
      check.delay(100);
    end
    submit(core0);
    submit(check);
    run_programs(100000);
    finish();
  endtask
endclass

// the two threads of one core against each other
class test_corner_same_core_conflict extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.make_pools(6, 16, 16);
  endfunction

  virtual task body();
    ewh_traffic traffic = new();
    traffic.tx_percent = 80;
    traffic.hot_percent = 60;
    traffic.shared_percent = 20;
    traffic.explicit_abort_percent = 0;
    traffic.interrupt_percent = 0;
    traffic.nest_percent = 20;
    random_traffic(traffic, 12, 8'b0000_0011);
    run_programs(200000);
    finish();
    if (env.cores[0].abort_causes.exists(CauseConflict)) begin
      env.note($sformatf(
               "conflict aborts between the threads of core 0: %0d",
               env.cores[0].abort_causes[CauseConflict]
               ));
    end else env.error("test", "the two threads of core 0 never conflicted");
  endtask
endclass

// read sets spilled to the signatures while other cores write unrelated lines
class test_corner_signature extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.make_pools(4, 64, 64);
    cfg.broadcast_snoops = 1;
  endfunction

  virtual task body();
    ewh_script  reader = script(0);
    ewh_traffic traffic = new();
    set_modes(0, 0, 1);
    for (int i = 0; i < 12; i++) begin
      reader.tx_begin();
      for (int way = 0; way < 14; way++)
      reader.load(line_address(70 + i % 3, 600 + way) + 8 * (way % 8));
      for (int j = 0; j < 16; j++) reader.load(line_address(j * 7 % 128, 700 + i));
      reader.delay(100);
      reader.tx_commit();
    end
    submit(reader);
    traffic.store_percent = 70;
    traffic.hot_percent = 0;
    traffic.shared_percent = 50;
    random_traffic(traffic, 6, 8'b0101_0100);
    run_programs(200000);
    finish();
    env.note($sformatf(
             "conflict aborts of the reader on lines outside its read set: %0d",
             env.cores[0].outside_conflicts
             ));
  endtask
endclass

// sixteen transactional stores to lines dirty before BEGIN, each taking a WriteClean,
// and the wait from the last store to the COMMIT
class test_write_clean_commit extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  // 128 distinct lines, one set each in the full build. Where the index passes Sets, the
  // tag steps on by the round count instead, to keep the lines apart in the reduced build.
  function paddr_t written_line(int round, int i);
    int index = i * 8 + round;
    return line_address(index % Sets, 3900 + round + 8 * (index / Sets));
  endfunction

  virtual task body();
    ewh_script writer = script(0);
    ewh_script reader = script(2);
    int rounds = 8;
    int latency_max = 0;
    int latency_sum = 0;
    int counted = 0;

    for (int round = 0; round < rounds; round++) begin
      for (int i = 0; i < 16; i++) writer.store_random(written_line(round, i));
      writer.fence();
      writer.tx_begin();
      for (int i = 0; i < 16; i++)
      writer.store_random(written_line(round, i) + 16 * (i % 4), 16'h0FF0);
      writer.tx_commit();
      writer.fence();
      writer.signal(round);
      reader.wait_for(round);
      for (int i = 0; i < 16; i++)
      reader.load(written_line(round, i) + 16 * (i % 4) + 4, SizeWord);
    end
    submit(writer);
    submit(reader);
    run_programs(100000);
    finish();

    foreach (env.model.committed[i]) begin
      ewh_tx_record tx = env.model.committed[i];
      longint last = -1;
      if (tx.agent != 0) continue;
      foreach (tx.writes[w]) if (tx.writes[w].order > last) last = tx.writes[w].order;
      if (int'(tx.commit_accepted - last) > latency_max) latency_max = int'(tx.commit_accepted - last);
      latency_sum += int'(tx.commit_accepted - last);
      counted++;
    end
    if (counted != rounds)
      env.error("test", $sformatf("%0d of %0d transactions committed", counted, rounds));
    if (env.home.write_cleans != 16 * rounds)
      env.error("test", $sformatf(
                "%0d WriteClean requests, expected one for each of the %0d dirty lines written",
                env.home.write_cleans,
                16 * rounds
                ));
    if (counted > 0) begin
      measured("cycles from the last of 16 stores to COMMIT acceptance, mean",
               real'(latency_sum) / real'(counted), " cycles");
      measured("cycles from the last of 16 stores to COMMIT acceptance, max", real'(latency_max),
               " cycles");
    end
  endtask
endclass

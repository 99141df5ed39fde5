// every abort cause and conflict outcome with the run-time modes away from their reset values
class test_modes_random extends ewh_test;
  bit older_wins;
  bit way_masks;
  bit spill;
  int budget = 16;

  // causes the stimulus must raise, so that a knob that stops working is noticed
  abort_cause_e required_causes[$] = '{CauseConflict, CauseCapacity, CauseExplicit,
                                       CauseInterrupt, CauseNesting, CauseDisallowed};

  function new(ewh_env env, bit older_wins, bit way_masks, bit spill);
    super.new(env);
    this.older_wins = older_wins;
    this.way_masks = way_masks;
    this.spill = spill;
  endfunction

  virtual function void configure();
    int value;
    cfg.make_pools(10, 48, 32);
    cfg.latency_max = 10;
    if ($value$plusargs("older_wins=%d", value)) older_wins = value != 0;
    void'($value$plusargs("budget=%d", budget));
  endfunction

  virtual task body();
    ewh_traffic traffic = new();
    logic [7:0] masks[Cores][2] = '{'{8'h0F, 8'hF0}, '{8'h3F, 8'hFC}, '{8'hFF, 8'h0F},
                                    '{8'h33, 8'hCC}};

    set_modes(older_wins, way_masks, spill);
    for (int c = 0; c < Cores; c++) begin
      apb_write(c, 12'h00C, 32'(budget));
      if (way_masks) set_way_masks(c, masks[c][0], masks[c][1]);
    end

    traffic.tx_percent = 60;
    traffic.hot_percent = 30;
    traffic.shared_percent = 25;
    traffic.nest_percent = 20;
    traffic.explicit_abort_percent = 8;
    traffic.interrupt_percent = 6;
    traffic.overflow_percent = 8;
    traffic.overflow_writes_percent = 60;
    traffic.nesting_overflow_percent = 4;
    traffic.tx_device_percent = 4;
    traffic.device_percent = 3;
    traffic.blocks_min = 6;
    traffic.blocks_max = 10;
    random_traffic(traffic, 16, '1);
    run_programs(300000);
    finish();

    foreach (required_causes[i]) begin
      int count = 0;
      for (int c = 0; c < Cores; c++)
      if (env.cores[c].abort_causes.exists(required_causes[i]))
        count += env.cores[c].abort_causes[required_causes[i]];
      if (count == 0)
        env.error("test", $sformatf("no abort with cause %s", required_causes[i].name()));
    end
  endtask
endclass

// in spill mode a read-set line is evicted, then a snoop of another core and a store of
// the other thread meet it in the signature, once with each thread as the holder
class test_signature_hits extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.broadcast_snoops = 1;
    cfg.max_retries = 8;
  endfunction

  // the first line is read first and never again, so the fills behind it evict it
  function void read_set(ewh_script holder, int set, int tag);
    for (int way = 0; way < 16; way++) holder.load(line_address(set, tag + way) + 8 * (way % 8));
  endfunction

  virtual task body();
    ewh_script threads[2];
    ewh_script remote = script(2);
    paddr_t snooped[2];
    paddr_t stored[2];

    set_modes(0, 0, 1);
    threads[0] = script(0);
    threads[1] = script(1);

    for (int holder = 0; holder < 2; holder++) begin
      ewh_script own = threads[holder];
      ewh_script sibling = threads[1-holder];
      int flag = 10 * holder;
      snooped[holder] = line_address(20 + holder, 5000);
      stored[holder] = line_address(40 + holder, 5100);

      // another core stores to a spilled line
      own.tx_begin();
      read_set(own, 20 + holder, 5000);
      own.delay(150);
      own.signal(flag + 1);
      own.delay(400);
      own.tx_commit();
      remote.wait_for(flag + 1);
      remote.delay(20);
      remote.store_random(snooped[holder] + 16, 16'h0FF0);
      remote.fence();
      remote.signal(flag + 2);

      // the other thread stores to a spilled line
      own.wait_for(flag + 2);
      own.tx_begin();
      read_set(own, 40 + holder, 5100);
      own.delay(150);
      own.signal(flag + 3);
      own.delay(400);
      own.tx_commit();
      own.fence();
      own.signal(flag + 5);
      sibling.wait_for(flag + 3);
      sibling.delay(20);
      sibling.store_random(stored[holder] + 32, 16'hF00F);
      sibling.fence();
      sibling.wait_for(flag + 5);
    end

    submit(threads[0]);
    submit(threads[1]);
    submit(remote);
    run_programs(100000);
    finish();

    // a spilled line meets the same conflicts as a line with its R bit
    for (int holder = 0; holder < 2; holder++) begin
      if (!conflict_seen(holder, line_of(snooped[holder])))
        env.error("test", $sformatf(
                  "thread %0d was not aborted by the snoop of spilled line %h", holder,
                  line_of(snooped[holder])));
      if (!conflict_seen(holder, line_of(stored[holder])))
        env.error("test", $sformatf(
                  "thread %0d was not aborted by the other thread's store to spilled line %h",
                  holder, line_of(stored[holder])));
    end
  endtask

  function bit conflict_seen(int thread, line_addr_t line);
    foreach (env.cores[0].abort_log[i]) begin
      ewh_abort_note abort_note = env.cores[0].abort_log[i];
      if (abort_note.thread == thread && abort_note.cause == CauseConflict &&
          abort_note.line == line)
        return 1;
    end
    return 0;
  endfunction
endclass

// dirty evictions and WriteClean copies of one core while the home node holds back WbAck
class test_writeback_full extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.wb_ack_delay = 200;
    cfg.latency_max = 6;
  endfunction

  virtual task body();
    ewh_script writer = script(0);
    ewh_script evictor = script(1);
    ewh_script reader = script(2);
    int sets = 16;
    int rounds = 3;

    // dirty every way of the eviction sets and one line in each copy set
    for (int set = 0; set < sets; set++)
    for (int way = 0; way < 8; way++)
    writer.store_random(line_address(set, 5200 + way), 16'h0001 << way);
    for (int set = 0; set < sets; set++)
    writer.store_random(line_address(64 + set, 5300), 16'h00FF);
    writer.fence();
    writer.signal(1);

    for (int round = 0; round < rounds; round++) begin
      // each miss of thread 1 evicts a dirty line
      evictor.wait_for(10 * round + 1);
      for (int way = 0; way < 8; way++)
      for (int set = 0; set < sets; set++)
      evictor.store_random(line_address(set, 5210 + 10 * round + way), 16'h0100 << (way % 8));
      for (int way = 0; way < 8; way++)
      for (int set = 0; set < sets; set++)
      evictor.load(line_address(set, 5250 + 10 * round + way) + 8);
      evictor.fence();
      evictor.signal(10 * round + 2);

      // transactional stores to lines dirty before BEGIN each take a WriteClean copy
      writer.delay(10);
      writer.tx_begin();
      for (int set = 0; set < sets; set++)
      writer.store_random(line_address(64 + set, 5300) + 16 * (round % 4), 16'hF0F0);
      writer.tx_commit();
      writer.fence();
      for (int set = 0; set < sets; set++)
      writer.store_random(line_address(64 + set, 5300) + 48, 16'h0F00);
      writer.fence();
      writer.wait_for(10 * round + 2);
      writer.signal(10 * round + 11);
    end

    // another core reads back lines that left through the write-back buffer
    reader.wait_for(10 * (rounds - 1) + 11);
    for (int set = 0; set < sets; set++) begin
      reader.load(line_address(set, 5200 + set % 8));
      reader.load(line_address(64 + set, 5300) + 16);
    end

    submit(writer);
    submit(evictor);
    submit(reader);
    run_programs(200000);
    finish();
  endtask
endclass

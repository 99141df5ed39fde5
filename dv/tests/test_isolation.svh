// thread 0 of core 0 runs transactions with a 24 KiB write set that it also
// reads, while thread 1 streams plain loads and stores through 1 MiB
class test_isolation extends ewh_test;
  bit masked;
  int transactions = 20;
  int stream_lines = 16384;

  function new(ewh_env env, bit masked);
    super.new(env);
    this.masked = masked;
  endfunction

  virtual function void configure();
    cfg.latency_max = 6;
    cfg.hang_cycles = 40000;
    void'($value$plusargs("transactions=%d", transactions));
    void'($value$plusargs("stream_lines=%d", stream_lines));
  endfunction

  // three lines in every set, all inside thread 0's four ways
  function paddr_t tx_line(int round, int index);
    return line_address(index % 128, 3000 + 4 * round + index / 128);
  endfunction

  virtual task body();
    ewh_script writer = script(0);
    ewh_script streamer = script(1);
    longint first_begin, last_end;
    longint unsigned stream_bytes;
    int capacity_aborts;
    int commits;

    set_modes(0, masked, 0);
    if (masked) set_way_masks(0, 8'h0F, 8'hF0);

    for (int round = 0; round < transactions; round++) begin
      writer.tx_begin();
      for (int i = 0; i < 384; i++) writer.load(tx_line(round, i) + 8 * (i % 8));
      writer.delay(200);
      for (int i = 0; i < 384; i++)
      writer.store_random(tx_line(round, i) + 16 * (i % 4), 16'($urandom()) | 16'h0001);
      writer.tx_commit(1, 0);
    end
    writer.signal(1);

    for (int i = 0; i < stream_lines; i++) begin
      paddr_t line = 40'h00_4000_0000 + 64 * paddr_t'(i);
      streamer.load(line + 8 * (i % 4));
      if (i % 2 == 0) streamer.store_random(line + 32);
    end

    submit(writer);
    submit(streamer);
    wait_flag(1);
    first_begin = env.cores[0].begin_cycles[0].size() > 0 ? env.cores[0].begin_cycles[0][0] : 0;
    last_end = env.cycle;
    stream_bytes = env.cores[0].thread_bytes[1];
    run_programs(2000000);
    finish();

    capacity_aborts = int'(env.cores[0].thread_aborts[0][CauseCapacity]);
    commits = int'(env.cores[0].thread_commits[0]);
    env.note($sformatf(
             "%s: thread 0 %0d commits and %0d capacity aborts of %0d transactions in cycles %0d to %0d",
             masked ? "way masks" : "shared ways",
             commits,
             capacity_aborts,
             transactions,
             first_begin,
             last_end
             ));
    env.note($sformatf(
             "thread 1 streamed %0d lines (%0d KiB of address space) with %0d stores",
             stream_lines,
             stream_lines / 16,
             stream_lines / 2
             ));
    measured("bytes thread 1 loaded and stored while thread 0 ran its transactions",
             real'(stream_bytes));
    measured("bytes thread 1 loaded and stored in all", real'(env.cores[0].thread_bytes[1]));
    if (masked) begin
      figure("thread 0 capacity aborts with way masks", real'(capacity_aborts), 0.0, 0);
      if (commits != transactions)
        env.error("test", $sformatf("%0d of %0d transactions committed", commits, transactions));
    end else measured("thread 0 capacity aborts with shared ways", real'(capacity_aborts));
  endtask
endclass

// a plain fill that finds no evictable way aborts exactly the transactions whose
// write-set lines fill the candidate ways, and is installed afterwards
class test_capacity_plain_fill extends ewh_test;
  bit masked;

  function new(ewh_env env, bit masked);
    super.new(env);
    this.masked = masked;
  endfunction

  virtual function void configure();
    cfg.fabric_random = 0;
    cfg.latency_min = 2;
  endfunction

  virtual task body();
    ewh_script filler = script(0);
    ewh_script bystander = script(1);
    int set = 90;
    int own_ways = masked ? 4 : 8;
    paddr_t fill = line_address(set, 3520);
    paddr_t late_load;
    ewh_abort_note notes[$];

    set_modes(0, masked, 0);
    if (masked) set_way_masks(0, 8'h0F, 8'hF0);
    env.home.hold_fills(line_of(fill));

    // thread 0 fills its candidate ways, thread 1 keeps its lines apart
    for (int way = 0; way < own_ways; way++) filler.load(line_address(set, 3500 + way));
    filler.fence();
    filler.signal(1);
    filler.wait_for(2);
    for (int way = 0; way < 4; way++)
    bystander.load(line_address(masked ? set : set + 1, 3510 + way));
    bystander.fence();
    bystander.signal(2);

    // thread 1 writes its own lines transactionally
    bystander.wait_for(1);
    bystander.tx_begin();
    for (int way = 0; way < 4; way++)
    bystander.store_random(line_address(masked ? set : set + 1, 3510 + way), 16'h00FF);
    bystander.fence();
    bystander.signal(3);
    bystander.wait_for(5);
    bystander.delay(40);
    bystander.tx_commit(1, 0);
    bystander.fence();
    late_load = fill + 16;
    bystander.load(late_load);

    // thread 0 misses outside a transaction, then writes every line of its ways.
    // No fence follows the stores, because the held load would never let it pass.
    filler.wait_for(3);
    filler.load(fill);
    filler.tx_begin();
    for (int way = 0; way < own_ways; way++)
    filler.store_random(line_address(set, 3500 + way) + 16, 16'hFF00);
    filler.delay(40);
    filler.signal(4);
    filler.wait_for(5);
    filler.delay(40);
    filler.tx_commit(1, 0);

    submit(filler);
    submit(bystander);
    wait_flag(4);
    env.wait_cycles(20);
    if (env.home.parked_count(line_of(fill)) != 2 || env.cores[0].threads[0].state != ThreadActive ||
        env.cores[0].threads[1].state != ThreadActive)
      env.error("test", $sformatf(
                "case not reached: %0d fill beats held, thread states %s and %s",
                env.home.parked_count(line_of(fill)),
                env.cores[0].threads[0].state.name(),
                env.cores[0].threads[1].state.name()
                ));
    env.home.release_fills(line_of(fill), env.cycle);
    env.note($sformatf("fill of line %h released", line_of(fill)));
    env.wait_cycles(20);
    env.flags[5] = 1;
    run_programs(50000);
    finish();

    notes = env.cores[0].abort_log;
    if (notes.size() != 1 || notes[0].thread != 0 || notes[0].cause != CauseCapacity ||
        notes[0].line != line_of(fill)) begin
      env.error("test", $sformatf(
                "%0d aborts, expected exactly one of thread 0 with cause capacity and line %h",
                notes.size(),
                line_of(
                    fill
                )
                ));
      foreach (notes[i])
      env.note($sformatf(
               "abort of thread %0d cause %s line %h in cycle %0d",
               notes[i].thread,
               notes[i].cause.name(),
               notes[i].line,
               notes[i].cycle
               ));
    end
    if (env.cores[0].thread_commits[1] != 1)
      env.error("test", $sformatf(
                "thread 1, with no write-set line among the candidate ways, committed %0d times",
                env.cores[0].thread_commits[1]
                ));
    if (bystander.ops[$].latency != HitLatency)
      env.error("test", $sformatf(
                "load of the filled line after the abort answered after %0d cycles, expected a hit",
                bystander.ops[$].latency
                ));
  endtask
endclass

// a way in both masks is a fill candidate for both threads, and write-set lines
// are never evicted by either thread's fills
class test_masks_overlap extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.latency_max = 8;
  endfunction

  task write_set_survives(ewh_script holder, ewh_script streamer, int set, int flag);
    for (int i = 0; i < 3; i++) holder.store_random(line_address(set, 3620 + i), 16'h00FF);
    holder.fence();
    holder.signal(flag);
    holder.wait_for(flag + 1);
    for (int i = 0; i < 3; i++) holder.load(line_address(set, 3620 + i) + 8);
    holder.tx_commit(1, 0);
    holder.fence();
    streamer.wait_for(flag);
    for (int i = 0; i < 24; i++) streamer.load(line_address(set, 3640 + i));
    streamer.fence();
    streamer.signal(flag + 1);
  endtask

  virtual task body();
    ewh_script first = script(0);
    ewh_script second = script(1);
    ewh_abort_note notes[$];
    int reloads[$];

    set_modes(0, 1, 0);
    set_way_masks(0, 8'h0F, 8'h3C);

    // four write-set lines fit each thread, using both shared ways
    first.tx_begin();
    for (int i = 0; i < 4; i++) first.store_random(line_address(100, 3600 + i));
    first.tx_commit(1, 0);
    first.fence();
    first.signal(1);
    second.wait_for(1);
    second.tx_begin();
    for (int i = 0; i < 4; i++) second.store_random(line_address(101, 3600 + i));
    second.tx_commit(1, 0);
    second.fence();
    second.signal(2);

    // a fifth does not
    first.wait_for(2);
    first.tx_begin();
    for (int i = 0; i < 5; i++) first.store_random(line_address(102, 3600 + i));
    first.delay(100);
    first.tx_commit(1, 0);
    first.fence();
    first.signal(3);

    // plain fills of one thread pass over the other thread's write set
    first.wait_for(3);
    second.wait_for(3);
    first.tx_begin();
    write_set_survives(first, second, 103, 10);
    second.wait_for(11);
    second.tx_begin();
    write_set_survives(second, first, 104, 20);

    submit(first);
    submit(second);
    run_programs(100000);
    finish();

    notes = env.cores[0].abort_log;
    if (notes.size() != 1 || notes[0].thread != 0 || notes[0].cause != CauseCapacity ||
        set_of(notes[0].line) != set_t'(102))
      foreach (notes[i])
      env.error("test", $sformatf(
                "abort of thread %0d cause %s line %h, expected only the capacity abort of the fifth line in set 102",
                notes[i].thread,
                notes[i].cause.name(),
                notes[i].line
                ));
    if (notes.size() == 0) env.error("test", "five write-set lines fitted into four ways");
    if (env.cores[0].thread_commits[0] != 2 || env.cores[0].thread_commits[1] != 2)
      env.error("test", $sformatf(
                "commits %0d and %0d, expected 2 of each thread",
                env.cores[0].thread_commits[0],
                env.cores[0].thread_commits[1]
                ));
    foreach (first.ops[i]) if (first.ops[i].kind == OpLoad && set_of(line_of(first.ops[i].addr)) == 103)
      reloads.push_back(first.ops[i].latency);
    foreach (second.ops[i]) if (second.ops[i].kind == OpLoad && set_of(line_of(second.ops[i].addr)) == 104)
      reloads.push_back(second.ops[i].latency);
    foreach (reloads[i])
    if (reloads[i] != HitLatency)
      env.error("test", $sformatf(
                "write-set line reloaded after the other thread's fills answered after %0d cycles",
                reloads[i]
                ));
  endtask
endclass

// thread 0 reads line L, L leaves the cache and spills into its signature while
// thread 1's transactional ReadUnique of L is in flight, and the fill installs
// L into a new way. Thread 0 is the older under older-wins, so the drain's
// ownership lookups of L are refused instead of aborting thread 0, and only
// the fill's signature check aborts thread 1 at the install. Without it thread
// 1 aborts only when the drain's refusals of its store have used the budget.
class test_signature_fill extends ewh_test;
  localparam int unsigned Budget = 1024;

  ewh_hazard_watch watch;

  function new(ewh_env env);
    super.new(env);
    watch = new(env);
  endfunction

  virtual function void configure();
    cfg.fabric_random = 0;
    cfg.latency_min = 2;
    cfg.max_retries = 100000;
  endfunction

  function paddr_t owned_line(int index);
    return line_address(10 + 7 * index, 3800);
  endfunction

  virtual task body();
    ewh_script reader = script(0);
    ewh_script writer = script(1);
    ewh_script sharer = script(2);
    int set = 110;
    paddr_t target = line_address(set, 3700);
    ewh_abort_note notes[$];
    ewh_fill_decision install = null;
    longint held, released;

    fork
      watch.run();
    join_none
    set_modes(1, 0, 1);
    for (int c = 0; c < Cores; c++) apb_write(c, 12'h00C, Budget);
    cfg.budget = Budget;

    // L is shared by core 1 and core 0, and thread 1 owns 15 other lines
    sharer.load(target);
    sharer.fence();
    sharer.signal(1);
    writer.wait_for(1);
    writer.load(target + 8);
    for (int i = 0; i < 15; i++) writer.load(owned_line(i));
    writer.fence();
    writer.signal(2);

    // the reader begins first, then the upgrade's lookup finds no reader and
    // its fill is held
    reader.wait_for(3);
    reader.tx_begin();
    reader.signal(7);
    writer.wait_for(7);
    writer.tx_begin();
    for (int i = 0; i < 15; i++) writer.store_random(owned_line(i) + 16, 16'h0FF0);
    writer.store_random(target, 16'hFFFF);
    writer.signal(4);
    writer.tx_commit(1, 0);
    writer.signal(6);
    writer.fence();

    // the reader then reads L and pushes it out with sixteen other lines of its set
    reader.wait_for(4);
    reader.delay(30);
    reader.load(target);
    for (int i = 0; i < 16; i++) reader.load(line_address(set, 3710 + i) + 8 * (i % 8));
    reader.fence();
    reader.signal(5);
    reader.wait_for(6);
    reader.tx_commit(1, 0);

    submit(reader);
    submit(writer);
    submit(sharer);
    wait_flag(2);
    env.home.hold_fills(line_of(target));
    held = env.cycle;
    env.flags[3] = 1;
    wait_flag(5);
    env.wait_cycles(20);
    if (env.home.parked_count(line_of(target)) != 2 || env.cores[0].threads[0].state != ThreadActive)
      env.error("test", $sformatf(
                "case not reached: %0d fill beats of L held, reader %s",
                env.home.parked_count(line_of(target)),
                env.cores[0].threads[0].state.name()
                ));
    released = env.cycle;
    env.home.release_fills(line_of(target), env.cycle);
    run_programs(50000);
    finish();
    if (env.stopped) return;

    // the case: thread 1's live transactional ReadUnique fill of L misses the
    // tags and meets thread 0's signature in its C2
    foreach (watch.fills[i])
    if (watch.fills[i].cache == 0 && watch.fills[i].line == line_of(target) &&
        watch.fills[i].granted > released && install == null)
      install = watch.fills[i];
    if (install == null)
      env.error("test", "case not reached: no install of L after the fill was released");
    else begin
      env.note($sformatf(
               "install of L: thread %0d tx %0d grant %s, granted in cycle %0d, tag hit %0d, signature line %h hits %b, aborts %b",
               install.thread, install.tx, install.grant.name(), install.granted, install.hit,
               install.sig_line, install.sig_hit, install.aborts));
      if (install.thread != 1 || !install.tx || install.grant != MesiE || install.hit ||
          install.sig_line != line_of(target) || !install.sig_hit[0])
        env.error("test", "case not reached: the install of L was not a transactional ReadUnique fill of thread 1 into a new way with a signature hit of thread 0");
    end

    // the abort is decided at the install, which comes before the fill's CompAck
    begin
      ewh_port_event request = watch.ports.first_on(WatchRequest, 0, 1, line_of(target), held);
      ewh_port_event ack = null;
      ewh_port_event aborted = watch.ports.first_on(WatchAbort, 0, 1, line_of(target), released);
      if (request != null)
        foreach (watch.comp_acks[i])
        if (watch.comp_acks[i].core == 0 && watch.comp_acks[i].txn == request.txn &&
            watch.comp_acks[i].cycle > released && ack == null)
          ack = watch.comp_acks[i];
      if (ack == null || aborted == null)
        env.error("test", "no CompAck of L's fill or no abort of thread 1 on L after the release");
      else if (aborted.cycle > ack.cycle + CommandLatency)
        env.error("test", $sformatf(
                  "thread 1's abort on L reported in cycle %0d, later than %0d cycles after the fill's CompAck in cycle %0d",
                  aborted.cycle, CommandLatency, ack.cycle));
    end

    notes = env.cores[0].abort_log;
    if (env.cores[0].thread_commits[1] != 0)
      env.error("test", $sformatf(
                "thread 1 committed its write of line %h, which the older thread 0 had read and spilled",
                line_of(target)));
    if (env.cores[0].thread_commits[0] != 1)
      env.error("test", $sformatf("thread 0 committed %0d times, expected once",
                                  env.cores[0].thread_commits[0]));
    if (notes.size() == 0) env.error("test", "thread 1 was not aborted");
    foreach (notes[i])
    if (notes[i].thread != 1 || notes[i].cause != CauseConflict || notes[i].cycle <= released ||
        notes[i].line != line_of(target))
      env.error("test", $sformatf(
                "abort of thread %0d cause %s line %h in cycle %0d, expected only a conflict abort of thread 1 on L after the fill was released in cycle %0d",
                notes[i].thread,
                notes[i].cause.name(),
                notes[i].line,
                notes[i].cycle,
                released
                ));
  endtask
endclass

// Thread 1 holds R on a line in a transaction. Thread 0's fill or drained
// store of the line wins and aborts it, and thread 1 begins again and loads
// the line as early as the core allows, before the winner has performed.
class test_dr34 extends ewh_abort_test;
  localparam int FlagBase = 360000;
  localparam int Rounds = 8;

  bit     by_fill;
  bit     older;
  int     rounds = Rounds;
  int     extras;
  longint go_cycle[int];
  longint done_cycle[int];

  function new(ewh_env env, bit by_fill, bit older);
    super.new(env);
    this.by_fill = by_fill;
    this.older   = older;
    // Three other fills of the winner, released 0 to 7 cycles after its own,
    // hold the fill's retry back in the fill buffers' round-robin. A drained
    // store's retry needs no help, because the shared line sends it to the
    // home node for ownership.
    extras = by_fill ? 3 : 0;
  endfunction

  virtual function void configure();
    super.configure();
    // a holder that keeps meeting the winner gives up after this many aborts
    cfg.max_retries = 30;
  endfunction

  function int flag(int round, int step);
    return FlagBase + 40 * round + step;
  endfunction

  function paddr_t round_line(int round);
    return line_address((29 + 13 * round + 64 * by_fill) % 128, 7000 + 20 * round + 10 * older);
  endfunction

  // lines whose fills reach the control port around the retry
  function paddr_t extra_line(int round, int index);
    return line_address((31 + 13 * round + 3 * index + 64 * by_fill) % 128,
                        7200 + 20 * round + index + 10 * older);
  endfunction

  function int source_id();
    return by_fill ? SourceMshr : SourceDrain;
  endfunction

  function void build(int round, ewh_script winner, ewh_script holder, ewh_script sharer);
    paddr_t line = round_line(round);

    // the holder reads the line plain, shared with another core
    sharer.wait_for(flag(round, 0));
    sharer.load(line);
    sharer.fence();
    sharer.signal(flag(round, 6));
    holder.wait_for(flag(round, 6));
    holder.load(line);
    holder.fence();
    holder.signal(flag(round, 7));

    // winner: plain misses parked at the home, then its transaction or store
    winner.wait_for(flag(round, 10));
    for (int i = 0; i < extras; i++) winner.load(extra_line(round, i));
    if (by_fill || older) begin
      winner.tx_begin();
      if (by_fill) winner.store_random(line + 16, 16'hF00F);
      winner.signal(flag(round, 11));
      if (!by_fill) begin
        winner.wait_for(flag(round, 2));
        winner.store_random(line + 48, 16'hF00F);
      end
      winner.wait_for(flag(round, 12));
      winner.tx_commit(1, 1);
    end else begin
      winner.signal(flag(round, 11));
      winner.wait_for(flag(round, 2));
      winner.store_random(line + 48, 16'hF00F);
    end
    winner.fence();
    winner.signal(flag(round, 4));

    // the holder's transaction: its first access after BEGIN is the line
    holder.wait_for(flag(round, 8));
    holder.tx_begin();
    holder.load(line + 8);
    holder.signal(flag(round, 1));
    holder.wait_for(flag(round, 9));
    holder.tx_commit(1, 1);
    holder.fence();
    holder.signal(flag(round, 3));
  endfunction

  virtual task body();
    ewh_script winner = script(0);
    ewh_script holder = script(1);
    ewh_script sharer = script(4);

    start(older);
    for (int round = 0; round < rounds; round++) build(round, winner, holder, sharer);
    submit(winner);
    submit(holder);
    submit(sharer);

    for (int round = 0; round < rounds && !env.stopped; round++) run_round(round);
    run_programs(100000);
    finish();
    if (env.stopped) return;
    check();
  endtask

  task release_extras(int round);
    for (int i = 0; i < extras; i++) env.home.release_fills(line_of(extra_line(round, i)), env.cycle);
  endtask

  task run_round(int round);
    line_addr_t line = line_of(round_line(round));
    int parked;

    env.flags[flag(round, 0)] = 1;
    wait_flag(flag(round, 7));
    for (int i = 0; i < extras; i++) env.home.hold_fills(line_of(extra_line(round, i)));
    if (by_fill) env.home.hold_fills(line);
    env.flags[flag(round, 10)] = 1;
    wait_flag(flag(round, 11));
    // the winner's misses, and its ReadUnique, wait at the home node
    parked = extras + by_fill;
    for (int i = 0; i < 2000 && !env.stopped; i++) begin
      int seen = by_fill ? env.home.parked_count(line) : 0;
      for (int j = 0; j < extras; j++) seen += env.home.parked_count(line_of(extra_line(round, j)));
      if (seen >= parked) break;
      env.wait_cycles(1);
    end
    env.flags[flag(round, 8)] = 1;
    wait_flag(flag(round, 1));
    env.wait_cycles(4);
    go_cycle[round] = env.cycle;

    if (by_fill) env.home.release_fills(line, env.cycle);
    else env.flags[flag(round, 2)] = 1;
    env.wait_cycles(round);
    release_extras(round);

    // the winner commits once it has performed
    for (int i = 0; i < 3000 && !env.stopped && performed(round) == Never; i++) env.wait_cycles(1);
    env.flags[flag(round, 12)] = 1;
    env.wait_cycles(60);
    env.flags[flag(round, 9)] = 1;
    wait_flag(flag(round, 3));
    wait_flag(flag(round, 4));
    done_cycle[round] = env.cycle;
  endtask

  // the winner's first operation on the line that aborts the holder: decision cycle
  function longint first_decision(int round);
    ewh_source_request request = watch.source_request(0, 1, source_id(), go_cycle[round]);
    while (request != null && request.request.line != line_of(round_line(round)))
      request = watch.source_request(0, 1, source_id(), request.cycle + 1);
    return request == null ? Never : request.cycle - 1;
  endfunction

  // Decision cycles after a cycle of the winner's operations on the line that
  // can perform: fill installs, and the plain store's writes. The line is
  // shared, so an ownership lookup only sends the store to the home node.
  function void attempts(int round, longint after, ref longint found[$]);
    line_addr_t line = line_of(round_line(round));
    found.delete();
    foreach (watch.hazard.fills[i])
    if (watch.hazard.fills[i].cache == 0 && watch.hazard.fills[i].sig_line == line &&
        watch.hazard.fills[i].granted + 2 > after)
      found.push_back(watch.hazard.fills[i].granted + 2);
    if (!by_fill && !older)
      foreach (watch.drain_ops[i])
      if (watch.drain_ops[i].core == 0 && watch.drain_ops[i].on(line) &&
          watch.drain_ops[i].decided > after && !watch.drain_ops[i].lookup_only)
        found.push_back(watch.drain_ops[i].decided);
    found.sort();
  endfunction

  // The cycle in which the winner has performed: its fill installed without
  // aborting, or its plain store written, which empties its store buffer.
  function longint performed(int round);
    line_addr_t line = line_of(round_line(round));
    longint first = first_decision(round);
    if (first == Never) return Never;
    if (by_fill || older) begin
      foreach (watch.hazard.fills[i]) begin
        ewh_fill_decision fill = watch.hazard.fills[i];
        if (fill.cache == 0 && fill.sig_line == line && fill.granted + 2 > first &&
            fill.granted + 3 < env.cycle && fill.aborts == '0)
          return fill.granted + 2;
      end
      return Never;
    end
    return watch.hazard.first_after(watch.empty_rises[0][0], first);
  endfunction

  // conflict aborts of the holder on the line from the drain or the fill path
  function int unit_aborts(int round, longint first, longint last);
    line_addr_t line = line_of(round_line(round));
    int total = 0;
    foreach (watch.requests[i]) begin
      ewh_source_request request = watch.requests[i];
      if (request.core == 0 && request.thread == 1 && request.source inside {SourceDrain, SourceMshr} &&
          request.request.cause == CauseConflict && request.request.line == line &&
          request.cycle >= first && request.cycle <= last)
        total++;
    end
    return total;
  endfunction

  function void check();
    int reached = 0;
    for (int round = 0; round < rounds; round++) begin
      line_addr_t line = line_of(round_line(round));
      longint go = go_cycle[round];
      longint done = done_cycle[round];
      longint first = first_decision(round);
      longint perform = performed(round);
      longint last = perform == Never ? done : perform + 4;
      longint found[$];
      longint retry;
      ewh_command_seen again = null;
      ewh_load_seen touch = null;
      longint touched = Never;
      int from_units;
      int conflicts;
      string where;

      if (first != Never) again = watch.command_of(0, 1, TxBegin, first + 1, done);
      if (again != null) touch = watch.load_of(0, 1, line, again.cycle + 1);
      if (touch != null) touched = touch.accepted + 2;
      attempts(round, first, found);
      retry = found.size() > 0 ? found[0] : Never;
      from_units = first == Never ? 0 : unit_aborts(round, first + 1, last);
      conflicts = watch.aborts_in(0, 1, go, last);
      where = $sformatf(
          "round %0d (line %h): first decision in cycle %0d, holder BEGIN again in cycle %0d, its load C2 in cycle %0d, winner's next attempt decided in cycle %0d, performed by cycle %0d, %0d conflict aborts of the holder from the drain and fill path, %0d reported",
          round,
          line,
          first,
          again == null ? -1 : again.cycle,
          touched,
          retry,
          perform,
          from_units,
          conflicts
      );
      env.note(where);
      if (first == Never) begin
        fail("no abort", {where, ": the winner never aborted the holder"});
        continue;
      end
      // the case: the holder's load is decided before the winner's next attempt
      if (touch == null || touched >= retry) continue;
      reached++;
      if (from_units != 1 || conflicts != 1)
        fail("aborted again", {where, ": expected exactly one conflict abort of the holder"});
      if (perform == Never) fail("not performed", {where, ": the winner never performed"});
      else if (!by_fill && watch.hazard.first_after(watch.empty_rises[0][0], perform) > done)
        fail("not visible", {where, ": the winner's store was never written"});
    end
    env.note($sformatf("rounds with the holder's load ahead of the winner's next attempt: %0d",
                       reached));
    if (reached == 0)
      env.error("test", "case not reached: no holder load came before the winner's next attempt");
    report_failures();
  endfunction
endclass

// Thread 0's plain store waits at the home node for ownership until its store
// buffer sends the entry to a lookup again. The fill's grant arrives while that
// lookup is in flight, so the head write of the same entry enters the drain one
// cycle behind it. Thread 1's transactional store sets W on the installed line
// in between, the lookup aborts thread 1, and the head write is decided in
// thread 1's abort cycle, when the W bit is still on the line. With retouch,
// thread 1 begins again at once and stores to the line again.
class test_dr34_abort_cycle_write extends ewh_abort_test;
  localparam int FlagBase = 370000;

  bit     retouch;
  int     rounds;
  // release of the fill to its ownership grant, measured in every round
  int     grant_latency = 16;
  longint start_cycle[int];
  longint done_cycle[int];

  function new(ewh_env env, bit retouch);
    super.new(env);
    this.retouch = retouch;
    rounds = retouch ? 4 : 12;
  endfunction

  virtual function void configure();
    super.configure();
    // a holder that keeps meeting the winner gives up after this many aborts
    cfg.max_retries = 30;
  endfunction

  function int flag(int round, int step);
    return FlagBase + 20 * round + step;
  endfunction

  function paddr_t round_line(int round);
    return line_address((45 + 11 * round) % 128, 7600 + round);
  endfunction

  // thread 1 starts in each phase of its lookup retries, at three release offsets
  function int round_offset(int round);
    return (round / 4) % 3 == 0 ? 0 : ((round / 4) % 3 == 1 ? -1 : 1);
  endfunction

  function void build(int round, ewh_script winner, ewh_script holder);
    paddr_t line = round_line(round);

    winner.wait_for(flag(round, 0));
    winner.store_random(line);
    winner.fence();
    winner.signal(flag(round, 4));

    holder.wait_for(flag(round, 1));
    if (round % 4 != 0) holder.delay(round % 4);
    holder.tx_begin();
    holder.store_random(line + 32);
    holder.signal(flag(round, 2));
    holder.wait_for(flag(round, 3));
    holder.tx_commit(1, retouch);
    holder.fence();
    holder.signal(flag(round, 5));
  endfunction

  virtual task body();
    ewh_script winner = script(0);
    ewh_script holder = script(1);

    start(0);
    for (int round = 0; round < rounds; round++) build(round, winner, holder);
    submit(winner);
    submit(holder);

    for (int round = 0; round < rounds && !env.stopped; round++) run_round(round);
    run_programs(100000);
    finish();
    if (env.stopped) return;
    check();
  endtask

  // the next ownership miss of thread 0 on the line taken by the MSHR
  task wait_miss(line_addr_t line, longint after, output ewh_miss_seen seen);
    seen = null;
    for (int i = 0; i < 1000 && !env.stopped; i++) begin
      seen = watch.miss_of(0, 0, line, after);
      if (seen != null) return;
      env.wait_cycles(1);
    end
  endtask

  task run_round(int round);
    line_addr_t line = line_of(round_line(round));
    ewh_miss_seen first;
    ewh_miss_seen again;
    ewh_fill_decision fill;
    longint lookup_at;
    longint release_at;
    longint released;

    start_cycle[round] = env.cycle;
    env.home.hold_fills(line);
    env.flags[flag(round, 0)] = 1;
    wait_miss(line, env.cycle, first);
    if (first == null) return;
    env.flags[flag(round, 1)] = 1;

    // the entry looks the line up again after each request wait, and its lookup is granted
    // three cycles ahead of the miss
    wait_miss(line, first.cycle + 1, again);
    if (again == null) return;
    lookup_at = 2 * again.cycle - first.cycle - 3;
    release_at = lookup_at - grant_latency + round_offset(round);
    while (env.cycle < release_at && !env.stopped) env.wait_cycles(1);
    released = env.cycle;
    env.home.release_fills(line, released);

    wait_flag(flag(round, 4));
    fill = watch.fill_of(0, line, released);
    if (fill != null) grant_latency = int'(fill.granted + 3 - released);
    env.flags[flag(round, 3)] = 1;
    wait_flag(flag(round, 5));
    done_cycle[round] = env.cycle;
  endtask

  function int unit_aborts(line_addr_t line, longint first, longint last);
    int total = 0;
    foreach (watch.requests[i]) begin
      ewh_source_request request = watch.requests[i];
      if (request.core == 0 && request.thread == 1 && request.source == SourceDrain &&
          request.request.cause == CauseConflict && request.request.line == line &&
          request.cycle >= first && request.cycle <= last)
        total++;
    end
    return total;
  endfunction

  function void check();
    int reached = 0;
    int aborted = 0;
    for (int round = 0; round < rounds; round++) begin
      line_addr_t line = line_of(round_line(round));
      longint first = start_cycle.exists(round) ? start_cycle[round] : Never;
      longint last = done_cycle.exists(round) ? done_cycle[round] : Never;
      ewh_drain_op lookup = null;
      ewh_drain_op write = null;
      longint pulse = Never;
      int from_drain;
      int conflicts;
      string where;

      if (last == Never) begin
        fail("not finished", $sformatf("round %0d (line %h) never finished", round, line));
        continue;
      end
      // a lookup of the winner that aborts thread 1, and the head write one cycle behind it
      foreach (watch.drain_ops[i]) begin
        ewh_drain_op op = watch.drain_ops[i];
        if (op.core != 0 || op.thread != 0 || !op.lookup_only || !op.on(line) ||
            op.granted < first || op.granted > last ||
            watch.source_request(0, 1, SourceDrain, op.decided + 1, op.decided + 1) == null)
          continue;
        foreach (watch.drain_ops[j]) begin
          ewh_drain_op next = watch.drain_ops[j];
          if (next.core == 0 && next.thread == 0 && !next.lookup_only && next.on(line) &&
              next.granted == op.granted + 1)
            write = next;
        end
        if (write == null) continue;
        lookup = op;
        break;
      end
      if (lookup != null) pulse = watch.abort_pulse(0, 1, lookup.decided);
      from_drain = unit_aborts(line, first, last);
      conflicts = watch.aborts_in(0, 1, first, last);
      where = $sformatf(
          "round %0d (line %h): lookup decided in cycle %0d, head write decided in cycle %0d, thread 1 abort pulse in cycle %0d, %0d drain conflict requests for thread 1, %0d aborts reported",
          round,
          line,
          lookup == null ? -1 : lookup.decided,
          write == null ? -1 : write.decided,
          pulse == Never ? -1 : pulse,
          from_drain,
          conflicts
      );
      env.note(where);
      if (from_drain > 0) aborted++;
      // the case: the head write is decided in thread 1's abort cycle
      if (lookup != null && pulse == write.decided) reached++;
      if (from_drain > 1 || conflicts > 1)
        fail("aborted again", {where, ": the winning store aborted thread 1 more than once"});
    end
    env.note($sformatf(
             "rounds with thread 1 aborted by the store: %0d, with the head write decided in its abort cycle: %0d",
             aborted,
             reached
             ));
    if (retouch && aborted == 0)
      env.error("test", "case not reached: the store never aborted thread 1");
    if (!retouch && reached == 0)
      env.error("test", "case not reached: no head write was decided in the holder's abort cycle");
    report_failures();
  endfunction
endclass

// Thread 1 holds W on a line in a transaction. Thread 0's load of the line
// wins, aborts thread 1 and replays, and thread 1 begins again and loads or
// stores the line as early as the core allows. Thread 0 has filled the MSHR
// entries it may take with parked misses, so its reissued load keeps
// replaying until they are released. Thread 1 holds one parked miss of its
// own, which leaves it the reserved entries and lets its access to the line
// take a miss while the winner cannot.
class test_dr34_load extends ewh_abort_test;
  localparam int FlagBase = 380000;
  localparam int Rounds = 8;
  localparam int Extras = DefaultCfg.MshrEntries - DefaultCfg.MshrReserved;

  bit     older;
  int     rounds = Rounds;
  longint go_cycle[int];
  longint done_cycle[int];

  function new(ewh_env env, bit older);
    super.new(env);
    this.older = older;
  endfunction

  virtual function void configure();
    super.configure();
    // a holder that keeps meeting the winner gives up after this many aborts
    cfg.max_retries = 30;
  endfunction

  function int flag(int round, int step);
    return FlagBase + 40 * round + step;
  endfunction

  // even rounds touch the line again with a load, odd rounds with a store
  function bit store_retouch(int round);
    return round % 2;
  endfunction

  function paddr_t round_line(int round);
    return line_address((37 + 13 * round) % 128, 7800 + 20 * round + 10 * older);
  endfunction

  function paddr_t holder_line(int round);
    return line_address((101 + 13 * round) % 128, 8200 + 20 * round + 10 * older);
  endfunction

  // thread 0's misses that take the entries it may allocate
  function paddr_t extra_line(int round, int index);
    return line_address((40 + 13 * round + 3 * index) % 128, 8400 + 20 * round + index + 10 * older);
  endfunction

  function void build(int round, ewh_script winner, ewh_script holder);
    paddr_t line = round_line(round);

    // the holder owns the line and keeps one plain miss parked
    holder.wait_for(flag(round, 0));
    holder.store_random(line);
    holder.fence();
    holder.load(holder_line(round));
    holder.signal(flag(round, 7));

    // winner: parked misses, then its transaction when older
    winner.wait_for(flag(round, 10));
    for (int i = 0; i < Extras; i++) winner.load(extra_line(round, i));
    if (older) winner.tx_begin();
    winner.signal(flag(round, 11));

    // the holder's transaction: its first access after BEGIN is the line
    holder.wait_for(flag(round, 8));
    holder.tx_begin();
    if (!store_retouch(round)) holder.load(line + 8);
    holder.store_random(line + 32);
    holder.signal(flag(round, 1));
    holder.wait_for(flag(round, 9));
    holder.tx_commit(1, 1);
    holder.fence();
    holder.signal(flag(round, 3));

    // the winning load
    winner.wait_for(flag(round, 2));
    winner.load(line + 16);
    if (older) winner.tx_commit(1, 1);
    winner.fence();
    winner.signal(flag(round, 4));
  endfunction

  virtual task body();
    ewh_script winner = script(0);
    ewh_script holder = script(1);

    start(older);
    for (int round = 0; round < rounds; round++) build(round, winner, holder);
    submit(winner);
    submit(holder);

    for (int round = 0; round < rounds && !env.stopped; round++) run_round(round);
    run_programs(100000);
    finish();
    if (env.stopped) return;
    check();
  endtask

  function int extras_parked(int round);
    int seen = 0;
    for (int i = 0; i < Extras; i++) seen += env.home.parked_count(line_of(extra_line(round, i)));
    return seen;
  endfunction

  // a drain operation of thread 1 on the line from a cycle on
  function ewh_drain_op holder_op(line_addr_t line, longint first);
    foreach (watch.drain_ops[i])
    if (watch.drain_ops[i].core == 0 && watch.drain_ops[i].thread == 1 &&
        watch.drain_ops[i].on(line) && watch.drain_ops[i].granted >= first)
      return watch.drain_ops[i];
    return null;
  endfunction

  task run_round(int round);
    line_addr_t line = line_of(round_line(round));
    longint since;

    env.home.hold_fills(line_of(holder_line(round)));
    for (int i = 0; i < Extras; i++) env.home.hold_fills(line_of(extra_line(round, i)));
    env.flags[flag(round, 0)] = 1;
    wait_flag(flag(round, 7));
    for (int i = 0; i < 2000 && !env.stopped; i++) begin
      if (env.home.parked_count(line_of(holder_line(round))) > 0) break;
      env.wait_cycles(1);
    end

    env.flags[flag(round, 10)] = 1;
    wait_flag(flag(round, 11));
    for (int i = 0; i < 2000 && !env.stopped && extras_parked(round) < Extras; i++)
      env.wait_cycles(1);

    // the holder's store is looked up, which puts the line in its write set
    since = env.cycle;
    env.flags[flag(round, 8)] = 1;
    wait_flag(flag(round, 1));
    for (int i = 0; i < 500 && !env.stopped && holder_op(line, since) == null; i++)
      env.wait_cycles(1);
    env.wait_cycles(8);
    go_cycle[round] = env.cycle;
    env.flags[flag(round, 2)] = 1;

    // the winner's misses wait long enough for the holder to begin again
    env.wait_cycles(40 + 3 * round);
    for (int i = 0; i < Extras; i++) env.home.release_fills(line_of(extra_line(round, i)), env.cycle);
    for (int i = 0; i < 3000 && !env.stopped && performed(round) == Never; i++) env.wait_cycles(1);
    env.home.release_fills(line_of(holder_line(round)), env.cycle);
    env.wait_cycles(60);
    env.flags[flag(round, 9)] = 1;
    wait_flag(flag(round, 3));
    wait_flag(flag(round, 4));
    done_cycle[round] = env.cycle;
  endtask

  // the winner's first load of the line, accepted at the port
  function ewh_load_seen winner_load(int round);
    return watch.load_of(0, 0, line_of(round_line(round)), go_cycle[round]);
  endfunction

  // C2 of the winner's load with the same ID that returned data or had its
  // miss taken, which is the first one not answered with a replay
  function longint performed(int round);
    line_addr_t line = line_of(round_line(round));
    ewh_load_seen first = winner_load(round);
    if (first == null) return Never;
    foreach (watch.loads[i]) begin
      ewh_load_seen load = watch.loads[i];
      if (load.core == 0 && load.thread == 0 && load.id == first.id && line_of(load.addr) == line &&
          load.accepted >= first.accepted && load.answered != Never && load.status == LoadOk)
        return load.accepted + 2;
    end
    return Never;
  endfunction

  // conflict aborts of the holder on the line from a load pipe
  function int load_aborts(line_addr_t line, longint first, longint last);
    int total = 0;
    foreach (watch.requests[i]) begin
      ewh_source_request request = watch.requests[i];
      if (request.core == 0 && request.thread == 1 && request.source == SourceLoad &&
          request.request.cause == CauseConflict && request.request.line == line &&
          request.cycle >= first && request.cycle <= last)
        total++;
    end
    return total;
  endfunction

  function void check();
    int reached = 0;
    for (int round = 0; round < rounds; round++) begin
      line_addr_t line = line_of(round_line(round));
      longint go = go_cycle.exists(round) ? go_cycle[round] : Never;
      longint done = done_cycle.exists(round) ? done_cycle[round] : Never;
      ewh_load_seen first_load;
      ewh_source_request request = null;
      longint decision = Never;
      longint perform;
      longint last;
      ewh_command_seen again = null;
      ewh_load_seen touch_load = null;
      ewh_drain_op touch_op = null;
      longint touched = Never;
      ewh_port_event committed = null;
      ewh_miss_seen ownership = null;
      string kind = "load";
      string step = "load C2";
      int from_loads;
      int conflicts;
      string where;

      if (done == Never) begin
        fail("not finished", $sformatf("round %0d (line %h) never finished", round, line));
        continue;
      end
      first_load = winner_load(round);
      perform = performed(round);
      last = perform == Never ? done : perform + 4;
      foreach (watch.requests[i])
      if (request == null && watch.requests[i].core == 0 && watch.requests[i].thread == 1 &&
          watch.requests[i].source == SourceLoad && watch.requests[i].request.line == line &&
          watch.requests[i].cycle >= go && watch.requests[i].cycle <= done)
        request = watch.requests[i];
      if (request != null) decision = request.cycle - 1;
      if (decision != Never) again = watch.command_of(0, 1, TxBegin, decision + 1, done);
      if (again != null && !store_retouch(round)) begin
        touch_load = watch.load_of(0, 1, line, again.cycle + 1);
        if (touch_load != null) touched = touch_load.accepted + 2;
      end
      if (again != null && store_retouch(round)) begin
        kind = "store";
        step = "lookup";
        touch_op = holder_op(line, again.cycle + 1);
        if (touch_op != null) touched = touch_op.decided;
        ownership = watch.miss_of(0, 1, line, again.cycle + 1);
      end
      if (again != null) committed = watch.commit_of(0, 1, again.cycle, done);
      from_loads = decision == Never ? 0 : load_aborts(line, decision + 1, done);
      conflicts = watch.aborts_in(0, 1, go, last);
      where = $sformatf(
          "round %0d (line %h, %s again): winner's load accepted in cycle %0d, decided against the holder in cycle %0d, holder BEGIN again in cycle %0d, its %s decided in cycle %0d, winner performed in cycle %0d, %0d load-pipe conflict aborts of the holder, %0d reported",
          round,
          line,
          kind,
          first_load == null ? -1 : first_load.accepted,
          decision == Never ? -1 : decision,
          again == null ? -1 : again.cycle,
          step,
          touched == Never ? -1 : touched,
          perform == Never ? -1 : perform,
          from_loads,
          conflicts
      );
      env.note(where);
      if (decision == Never) begin
        fail("no abort", {where, ": the winning load never aborted the holder"});
        continue;
      end
      if (perform == Never) fail("not performed", {where, ": the winner's load never returned data"});
      if (committed == null) fail("no commit", {where, ": the holder's transaction never committed"});

      // the case: the holder touches the line again before the winner has performed
      if (touched == Never || touched >= perform) continue;
      reached++;
      if (from_loads != 1 || conflicts != 1)
        fail("aborted again", {where, ": expected exactly one conflict abort of the holder"});
      if (touch_load != null && touch_load.status != LoadReplay)
        fail("not kept", {where, ": the holder's load of the kept line was not replayed"});
      if (ownership != null && ownership.cycle < perform)
        fail("not kept", {where, $sformatf(
             ": the holder's store asked for ownership of the kept line in cycle %0d",
             ownership.cycle)});
    end
    env.note($sformatf("rounds with the holder's access ahead of the winning load: %0d", reached));
    if (reached == 0)
      env.error("test", "case not reached: no holder access came before the winning load performed");
    report_failures();
  endfunction
endclass

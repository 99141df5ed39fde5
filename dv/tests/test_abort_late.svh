function automatic string answer_text(ewh_load_seen load);
  if (load.answered == Never) return "no response";
  return $sformatf("%s in cycle %0d", load.status.name(), load.answered);
endfunction

// one snoop of a cache and its answer
class ewh_snoop_seen;
  int              core;
  int              id;
  fab_snp_t        msg;
  longint          accepted;
  longint          answered  = Never;
  fab_rsp_out_op_e answer;
endclass

// snoops of every cache, matched to their answers by ID
class ewh_snoop_watch;
  ewh_env        env;
  ewh_snoop_seen snoops[    $];
  ewh_snoop_seen open  [Cores][int];

  function new(ewh_env env);
    this.env = env;
  endfunction

  task run();
    forever begin
      @(env.cycle_done);
      if (env.reset_active) continue;
      for (int c = 0; c < Cores; c++) sample (c, env.cycle);
    end
  endtask

  function void sample (int c, longint now);
    virtual ewh_fabric_if fabric = env.home.vif[c];
    if (fabric.rsp_out_valid && fabric.rsp_out_ready && fabric.rsp_out.op != RspCompAck &&
        open[c].exists(
            int'(fabric.rsp_out.id)
        )) begin
      ewh_snoop_seen seen = open[c][int'(fabric.rsp_out.id)];
      seen.answered = now;
      seen.answer   = fabric.rsp_out.op;
      open[c].delete(seen.id);
    end
    if (fabric.snp_valid && fabric.snp_ready) begin
      ewh_snoop_seen seen = new();
      seen.core = c;
      seen.id = int'(fabric.snp.id);
      seen.msg = fabric.snp;
      seen.accepted = now;
      open[c][seen.id] = seen;
      snoops.push_back(seen);
    end
  endfunction

  function ewh_snoop_seen first_on(int core, line_addr_t line, longint first);
    foreach (snoops[i])
    if (snoops[i].core == core && snoops[i].msg.line == line && snoops[i].accepted >= first)
      return snoops[i];
    return null;
  endfunction

  function int answers_of(int core, line_addr_t line, fab_rsp_out_op_e answer, longint first,
                          longint last = Never);
    int total = 0;
    foreach (snoops[i])
    if (snoops[i].core == core && snoops[i].msg.line == line && snoops[i].answered != Never &&
        snoops[i].answer == answer && snoops[i].answered >= first && snoops[i].answered <= last)
      total++;
    return total;
  endfunction
endclass

// A transactional store to a line in M whose WriteClean copy cannot be pushed, because the
// write-back buffer is full, and a remote read that takes the line to S before the copy. The
// store gets its ownership through a ReadUnique, the transaction commits and drains, and only
// then does the write-back buffer get room again.
class test_abort_late_copy extends ewh_abort_test;
  localparam int Rounds = 10;
  localparam int FlagBase = 450000;
  localparam int unsigned Budget = 64;
  // lines that fill a set of their own, so that 7 of them are written back
  localparam int Fillers = 15;
  localparam int RemoteLimit = 800;

  ewh_snoop_watch         snoops;
  longint                 drained    [Rounds];
  longint                 remote_go  [Rounds];
  longint                 remote_done[Rounds];
  logic           [127:0] late_data  [Rounds];

  function new(ewh_env env);
    super.new(env);
    snoops = new(env);
  endfunction

  // each round that meets the fault raises five errors
  virtual function void configure();
    super.configure();
    cfg.error_limit = 80;
  endfunction

  function int flag(int round, int step);
    return FlagBase + 10 * round + step;
  endfunction

  function line_addr_t line_of_round(int round);
    return line_of(line_address(round, 700 + round));
  endfunction

  function paddr_t filler(int round, int index);
    return line_address(10 + round, 800 + index);
  endfunction

  function paddr_t other_line(int round);
    return line_address(20 + round, 900 + round);
  endfunction

  // Delay of the remote plain read after the thread's BEGIN. The store waits 14 cycles after
  // the BEGIN, so the first rounds snoop the line before the store's lookup.
  function int read_delay(int round);
    return 1 + 2 * round;
  endfunction

  function void build(int round, ewh_script owner, ewh_script remote);
    paddr_t line = line_base(line_of_round(round));
    late_data[round] = {$urandom(), $urandom(), $urandom(), $urandom()};

    owner.store_random(line);
    for (int i = 0; i < Fillers; i++) owner.store_random(filler(round, i));
    owner.fence();
    owner.tx_begin();
    owner.signal(flag(round, 1));
    owner.delay(14);
    owner.store_random(line);
    owner.tx_commit();
    owner.fence();
    owner.signal(flag(round, 2));

    // a plain store after the commit, then another transaction of the thread that aborts
    owner.wait_for(flag(round, 4));
    owner.store(line + 16, late_data[round]);
    owner.fence();
    owner.tx_begin();
    owner.store_random(other_line(round));
    owner.tx_abort(8'h5a);
    owner.load_expect(line + 16, SizeDouble, late_data[round][63:0]);
    owner.fence();

    remote.wait_for(flag(round, 1));
    remote.delay(read_delay(round));
    remote.load(line + 32);
    remote.wait_for(flag(round, 3));
    remote.tx_begin();
    remote.load(line + 48);
    remote.tx_commit();
    remote.signal(flag(round, 4));
  endfunction

  virtual task body();
    fork
      snoops.run();
    join_none
    start(1, Budget);

    for (int round = 0; round < Rounds; round++) begin
      ewh_script owner = script(0);
      ewh_script remote = script(2);
      build(round, owner, remote);
      env.home.hold_wb_acks(0);
      submit(owner);
      submit(remote);

      wait_flag(flag(round, 2));
      drained[round] = env.cycle;
      env.home.release_wb_acks(0, env.cycle);
      env.wait_cycles(150);
      remote_go[round] = env.cycle;
      env.flags[flag(round, 3)] = 1;

      // the thread's next transaction ends a stray W bit, so it is started when the remote
      // read is answered or has waited long enough to show that it will not be
      while (!env.flags.exists(
          flag(round, 4)
      ) && env.cycle < remote_go[round] + RemoteLimit && !env.stopped)
      env.wait_cycles(1);
      remote_done[round] = env.flags.exists(flag(round, 4)) ? env.cycle : Never;
      env.flags[flag(round, 4)] = 1;
      run_programs(20000);
      if (env.stopped) break;
    end
    check();
    report_failures();
    finish();
  endtask

  function ewh_tx_record committed_of(line_addr_t line, longint after);
    foreach (env.model.committed[i]) begin
      ewh_tx_record tx = env.model.committed[i];
      if (tx.agent == 0 && tx.write_lines.exists(line) && tx.commit_accepted > after) return tx;
    end
    return null;
  endfunction

  function void check();
    int aligned = 0;
    for (int round = 0; round < Rounds; round++) begin
      line_addr_t line = line_of_round(round);
      ewh_port_event store = null;
      ewh_drain_op lookup = null;
      ewh_miss_seen miss = null;
      ewh_snoop_seen read = null;
      ewh_snoop_seen tx_read = null;
      ewh_load_seen remote_load = null;
      ewh_tx_record tx;
      ewh_port_event stored[$];
      int retries;
      int cleans = 0;
      int stores = 0;
      string where;

      // the transactional store is the thread's second store to the line
      watch.ports.select(WatchStore, 0, 0, stored);
      foreach (stored[i]) begin
        if (stored[i].line != line) continue;
        stores++;
        if (stores == 2) store = stored[i];
      end
      if (store == null) begin
        fail("scenario", $sformatf("round %0d: no transactional store to line %h", round, line));
        continue;
      end
      tx = committed_of(line, store.cycle);
      lookup = watch.drain_lookup(0, line, store.cycle);
      read = snoops.first_on(0, line, 0);
      miss = watch.miss_of(0, 0, line, store.cycle);
      where = $sformatf(
          "round %0d (line %h, read delay %0d): store in cycle %0d, first lookup C2 %0d, remote read snooped in cycle %0d (%s), ownership miss in cycle %0d, COMMIT in cycle %0d",
          round,
          line,
          read_delay(
              round
          ),
          store.cycle,
          lookup == null ? -1 : lookup.decided,
          read == null ? -1 : read.accepted,
          read == null ? "none" : read.answer.name(),
          miss == null ? -1 : miss.cycle,
          tx == null ? -1 : tx.commit_accepted
      );
      if (tx == null) begin
        fail("scenario", {where, ": the transaction did not commit"});
        continue;
      end

      // The store's lookup found the line in M before the read took it to S, and the ownership
      // came from a later ReadUnique. A snoop is decided 4 cycles after its acceptance at the
      // earliest, and the lookup's own miss would leave a cycle after its C2.
      if (lookup != null && read != null && read.answer == RspSnpAckData &&
          lookup.decided < read.accepted + 4 && miss != null && miss.cycle > lookup.decided + 1 &&
          miss.cycle > read.accepted && read.accepted < tx.commit_accepted) begin
        aligned++;
        where = {where, ", in the window"};
      end
      $display("cycle %0d: %s", env.cycle, where);

      foreach (env.home.request_log[0][i]) begin
        ewh_request_note note = env.home.request_log[0][i];
        if (note.op == ReqWriteClean && note.line == line && note.cycle > tx.commit_accepted)
          cleans++;
      end
      if (cleans > 0)
        fail("WriteClean after the commit", $sformatf(
             "%s: %0d WriteClean of the line after the COMMIT, expected none", where, cleans));

      // the line stays in M without a W bit, so the remote transactional read is answered
      // from it at once
      tx_read = snoops.first_on(0, line, remote_go[round]);
      retries = snoops.answers_of(0, line, RspSnpRetry, drained[round]);
      foreach (watch.loads[i])
      if (watch.loads[i].core == 1 && watch.loads[i].thread == 0 && line_of(
              watch.loads[i].addr
          ) == line && watch.loads[i].accepted >= remote_go[round] && remote_load == null)
        remote_load = watch.loads[i];
      if (retries > 0 || remote_done[round] == Never)
        fail("remote read refused", $sformatf(
             "%s: the remote transactional read (snooped in cycle %0d, answered %s) got %0d SnpRetry after the drain ended in cycle %0d, %s",
             where,
             tx_read == null ? -1 : tx_read.accepted,
             tx_read == null || tx_read.answered == Never ? "never" : tx_read.answer.name(),
             retries,
             drained[round],
             remote_done[round] == Never ? $sformatf(
                 "and its transaction had not ended %0d cycles after it began", RemoteLimit
             ) : "expected none"
             ));
      else if (tx_read == null || tx_read.answer != RspSnpAckData)
        fail("remote read answer", $sformatf(
             "%s: the remote transactional read was answered %s, expected SnpAckData from a line in M",
             where,
             tx_read == null ? "without a snoop" : tx_read.answer.name()
             ));
      if (remote_load != null && remote_load.answered != Never &&
          remote_load.answered - remote_load.accepted > longint'(Budget) + 16 + 100)
        fail("remote read late", $sformatf(
             "%s: the remote transactional load accepted in cycle %0d was answered in cycle %0d",
             where,
             remote_load.accepted,
             remote_load.answered
             ));
    end
    $display(
        "figure: rounds with the remote read between the store's lookup and its ownership = %0d of %0d (no target)",
        aligned, Rounds);
    if (aligned == 0)
      env.error("test",
                "no round had the remote read between the store's lookup and its ReadUnique, so the case was not reached");
  endfunction
endclass

// A transactional load miss whose fill is held by the home node, released a few cycles before
// or after a one-cycle interrupt of the load's thread, so that the abort lands while the fill is
// installed and answered.
class test_abort_late_fill extends ewh_abort_test;
  localparam int Offsets = 16;
  localparam int Rounds = 4 * Offsets;
  localparam int FlagBase = 460000;
  localparam int FirstOffset = -2;

  longint released[Rounds];
  longint pulse   [Rounds];

  function new(ewh_env env);
    super.new(env);
  endfunction

  function paddr_t round_line(int round);
    return line_address(round % 32, 1000 + round);
  endfunction

  function int round_thread(int round);
    return round % 2;
  endfunction

  function int round_port(int round);
    return (round / 2) % 2;
  endfunction

  // interrupt cycle minus release cycle
  function int round_offset(int round);
    return FirstOffset + round / 4;
  endfunction

  virtual task body();
    fork
      watch.run();
    join_none

    for (int round = 0; round < Rounds; round++) begin
      int thread = round_thread(round);
      paddr_t line = round_line(round);
      ewh_script steps = script(thread);
      longint base;
      steps.tx_begin();
      steps.load_on(round_port(round), line + 8);
      steps.wait_for(FlagBase + round);
      steps.tx_commit(1, 0);
      env.home.hold_fills(line_of(line));
      submit(steps);

      while (env.home.parked_count(line_of(line)) < 2 && !env.stopped) env.wait_cycles(1);
      base = env.cycle + 8;
      released[round] = base;
      pulse[round] = base + round_offset(round);

      // the driver raises the pin in the cycle after it sets it, until interrupt_until
      while (env.cycle < base + Offsets + 8 && !env.stopped) begin
        if (env.cycle == pulse[round] - 2)
          env.cores[0].threads[thread].interrupt_until = pulse[round];
        if (env.cycle == released[round]) env.home.release_fills(line_of(line), env.cycle);
        env.wait_cycles(1);
      end
      env.flags[FlagBase+round] = 1;
      run_programs(5000);
      if (env.stopped) break;
    end
    check();
    report_failures();
    finish();
  endtask

  function longint last_beat(line_addr_t line, longint first);
    ewh_port_event beats[$];
    longint last = Never;
    watch.ports.select(WatchFill, 0, -1, beats);
    foreach (beats[i]) if (beats[i].line == line && beats[i].cycle >= first) last = beats[i].cycle;
    return last;
  endfunction

  // The case is the abort cycle one cycle before the response would have come, which the
  // rounds answered by their abort cycle give from the fill's last beat.
  function void check();
    int latency = -1;
    int reached = 0;
    for (int round = 0; round < Rounds; round++) begin
      int thread = round_thread(round);
      line_addr_t line = line_of(round_line(round));
      ewh_load_seen load = watch.load_of(0, thread, line, released[round] - 40);
      ewh_port_event aborted = watch.abort_of(0, thread, released[round] - 40);
      longint beat = last_beat(line, released[round]);
      if (load == null || aborted == null || beat == Never) continue;
      if (load.answered != Never && load.answered < aborted.cycle &&
          (latency < 0 || load.answered - beat < latency))
        latency = int'(load.answered - beat);
    end

    for (int round = 0; round < Rounds; round++) begin
      int thread = round_thread(round);
      line_addr_t line = line_of(round_line(round));
      ewh_load_seen load = watch.load_of(0, thread, line, released[round] - 40);
      ewh_port_event aborted = watch.abort_of(0, thread, released[round] - 40);
      longint beat = last_beat(line, released[round]);
      longint abort_cycle;
      string where;

      if (load == null || aborted == null) begin
        fail("scenario", $sformatf("round %0d: %s", round, load == null ? "no load" : "no abort"));
        continue;
      end
      abort_cycle = aborted.cycle - 1;
      where = $sformatf(
          "round %0d (thread %0d, port %0d, line %h): interrupt in cycle %0d, abort cycle %0d (%s), last fill beat in cycle %0d, load accepted in cycle %0d, %s",
          round,
          thread,
          round_port(
              round
          ),
          line,
          pulse[round],
          abort_cycle,
          aborted.cause.name(),
          beat,
          load.accepted,
          answer_text(
              load
          )
      );
      if (latency >= 0 && beat != Never && abort_cycle == beat + latency - 1) begin
        reached++;
        where = {where, ", abort cycle one cycle before the response"};
      end
      $display("cycle %0d: %s", env.cycle, where);
      if (aborted.cause != CauseInterrupt) fail("cause", {where, ", cause not interrupt"});
      if (load.answered != Never && load.answered > abort_cycle)
        fail("response after the abort cycle", {
             where, ", expected no response after the abort cycle"});
    end
    $display(
        "figure: cycles from the last fill beat to the load response = %0d, rounds with the abort cycle one cycle before it = %0d of %0d (no target)",
        latency, reached, Rounds);
    if (reached == 0)
      env.error("test",
                "no round had its abort cycle one cycle before the load response, so the case was not reached");
  endfunction
endclass

// transactional load misses whose fills bring every word poisoned, on both threads and ports
class test_abort_late_poison extends ewh_abort_test;
  localparam int Rounds = 8;
  localparam int FlagBase = 470000;

  longint started[Rounds];

  function new(ewh_env env);
    super.new(env);
  endfunction

  function paddr_t round_line(int round);
    return line_address(round, 1100 + round);
  endfunction

  virtual task body();
    fork
      watch.run();
    join_none
    for (int round = 0; round < Rounds; round++) begin
      int thread = round % 2;
      paddr_t line = round_line(round);
      ewh_script steps = script(thread);
      env.home.preset_poison(line_of(line), 8'hFF);
      steps.tx_begin();
      steps.load_on((round / 2) % 2, line + 8 * (round % 8));
      steps.wait_for(FlagBase + round);
      steps.tx_commit(1, 0);
      started[round] = env.cycle;
      submit(steps);
      while (watch.abort_of(
          0, thread, started[round]
      ) == null && env.cycle < started[round] + 400 && !env.stopped)
      env.wait_cycles(1);
      env.flags[FlagBase+round] = 1;
      run_programs(5000);
      if (env.stopped) break;
    end
    check();
    report_failures();
    finish();
  endtask

  function void check();
    for (int round = 0; round < Rounds; round++) begin
      int thread = round % 2;
      line_addr_t line = line_of(round_line(round));
      ewh_load_seen load = watch.load_of(0, thread, line, started[round]);
      ewh_port_event aborted = watch.abort_of(0, thread, started[round]);
      string where;
      if (load == null || aborted == null) begin
        fail("scenario", $sformatf("round %0d: %s", round, load == null ? "no load" : "no abort"));
        continue;
      end
      where = $sformatf(
          "round %0d (thread %0d, port %0d, line %h): load accepted in cycle %0d, %s, abort response %s line %h in cycle %0d",
          round,
          thread,
          (round / 2) % 2,
          line,
          load.accepted,
          answer_text(
              load
          ),
          aborted.cause.name(),
          aborted.line,
          aborted.cycle
      );
      $display("cycle %0d: %s", env.cycle, where);
      if (aborted.cause != CauseError || aborted.line != line)
        fail("cause", {where, ", expected cause error with the load's line"});
      if (load.answered == Never || load.status != LoadReplay)
        fail("no replay", {where, ", expected LoadReplay"});
      else if (load.answered >= aborted.cycle)
        fail("replay after the abort cycle", $sformatf(
             "%s, expected the LoadReplay by the abort cycle %0d", where, aborted.cycle - 1));
    end
  endfunction
endclass

// copies of internal ports, written by the testbench top
bit                             probe_snoop_grant     [Cores];
set_t                           probe_snoop_set       [Cores];
bit            [           1:0] probe_snoop_abort     [Cores];
bit            [           1:0] probe_commit          [Cores];
bit            [           1:0] probe_abort           [Cores];
bit            [TrackerPorts-1:0] probe_refuse_take   [Cores];
refuse_query_t                  probe_refuse_query    [Cores][TrackerPorts];
bit                             probe_mshr_valid      [Cores];
bit                             probe_mshr_ready      [Cores];
fab_req_t                       probe_mshr_req        [Cores];
bit                             probe_fill_install    [Cores];
line_addr_t                     probe_fill_line       [Cores];
thread_t                        probe_fill_thread     [Cores];
bit                             probe_fill_tx         [Cores];
mesi_e                          probe_fill_grant_state[Cores];
bit                             probe_fill_grant      [Cores];
bit                             probe_fill_hit        [Cores];
line_addr_t                     probe_fill_sig_line   [Cores];
bit            [           1:0] probe_fill_sig_hit    [Cores];
bit            [           1:0] probe_fill_abort      [Cores];

class ewh_snoop_decision;
  int              cache;
  fab_snp_t        msg;
  longint          accepted;
  longint          granted   = Never;
  bit              set_seen;
  longint          decided   = Never;
  longint          answered  = Never;
  fab_rsp_out_op_e answer;
endclass

class ewh_refusal_take;
  int         cache;
  int         port;
  age_t       requester;
  line_addr_t line;
  longint     cycle;
endclass

// one install of the fill path, from its control-port grant to its C2 decision
class ewh_fill_decision;
  int         cache;
  line_addr_t line;
  int         thread;
  bit         tx;
  mesi_e      grant;
  longint     granted  = Never;
  line_addr_t sig_line;
  bit         hit;
  bit   [1:0] sig_hit;
  bit   [1:0] aborts;
endclass

// snoop decisions, tracker takes, fills and transaction strobes from the
// internal ports, next to the port events of ewh_port_watch
class ewh_hazard_watch;
  ewh_env            env;
  ewh_port_watch     ports;
  ewh_snoop_decision waiting      [Cores][$];
  ewh_snoop_decision granted      [Cores][$];
  ewh_snoop_decision by_id        [Cores][int];
  ewh_snoop_decision decisions    [$];
  ewh_refusal_take   takes        [$];
  refuse_query_t     last_query   [Cores][TrackerPorts];
  refuse_query_t     earlier_query[Cores][TrackerPorts];
  ewh_fill_decision  installs     [Cores][$];
  ewh_fill_decision  fill_started [Cores][$];
  ewh_fill_decision  fills        [$];
  ewh_port_event     handoffs     [$];
  ewh_port_event     comp_acks    [$];
  ewh_port_event     abort_views  [$];
  longint            commit_accepted[Cores][2][$];
  longint            commit_pulses  [Cores][2][$];
  longint            abort_pulses   [Cores][2][$];
  int                set_mismatches;

  function new(ewh_env env);
    this.env = env;
    ports = new(env);
  endfunction

  task run();
    fork
      ports.run();
    join_none
    forever begin
      @(env.cycle_done);
      if (env.reset_active) continue;
      for (int c = 0; c < Cores; c++) sample (c, env.cycle);
    end
  endtask

  function void sample (int c, longint now);
    virtual ewh_fabric_if fabric = env.home.vif[c];
    virtual ewh_core_if core = env.cores[c].vif;

    // snoops, in order from acceptance to grant to decision
    if (fabric.snp_valid && fabric.snp_ready) begin
      ewh_snoop_decision seen = new();
      seen.cache = c;
      seen.msg = fabric.snp;
      seen.accepted = now;
      waiting[c].push_back(seen);
      by_id[c][int'(fabric.snp.id)] = seen;
      decisions.push_back(seen);
    end
    foreach (granted[c][i])
    if (granted[c][i].granted >= now - 1 && probe_snoop_set[c] == set_of(granted[c][i].msg.line))
      granted[c][i].set_seen = 1;
    while (granted[c].size() > 0 && granted[c][0].granted < now - 1) begin
      ewh_snoop_decision done = granted[c].pop_front();
      if (!done.set_seen) set_mismatches++;
    end
    if (probe_snoop_grant[c]) begin
      if (waiting[c].size() == 0) set_mismatches++;
      else begin
        ewh_snoop_decision next = waiting[c].pop_front();
        next.granted = now;
        next.decided = now + 2;
        if (probe_snoop_set[c] == set_of(next.msg.line)) next.set_seen = 1;
        granted[c].push_back(next);
      end
    end
    if (fabric.rsp_out_valid && fabric.rsp_out_ready && fabric.rsp_out.op != RspCompAck &&
        by_id[c].exists(int'(fabric.rsp_out.id))) begin
      ewh_snoop_decision answered = by_id[c][int'(fabric.rsp_out.id)];
      answered.answered = now;
      answered.answer = fabric.rsp_out.op;
      by_id[c].delete(int'(fabric.rsp_out.id));
    end

    // A load-pipe or drain take names the query of the cycle before. The snoop records its
    // refusal a cycle after its decision, so its take names the query two cycles before.
    for (int p = 0; p < TrackerPorts; p++) begin
      if (probe_refuse_take[c][p]) begin
        refuse_query_t query = p == TrackerSnoop ? earlier_query[c][p] : last_query[c][p];
        if (!query.valid) begin
          env.error("hazard watch", $sformatf("core %0d tracker take on port %0d without its query",
                                              c, p));
        end else begin
          ewh_refusal_take take = new();
          take.cache = c;
          take.port = p;
          take.requester = query.requester;
          take.line = query.line;
          take.cycle = now;
          takes.push_back(take);
        end
      end
      earlier_query[c][p] = last_query[c][p];
      last_query[c][p] = probe_refuse_query[c][p];
    end

    // fill path operations: control-port grant in t, line in C1, tag result
    // and signature answer in C2, aborts in C2 or C3. The install handshake of
    // the line gives its thread, transactional flag and grant.
    if (probe_fill_install[c]) begin
      ewh_fill_decision install = new();
      install.line = probe_fill_line[c];
      install.thread = int'(probe_fill_thread[c]);
      install.tx = probe_fill_tx[c];
      install.grant = probe_fill_grant_state[c];
      installs[c].push_back(install);
      if (installs[c].size() > 16) void'(installs[c].pop_front());
    end
    foreach (fill_started[c][i]) begin
      ewh_fill_decision install = fill_started[c][i];
      if (now == install.granted + 1) install.sig_line = probe_fill_sig_line[c];
      if (now == install.granted + 2) begin
        install.hit = probe_fill_hit[c];
        install.sig_hit = probe_fill_sig_hit[c];
      end
      if (now == install.granted + 2 || now == install.granted + 3)
        install.aborts |= probe_fill_abort[c];
      if (now == install.granted + 3) begin
        install.line = install.sig_line;
        foreach (installs[c][j]) begin
          if (installs[c][j].line != install.sig_line) continue;
          install.thread = installs[c][j].thread;
          install.tx = installs[c][j].tx;
          install.grant = installs[c][j].grant;
        end
      end
    end
    while (fill_started[c].size() > 0 && fill_started[c][0].granted + 3 <= now)
      void'(fill_started[c].pop_front());
    if (probe_fill_grant[c]) begin
      ewh_fill_decision install = new();
      install.cache = c;
      install.thread = -1;
      install.granted = now;
      fill_started[c].push_back(install);
      fills.push_back(install);
    end

    if (fabric.rsp_out_valid && fabric.rsp_out_ready && fabric.rsp_out.op == RspCompAck) begin
      ewh_port_event ack = new();
      ack.core = c;
      ack.cycle = now;
      ack.txn = int'(fabric.rsp_out.id);
      comp_acks.push_back(ack);
    end

    // MSHR requests taken by the fabric engine, and what waits at each abort
    if (probe_mshr_valid[c] && probe_mshr_ready[c]) begin
      ewh_port_event handoff = new();
      handoff.core = c;
      handoff.cycle = now;
      handoff.line = line_of(probe_mshr_req[c].addr);
      handoff.tx = probe_mshr_req[c].tx;
      handoffs.push_back(handoff);
    end
    for (int t = 0; t < 2; t++) begin
      if (!probe_abort[c][t]) continue;
      begin
        ewh_port_event view = new();
        view.core = c;
        view.thread = t;
        view.cycle = now;
        // line and txn hold the MSHR output register and the request port
        view.tx = probe_mshr_valid[c] && !probe_mshr_ready[c];
        view.line = line_of(probe_mshr_req[c].addr);
        view.txn = fabric.req_valid && !fabric.req_ready ? 1 : 0;
        view.addr = fabric.req.addr;
        abort_views.push_back(view);
      end
    end

    // transaction strobes
    if (core.tx_cmd_valid && core.tx_cmd_ready[core.tx_cmd.thread] && core.tx_cmd.op == TxCommit)
      commit_accepted[c][int'(core.tx_cmd.thread)].push_back(now);
    for (int t = 0; t < 2; t++) begin
      if (probe_commit[c][t]) commit_pulses[c][t].push_back(now);
      if (probe_abort[c][t]) abort_pulses[c][t].push_back(now);
    end
  endfunction

  // first snoop of a line at a cache accepted in or after cycle first
  function ewh_snoop_decision first_snoop(int cache, line_addr_t line, longint first);
    foreach (decisions[i])
    if (decisions[i].cache == cache && decisions[i].msg.line == line &&
        decisions[i].accepted >= first)
      return decisions[i];
    return null;
  endfunction

  function int count_answers(int cache, line_addr_t line, fab_rsp_out_op_e answer,
                             longint first = 0, longint last = Never);
    int total = 0;
    foreach (decisions[i])
    if (decisions[i].cache == cache && decisions[i].msg.line == line &&
        decisions[i].answered != Never && decisions[i].answer == answer &&
        decisions[i].answered >= first && decisions[i].answered <= last)
      total++;
    return total;
  endfunction

  function longint first_after(longint cycles[$], longint first);
    foreach (cycles[i]) if (cycles[i] >= first) return cycles[i];
    return Never;
  endfunction

  function ewh_port_event handoff_of(int core, line_addr_t line, longint first);
    foreach (handoffs[i])
    if (handoffs[i].core == core && handoffs[i].line == line && handoffs[i].cycle >= first)
      return handoffs[i];
    return null;
  endfunction

  function ewh_port_event abort_view(int core, int thread, longint first);
    foreach (abort_views[i])
    if (abort_views[i].core == core && abort_views[i].thread == thread && abort_views[i].cycle >= first)
      return abort_views[i];
    return null;
  endfunction

  function int lines_taken(int cache, int core, int thread, longint first, longint last,
                           output line_addr_t lines[$]);
    bit seen[line_addr_t];
    lines.delete();
    foreach (takes[i]) begin
      ewh_refusal_take take = takes[i];
      if (take.cache != cache || int'(take.requester.core) != core ||
          int'(take.requester.thread) != thread || take.cycle < first || take.cycle > last)
        continue;
      if (!seen.exists(take.line)) lines.push_back(take.line);
      seen[take.line] = 1;
    end
    return lines.size();
  endfunction
endclass

// a losing snoop decision swept across the execution of the holder's outer
// COMMIT, for an R line (SnpUnique) and a W line (SnpShared and SnpUnique).
// The COMMIT is released at a cycle chosen from the offsets of the rounds
// before, because the snoop's path to its decision varies by a few cycles.
class test_snoop_commit extends ewh_test;
  localparam int Kinds = 3;
  localparam int Steps = 16;
  localparam int FlagBase = 100000;

  bit              older;
  ewh_hazard_watch watch;
  string           kind_names[Kinds] = '{"R line, SnpUnique", "W line, SnpShared", "W line, SnpUnique"};
  int              targets[Steps] = '{0, -1, 1, 0, -1, 1, -4, 4, 0, -1, 1, 8, -8, 0, -1, 1};
  longint          go_cycle[int];
  longint          done_cycle[int];
  int              failures[string];
  string           first_failure[string];

  // one error per kind of failure, with its first case and count
  function void fail(string category, string text);
    if (!failures.exists(category)) begin
      failures[category] = 0;
      first_failure[category] = text;
    end
    failures[category]++;
  endfunction

  function new(ewh_env env, bit older);
    super.new(env);
    this.older = older;
    watch = new(env);
  endfunction

  virtual function void configure();
    cfg.fabric_random = 0;
    cfg.latency_min = 1;
    cfg.max_retries = 100000;
    cfg.error_limit = 20;
  endfunction

  function int flag(int round, int step);
    return FlagBase + 10 * round + step;
  endfunction

  function paddr_t round_line(int round);
    return line_address(round % 128, 5200 + round);
  endfunction

  localparam int NoCommit = -1000;

  // acceptance of the round's COMMIT, or Never when the holder saw its abort
  // first and left the block before it
  function longint commit_of(int round);
    line_addr_t line = line_of(round_line(round));
    ewh_port_event aborted = watch.ports.first_on(WatchAbort, 0, 0, line, go_cycle[round],
                                                  done_cycle[round]);
    longint accepted = Never;
    foreach (watch.commit_accepted[0][0][i]) begin
      if (watch.commit_accepted[0][0][i] >= go_cycle[round] &&
          watch.commit_accepted[0][0][i] <= done_cycle[round]) begin
        accepted = watch.commit_accepted[0][0][i];
        break;
      end
    end
    if (aborted != null && aborted.cycle < accepted) accepted = Never;
    return accepted;
  endfunction

  // cycle of the first snoop decision of the round's line minus the cycle in
  // which the COMMIT executed
  function int round_offset(int round);
    ewh_snoop_decision snoop = watch.first_snoop(0, line_of(round_line(round)), go_cycle[round]);
    longint accepted = commit_of(round);
    if (snoop == null || snoop.decided == Never || accepted == Never) return NoCommit;
    return int'(snoop.decided - (accepted + 1));
  endfunction

  virtual task body();
    ewh_script holder = script(0);
    ewh_script remote = script(4);
    int rounds = Kinds * Steps;
    int offsets[Kinds][int];
    int base[Kinds] = '{12, 8, 12};
    int latency_min = 1 << 30, latency_max = -1, latencies = 0;
    int pulse_min = 1 << 30, pulse_max = -(1 << 30);

    fork
      watch.run();
    join_none
    if (older) begin
      set_modes(1, 0, 0);
      for (int c = 0; c < Cores; c++) apb_write(c, 12'h00C, 32'd1024);
      cfg.budget = 1024;
    end

    for (int round = 0; round < rounds; round++) begin
      int kind = round / Steps;
      paddr_t line = round_line(round);

      if (kind == 0) holder.load(line);
      else holder.store_random(line);
      holder.fence();
      if (older) holder.wait_for(flag(round, 0));
      holder.tx_begin();
      if (kind == 0) holder.load(line + 8);
      else holder.store_random(line + 16, 16'h0FF0);
      holder.signal(flag(round, 1));
      holder.wait_for(flag(round, 5));
      holder.tx_commit(1, 0);
      holder.fence();
      // a commit drops a timestamp kept by a conflict abort, so the holder
      // stays younger than the next requester
      if (older) begin
        holder.tx_begin();
        holder.tx_commit(1, 0);
      end
      holder.signal(flag(round, 3));

      if (older) begin
        remote.tx_begin();
        remote.signal(flag(round, 0));
      end
      remote.wait_for(flag(round, 2));
      if (kind == 1) remote.load(line + 32);
      else remote.store_random(line + 48, 16'hF00F);
      if (older) remote.tx_commit(1, 0);
      remote.fence();
      remote.signal(flag(round, 4));
    end
    submit(holder);
    submit(remote);

    // the remote access starts at go and the COMMIT is released wait cycles later
    for (int round = 0; round < rounds && !env.stopped; round++) begin
      int kind = round / Steps;
      int wait_cycles = base[kind] - targets[round % Steps];
      int offset;
      wait_flag(flag(round, 1));
      env.wait_cycles(4);
      go_cycle[round] = env.cycle;
      if (wait_cycles >= 0) begin
        env.flags[flag(round, 2)] = 1;
        env.wait_cycles(wait_cycles);
        env.flags[flag(round, 5)] = 1;
      end else begin
        env.flags[flag(round, 5)] = 1;
        env.wait_cycles(-wait_cycles);
        env.flags[flag(round, 2)] = 1;
      end
      wait_flag(flag(round, 3));
      wait_flag(flag(round, 4));
      done_cycle[round] = env.cycle;
      offset = round_offset(round);
      if (offset != NoCommit) base[kind] = offset + wait_cycles;
    end
    run_programs(100000);
    finish();
    if (env.stopped) return;

    if (watch.set_mismatches != 0)
      env.error("test", $sformatf(
                "%0d snoop grants did not match the accepted snoops in order", watch.set_mismatches));

    for (int round = 0; round < rounds; round++) begin
      int kind = round / Steps;
      line_addr_t line = line_of(round_line(round));
      longint go = go_cycle[round];
      longint done = done_cycle[round];
      ewh_snoop_decision snoop = watch.first_snoop(0, line, go);
      ewh_port_event aborted = watch.ports.first_on(WatchAbort, 0, 0, line, go, done);
      ewh_port_event committed = null;
      longint accepted = Never;
      bit answered_retry;
      int offset;
      string where;

      accepted = commit_of(round);
      foreach (watch.ports.events[i]) begin
        ewh_port_event seen = watch.ports.events[i];
        if (seen.kind == WatchCommit && seen.core == 0 && seen.thread == 0 && accepted != Never &&
            seen.cycle > accepted && seen.cycle <= accepted + 5) begin
          committed = seen;
          break;
        end
      end
      if (snoop == null || snoop.decided == Never) begin
        fail("no decision", $sformatf("round %0d: no snoop decision of line %h at core 0", round, line));
        continue;
      end
      offset = round_offset(round);
      where = $sformatf(
          "round %0d (%s, line %h): snoop accepted in cycle %0d and decided in cycle %0d, COMMIT executed in cycle %0d (offset %0d), first answer %s in cycle %0d",
          round, kind_names[kind], line, snoop.accepted, snoop.decided,
          accepted == Never ? -1 : accepted + 1, offset,
          snoop.answered == Never ? "none" : snoop.answer.name(), snoop.answered);
      if (offsets[kind].exists(offset)) offsets[kind][offset]++;
      else offsets[kind][offset] = 1;
      answered_retry = snoop.answered != Never && snoop.answer == RspSnpRetry;
      if (snoop.answered == Never || snoop.answer == RspSnpRefuse)
        fail("answer", {where, ": expected an answer other than SnpRefuse"});

      if (offset < 0) begin
        // the holder lost before its commit point
        if (aborted == null || aborted.cause != CauseConflict)
          fail("lost, no abort", {where, ": expected a conflict abort with the snoop's line"});
        if (committed != null) fail("lost, committed", {where, ": the holder committed after losing"});
        if (answered_retry) fail("lost, retry", {where, ": the losing holder answered SnpRetry"});
        if (aborted != null) begin
          int latency = int'(aborted.cycle - snoop.accepted);
          longint pulse = watch.first_after(watch.abort_pulses[0][0], snoop.decided - 1);
          latencies++;
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (pulse != Never) begin
            if (int'(pulse - snoop.decided) < pulse_min) pulse_min = int'(pulse - snoop.decided);
            if (int'(pulse - snoop.decided) > pulse_max) pulse_max = int'(pulse - snoop.decided);
          end
          if (pulse != snoop.decided + 1)
            fail("abort cycle", $sformatf(
                 "%s: the holder aborted in cycle %0d, expected the cycle after the decision", where, pulse));
        end
      end else begin
        // a decision in or after the cycle of the commit point finds the thread committed
        if (committed == null || aborted != null)
          fail($sformatf("offset %0d, no commit", offset > 1 ? 2 : offset), $sformatf(
               "%s: expected the commit, got %s", where,
               aborted == null ? "no commit response" :
               $sformatf("an abort with cause %s line %h", aborted.cause.name(), aborted.line)));
        if (kind == 0 && answered_retry)
          fail("R line retried", {where, ": an R line of a committed transaction answered SnpRetry"});
        if (kind != 0 && offset <= 1 && !answered_retry)
          fail("W line not retried", {where, ": a W line of a committed transaction not yet drained was not answered SnpRetry"});
      end
    end

    for (int kind = 0; kind < Kinds; kind++) begin
      string text = "";
      foreach (offsets[kind][offset]) text = {text, $sformatf(" %0d:%0d", offset, offsets[kind][offset])};
      env.note($sformatf("%s, decision minus COMMIT execution (offset:rounds):%s", kind_names[kind], text));
      for (int offset = -1; offset <= 1; offset++)
        if (!offsets[kind].exists(offset))
          env.error("test", $sformatf(
                    "%s: no snoop was decided %s the execution of the COMMIT", kind_names[kind],
                    offset < 0 ? "in the cycle before" : offset == 0 ? "in the cycle of" : "in the cycle after"));
    end
    foreach (failures[category])
      env.error("test", $sformatf("%0d rounds failed (%s), the first: %s", failures[category],
                                  category, first_failure[category]));
    if (latencies == 0) env.error("test", "no snoop conflict aborted the holder");
    else begin
      measured("snoop conflict abort latency, snoop acceptance to abort response, least", real'(latency_min), " cycles");
      measured("snoop conflict abort latency, snoop acceptance to abort response, most", real'(latency_max), " cycles");
      env.note($sformatf("abort pulse minus snoop decision: %0d to %0d cycles over %0d aborts",
                         pulse_min, pulse_max, latencies));
    end
    if (older) begin
      if (env.cores[2].thread_commits[0] != rounds)
        env.error("test", $sformatf("the older requester committed %0d of %0d transactions",
                                    env.cores[2].thread_commits[0], rounds));
    end
  endtask
endclass

// the tracker filled with refusals of one thread's loads, that thread aborted
// by an interrupt, then a new local requester and a remote one are refused
// by the same older holder
class test_tracker_aborted_requesters extends ewh_test;
  localparam int unsigned Budget = 1024;
  localparam int Lines = 10;

  ewh_hazard_watch watch;

  function new(ewh_env env);
    super.new(env);
    watch = new(env);
  endfunction

  virtual function void configure();
    cfg.max_retries = 100000;
  endfunction

  function paddr_t held_line(int index);
    return line_address(20 + 9 * index, 5600);
  endfunction

  virtual task body();
    ewh_script holder = script(0);
    ewh_script requester = script(1);
    ewh_script remote = script(4);
    line_addr_t taken[$];
    longint aborted_at, second_begin, holder_commit;
    int first_aborts;

    fork
      watch.run();
    join_none
    set_modes(1, 0, 0);
    for (int c = 0; c < Cores; c++) apb_write(c, 12'h00C, Budget);
    cfg.budget = Budget;

    for (int i = 0; i < Lines; i++) holder.store_random(held_line(i));
    holder.fence();
    holder.tx_begin();
    for (int i = 0; i < Lines; i++) holder.store_random(held_line(i) + 16, 16'h00FF);
    holder.signal(1);
    holder.wait_for(9);
    holder.tx_commit(1, 0);
    holder.fence();

    // eight refused loads take the eight entries, then the interrupt aborts them
    requester.wait_for(1);
    requester.tx_begin();
    // one new key at a time, so that each finds its entry reserved
    for (int i = 0; i < 8; i++) begin
      requester.load(held_line(i) + 32);
      requester.delay(8);
    end
    requester.delay(100);
    requester.interrupt(2);
    requester.delay(10);
    requester.tx_commit(1, 0);
    requester.signal(2);
    requester.wait_for(3);
    requester.tx_begin();
    requester.load(held_line(8) + 40);
    requester.signal(4);
    requester.tx_commit(1, 0);

    remote.wait_for(4);
    remote.delay(20);
    remote.tx_begin();
    remote.store_random(held_line(9) + 48, 16'hF0F0);
    remote.tx_commit(1, 0);
    remote.fence();

    submit(holder);
    submit(requester);
    submit(remote);

    wait_flag(2);
    aborted_at = watch.first_after(watch.abort_pulses[0][1], 0);
    void'(watch.lines_taken(0, 0, 1, 0, aborted_at, taken));
    first_aborts = env.cores[0].thread_aborts[1][CauseInterrupt];
    env.note($sformatf("%0d lines of thread 1 taken into the tracker before its abort in cycle %0d",
                       taken.size(), aborted_at));
    if (taken.size() < 8)
      env.error("test", $sformatf(
                "case not reached: %0d tracker entries taken by thread 1 before its abort, expected 8",
                taken.size()));
    if (first_aborts != 1)
      env.error("test", $sformatf("thread 1 aborted %0d times by interrupt, expected once", first_aborts));
    env.flags[3] = 1;
    wait_flag(4);
    second_begin = env.cycle;
    env.wait_cycles(500);
    env.flags[9] = 1;
    run_programs(100000);
    finish();
    if (env.stopped) return;

    holder_commit = watch.ports.first_on(WatchCommit, 0, 0, '0) == null ? Never :
        watch.ports.first_on(WatchCommit, 0, 0, '0).cycle;
    begin
      line_addr_t later[$];
      bit local_taken = 0, remote_taken = 0;
      int remote_snoops = 0;
      foreach (watch.decisions[i]) begin
        ewh_snoop_decision snoop = watch.decisions[i];
        if (snoop.cache == 0 && snoop.msg.line == line_of(held_line(9)) &&
            snoop.msg.age.core == 2 && snoop.decided > aborted_at &&
            snoop.decided < holder_commit)
          remote_snoops++;
      end
      if (remote_snoops == 0)
        env.error("test", "case not reached: core 2's store met no active holder at core 0");
      void'(watch.lines_taken(0, 0, 1, aborted_at + 1, holder_commit, later));
      foreach (later[i]) if (later[i] == line_of(held_line(8))) local_taken = 1;
      void'(watch.lines_taken(0, 2, 0, aborted_at + 1, holder_commit, later));
      foreach (later[i]) if (later[i] == line_of(held_line(9))) remote_taken = 1;
      env.note($sformatf(
               "after the abort: local refusal taken %0d, remote refusal taken %0d over %0d snoops",
               local_taken, remote_taken, remote_snoops));
      if (!local_taken)
        env.error("test", "thread 1's new load was not refused through a new tracker entry");
      if (!remote_taken)
        env.error("test", "core 2's store was not refused through a new tracker entry");
    end
    if (env.cores[0].thread_commits[0] != 1)
      env.error("test", "the holder did not commit");
    if (env.cores[0].thread_aborts[1][CauseConflict] != 0)
      env.error("test", $sformatf(
                "thread 1 aborted by conflict %0d times, expected to be refused",
                env.cores[0].thread_aborts[1][CauseConflict]));
    if (env.cores[0].thread_commits[1] != 1)
      env.error("test", $sformatf("thread 1 committed %0d times, expected once",
                                  env.cores[0].thread_commits[1]));
    else if (watch.ports.first_on(WatchCommit, 0, 1, '0).cycle < holder_commit)
      env.error("test", "thread 1 committed before the holder");
    if (watch.ports.count(WatchReplay, 0, 1, second_begin, holder_commit) == 0)
      env.error("test", "thread 1's new load was never replayed");
    if (watch.count_answers(0, line_of(held_line(9)), RspSnpRefuse) != 0)
      env.error("test", "core 2's store was answered SnpRefuse");
    if (watch.count_answers(0, line_of(held_line(9)), RspSnpRetry, 0, holder_commit) == 0)
      env.error("test", "core 2's store was never refused");
    if (env.cores[2].thread_commits[0] != 1 || env.cores[2].aborts != 0)
      env.error("test", $sformatf("core 2 committed %0d times and aborted %0d times, expected 1 and 0",
                                  env.cores[2].thread_commits[0], env.cores[2].aborts));
  endtask
endclass

// a transactional miss held at the request channel while its transaction
// aborts, once in the fabric queue behind one plain miss and once in the MSHR
// output register behind two, then a plain load of the line after the abort
class test_tx_flag_after_abort extends ewh_test;
  localparam int unsigned Budget = 64;
  localparam int FlagBase = 200000;

  ewh_hazard_watch watch;
  bit              holding;

  function new(ewh_env env);
    super.new(env);
    watch = new(env);
  endfunction

  virtual function void configure();
    cfg.fabric_random = 0;
    cfg.latency_min = 2;
    cfg.max_retries = 100000;
  endfunction

  function int flag(int round, int step);
    return FlagBase + 10 * round + step;
  endfunction

  function paddr_t round_line(int round, int index);
    return line_address(30 + 11 * round + 3 * index, 5700 + round);
  endfunction

  // runs after the home node has driven the cycle, so its ready is overridden
  task hold_requests();
    while (holding) begin
      env.home.vif[0].req_ready <= 1'b0;
      @(env.cycle_done);
    end
  endtask

  virtual task body();
    ewh_script holder = script(4);
    ewh_script requester = script(0);
    ewh_script other = script(1);
    longint start[2];

    fork
      watch.run();
    join_none
    set_modes(1, 0, 0);
    for (int c = 0; c < Cores; c++) apb_write(c, 12'h00C, Budget);
    cfg.budget = Budget;

    for (int round = 0; round < 2; round++) begin
      paddr_t line = round_line(round, 0);
      holder.store_random(line);
      holder.fence();
      holder.tx_begin();
      holder.store_random(line + 16, 16'h0FF0);
      holder.signal(flag(round, 0));
      holder.wait_for(flag(round, 9));
      holder.tx_commit(1, 0);
      holder.fence();
      holder.signal(flag(round, 8));

      other.wait_for(flag(round, 1));
      for (int i = 1; i <= round + 1; i++) other.load(round_line(round, i) + 8 * i);
      other.signal(flag(round, 2));
      other.fence();

      requester.wait_for(flag(round, 0));
      requester.wait_for(flag(round, 2));
      requester.delay(6);
      requester.tx_begin();
      requester.load(line + 8);
      requester.delay(12);
      requester.tx_abort(8'h5A);
      requester.load(line + 24);
      requester.signal(flag(round, 4));
      requester.fence();
      requester.signal(flag(round, 5));
    end
    submit(holder);
    submit(requester);
    submit(other);

    for (int round = 0; round < 2 && !env.stopped; round++) begin
      wait_flag(flag(round, 0));
      start[round] = env.cycle;
      holding = 1;
      fork
        hold_requests();
      join_none
      env.wait_cycles(2);
      env.flags[flag(round, 1)] = 1;
      wait_flag(flag(round, 4));
      env.wait_cycles(8);
      holding = 0;
      wait_flag(flag(round, 5));
      env.flags[flag(round, 9)] = 1;
      wait_flag(flag(round, 8));
    end
    run_programs(100000);
    finish();
    if (env.stopped) return;

    for (int round = 0; round < 2; round++) begin
      line_addr_t line = line_of(round_line(round, 0));
      line_addr_t ahead = line_of(round_line(round, 1));
      string place = round == 0 ? "the fabric queue behind one request" : "the MSHR output register";
      ewh_port_event view = watch.abort_view(0, 0, start[round]);
      ewh_port_event handoff = watch.handoff_of(0, line, start[round]);
      ewh_port_event request = watch.ports.first_on(WatchRequest, 0, -1, line, start[round]);
      bit reached;
      int requests = 0;
      foreach (watch.ports.events[i])
      if (watch.ports.events[i].kind == WatchRequest && watch.ports.events[i].core == 0 &&
          watch.ports.events[i].line == line && watch.ports.events[i].cycle >= start[round])
        requests++;
      if (view == null || request == null || handoff == null) begin
        env.error("test", $sformatf("round %0d: no abort, handoff or request of line %h", round, line));
        continue;
      end
      if (round == 0)
        reached = handoff.cycle < view.cycle && request.cycle > view.cycle && view.txn == 1 &&
            line_of(view.addr) == ahead;
      else reached = view.tx && view.line == line && request.cycle > view.cycle;
      env.note($sformatf(
               "round %0d: line %h taken by the fabric engine in cycle %0d with tx %0d, abort in cycle %0d, sent in cycle %0d with tx %0d, %0d requests of the line",
               round, line, handoff.cycle, handoff.tx, view.cycle, request.cycle, request.tx, requests));
      if (!reached)
        env.error("test", $sformatf(
                  "round %0d: case not reached, the request of line %h was not waiting in %s at the abort in cycle %0d",
                  round, line, place, view.cycle));
      // the request keeps its transaction's flag, so the older holder may refuse it and the
      // home node cancel it, and that Cancel aborts nothing
      if (!request.tx)
        env.error("test", $sformatf(
                  "round %0d: the request of line %h left in cycle %0d with tx 0 after its transaction aborted in cycle %0d, expected tx 1",
                  round, line, request.cycle, view.cycle));
      env.note($sformatf("round %0d: cancelled %0d, SnpRefuse answers %0d", round,
                         env.home.cancelled(0, line, start[round]),
                         watch.count_answers(2, line, RspSnpRefuse, start[round])));
    end
    if (env.cores[0].thread_aborts[0][CauseExplicit] != 2 || env.cores[0].aborts != 2)
      env.error("test", $sformatf("core 0 thread 0 aborted %0d times, %0d by ABORT, expected 2 by ABORT",
                                  env.cores[0].aborts, env.cores[0].thread_aborts[0][CauseExplicit]));
  endtask
endclass

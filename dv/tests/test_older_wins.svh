typedef enum int {
  WatchAbort,
  WatchCommit,
  WatchReplay,
  WatchStore,
  WatchRequest,
  WatchFill,
  WatchLoad
} watch_kind_e;

class ewh_port_event;
  watch_kind_e  kind;
  int           core;
  int           thread;
  longint       cycle;
  line_addr_t   line;
  paddr_t       addr;
  abort_cause_e cause;
  bit           tx;
  int           txn;
endclass

// transaction outcomes, replays, stores and fabric requests as seen at the ports
class ewh_port_watch;
  ewh_env        env;
  ewh_port_event events   [    $];
  line_addr_t    txn_lines[Cores][int];

  function new(ewh_env env);
    this.env = env;
  endfunction

  function void add(watch_kind_e kind, int core, int thread, line_addr_t line, paddr_t addr = '0,
                    abort_cause_e cause = CauseNone, bit tx = 0, int txn = -1);
    ewh_port_event event_seen = new();
    event_seen.kind = kind;
    event_seen.core = core;
    event_seen.thread = thread;
    event_seen.cycle = env.cycle;
    event_seen.line = line;
    event_seen.addr = addr;
    event_seen.cause = cause;
    event_seen.tx = tx;
    event_seen.txn = txn;
    events.push_back(event_seen);
  endfunction

  task run();
    forever begin
      @(env.cycle_done);
      if (env.reset_active) continue;
      for (int c = 0; c < Cores; c++) sample (c);
    end
  endtask

  function void sample (int c);
    virtual ewh_core_if   core = env.cores[c].vif;
    virtual ewh_fabric_if fabric = env.home.vif[c];
    for (int t = 0; t < 2; t++) begin
      if (!core.tx_rsp_valid[t]) continue;
      if (core.tx_rsp[t].result == TxAborted)
        add(WatchAbort, c, t, core.tx_rsp[t].line, '0, core.tx_rsp[t].cause);
      else if (core.tx_rsp[t].op == RspCommit && core.tx_rsp[t].result == TxOk &&
               core.tx_rsp[t].depth == 0)
        add(WatchCommit, c, t, '0);
    end
    for (int p = 0; p < LoadPorts; p++) begin
      if (core.load_req_valid[p] && core.load_req_ready[p])
        add(WatchLoad, c, int'(core.load_req[p].thread), line_of(core.load_req[p].addr),
            core.load_req[p].addr);
      if (core.load_rsp_valid[p] && core.load_rsp[p].status == LoadReplay)
        add(WatchReplay, c, int'(core.load_rsp[p].thread), '0);
    end
    if (core.store_req_valid && core.store_req_ready[core.store_req.thread])
      add(WatchStore, c, int'(core.store_req.thread), line_of(core.store_req.addr),
          core.store_req.addr);
    if (fabric.req_valid && fabric.req_ready && fabric.req.op inside {ReqReadShared, ReqReadUnique})
    begin
      txn_lines[c][int'(fabric.req.txn)] = line_of(fabric.req.addr);
      add(WatchRequest, c, int'(fabric.req.age.thread), line_of(fabric.req.addr), fabric.req.addr,
          CauseNone, fabric.req.tx, int'(fabric.req.txn));
    end
    if (fabric.dat_in_valid && fabric.dat_in_ready && txn_lines[c].exists(int'(fabric.dat_in.txn)))
      add(WatchFill, c, -1, txn_lines[c][int'(fabric.dat_in.txn)], '0, CauseNone, 0,
          int'(fabric.dat_in.txn));
  endfunction

  function void select(watch_kind_e kind, int core, int thread, ref ewh_port_event found[$]);
    found.delete();
    foreach (events[i])
    if (events[i].kind == kind && events[i].core == core && (thread < 0 || events[i].thread == thread))
      found.push_back(events[i]);
  endfunction

  // first event of a kind on a line in [first, last], or null
  function ewh_port_event first_on(watch_kind_e kind, int core, int thread, line_addr_t line,
                                   longint first = 0, longint last = Never);
    foreach (events[i]) begin
      ewh_port_event seen = events[i];
      if (seen.kind != kind || seen.core != core || (thread >= 0 && seen.thread != thread))
        continue;
      if (seen.line == line && seen.cycle >= first && seen.cycle <= last) return seen;
    end
    return null;
  endfunction

  function int count(watch_kind_e kind, int core, int thread, longint first = 0,
                     longint last = Never);
    int total = 0;
    foreach (events[i])
    if (events[i].kind == kind && events[i].core == core && events[i].thread == thread &&
        events[i].cycle >= first && events[i].cycle <= last)
      total++;
    return total;
  endfunction
endclass

// shared steps of the older-wins tests
virtual class ewh_older_wins_test extends ewh_test;
  ewh_port_watch watch;

  function new(ewh_env env);
    super.new(env);
    watch = new(env);
  endfunction

  virtual function void configure();
    cfg.max_retries = 100000;
  endfunction

  task start_watch();
    fork
      watch.run();
    join_none
  endtask

  task set_budget(int unsigned cycles);
    for (int c = 0; c < Cores; c++) apb_write(c, 12'h00C, 32'(cycles));
    cfg.budget = cycles;
  endtask

  task older_wins(int unsigned budget);
    set_modes(1, 0, 0);
    set_budget(budget);
  endtask

  function int worst_conflict_run();
    int worst = 0;
    for (int c = 0; c < Cores; c++)
    if (env.cores[c].conflict_run_max > worst) worst = env.cores[c].conflict_run_max;
    return worst;
  endfunction

  function void refusals_figure();
    figure("refusals given", real'(env.refusal.refusals_given), 1.0, 1);
  endfunction

  function int aborts_of(int core, int thread);
    int total = 0;
    for (int cause = 0; cause < 8; cause++) total += env.cores[core].thread_aborts[thread][cause];
    return total;
  endfunction

  function void expect_commits(int core, int thread, int expected, string role);
    if (env.cores[core].thread_commits[thread] != expected)
      env.error("test", $sformatf(
                "%s (core %0d thread %0d) committed %0d transactions, expected %0d",
                role,
                core,
                thread,
                env.cores[core].thread_commits[thread],
                expected
                ));
  endfunction

  function void expect_no_aborts(int core, int thread, string role);
    int total = aborts_of(core, thread);
    if (total != 0)
      env.error(
          "test", $sformatf(
          "%s (core %0d thread %0d) aborted %0d times, expected never", role, core, thread, total));
  endfunction

  // the n-th event of a kind of one thread, or Never
  function longint nth(watch_kind_e kind, int core, int thread, int index);
    ewh_port_event found[$];
    watch.select(kind, core, thread, found);
    if (index < found.size()) return found[index].cycle;
    return Never;
  endfunction

  function int episodes_of(int cache, ref ewh_refusal_episode found[$], input int requester = -1,
                           input line_addr_t line = '0, input bit any_line = 1);
    found.delete();
    foreach (env.refusal.episodes[i]) begin
      ewh_refusal_episode episode = env.refusal.episodes[i];
      if (episode.cache != cache) continue;
      if (requester >= 0 && 2 * int'(episode.requester.core) + int'(episode.requester.thread) !=
          requester)
        continue;
      if (!any_line && episode.line != line) continue;
      found.push_back(episode);
    end
    return found.size();
  endfunction
endclass

// per-thread counts at the edges of the fairness window
class ewh_thread_counts;
  int unsigned     commits;
  int unsigned     aborts          [8];
  longint unsigned aborted_cycles;
  int unsigned     given;
  int unsigned     received;
  int unsigned     refuse_received;
  int unsigned     held_begins;
  int unsigned     held_cycles;
  int unsigned     holds_drawn;
endclass

// eight threads increment 8 shared counters, one counter or all 8 per transaction
class test_fairness_older_wins extends ewh_older_wins_test;
  int unsigned             budget;
  bit                      every_counter;
  bit                      requester_wins;
  bit                      abort_bound_only;
  longint                  warmup;
  longint                  window;
  int unsigned             think_max                = 20;
  int unsigned             chunk                    = 8;
  paddr_t                  counters       [     8];
  logic             [63:0] start_values   [     8];
  ewh_thread_counts        opening        [Agents];
  ewh_thread_counts        closing        [Agents];

  function new(ewh_env env);
    super.new(env);
    if (!$value$plusargs("budget=%d", budget)) budget = 16;
    every_counter  = $test$plusargs("every_counter");
    requester_wins = $test$plusargs("requester_wins");
    abort_bound_only = $test$plusargs("abort_bound_only");
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 5000;
    if (!$value$plusargs("window=%d", window)) window = every_counter ? 200000 : 60000;
    for (int k = 0; k < 8; k++) counters[k] = line_address(2 * k, 2400) + 8 * (k % 2);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.latency_min = 2;
    cfg.latency_max = 10;
  endfunction

  function ewh_script program_of(int agent);
    ewh_script thread = script(agent);
    for (int i = 0; i < chunk; i++) begin
      thread.tx_begin();
      if (every_counter) begin
        int order[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
        order.shuffle();
        foreach (order[k]) thread.increment(counters[order[k]]);
      end else thread.increment(counters[$urandom_range(7)]);
      thread.tx_commit();
      thread.delay($urandom_range(think_max));
    end
    return thread;
  endfunction

  function ewh_thread_counts counts_of(int agent);
    ewh_thread_counts counts = new();
    ewh_core_driver   core = env.cores[agent/2];
    counts.commits = core.thread_commits[agent%2];
    foreach (counts.aborts[cause]) counts.aborts[cause] = core.thread_aborts[agent%2][cause];
    counts.aborted_cycles = core.aborted_cycles[agent%2];
    counts.given = env.refusal.given[agent];
    counts.received = env.refusal.received[agent];
    counts.refuse_received = env.refusal.refuse_received[agent];
    counts.held_begins = core.threads[agent%2].held_begins;
    counts.held_cycles = core.threads[agent%2].held_cycles;
    counts.holds_drawn = core.holds_drawn[agent%2];
    return counts;
  endfunction

  // keeps two programs queued on every thread, so that none runs dry in the window
  task feed_until(longint last);
    while (env.cycle < last && !env.stopped) begin
      for (int agent = 0; agent < Agents; agent++)
      if (env.cores[agent/2].threads[agent%2].programs.size() < 2) submit(program_of(agent));
      env.wait_cycles(16);
    end
  endtask

  function void report_threads();
    int unsigned low = '1, high = 0;
    for (int agent = 0; agent < Agents; agent++) begin
      ewh_thread_counts first = opening[agent], last = closing[agent];
      string causes = "";
      for (int cause = 1; cause < 8; cause++) begin
        abort_cause_e named = abort_cause_e'(cause);
        if (last.aborts[cause] != first.aborts[cause])
          causes = {
            causes, $sformatf(" %s %0d", named.name(), last.aborts[cause] - first.aborts[cause])
          };
      end
      if (causes == "") causes = " none";
      $display(
          "thread %0d (core %0d thread %0d): commits %0d, aborts%s, most conflict aborts of one transaction %0d, cycles in aborted attempts %0d, refusals given %0d received %0d, SnpRefuse received %0d, holds drawn %0d, BEGINs held %0d for %0d cycles",
          agent, agent / 2, agent % 2, last.commits - first.commits, causes,
          env.cores[agent/2].thread_conflict_run_max[agent%2],
          last.aborted_cycles - first.aborted_cycles, last.given - first.given,
          last.received - first.received, last.refuse_received - first.refuse_received,
          last.holds_drawn - first.holds_drawn, last.held_begins - first.held_begins,
          last.held_cycles - first.held_cycles);
      if (last.commits - first.commits < low) low = last.commits - first.commits;
      if (last.commits - first.commits > high) high = last.commits - first.commits;
    end
    env.note($sformatf(
             "%s, predictor %s (K %0d, cap %0d), %s, commits in %0d cycles after %0d of warm-up: lowest %0d, highest %0d",
             requester_wins ? "requester wins" : $sformatf(
                 "older wins budget %0d", budget
             ),
             cfg.predictor ? "on" : "off",
             cfg.backoff_limit,
             cfg.hold_cap,
             every_counter ? "all 8 counters per transaction" : "one counter per transaction",
             window,
             warmup,
             low,
             high
             ));
    // A window too short for the 200-commit floor checks the counters and the conflict-abort
    // bound only, and its commit ratio is printed without a target.
    if (abort_bound_only) begin
      measured("lowest over highest commit count", real'(low) / real'(high));
      return;
    end
    if (low < 200)
      env.error("test", $sformatf(
                "lowest thread committed %0d transactions in the window, fewer than the 200 the measurement needs",
                low
                ));
    if (requester_wins) measured("lowest over highest commit count", real'(low) / real'(high));
    else figure("lowest over highest commit count", real'(low) / real'(high), 0.8, 1);
  endfunction

  // per-thread begins, ends, holds and abort winners under +fairness_trace
  task trace_threads();
    thread_state_e state_seen[Agents];
    bit held_seen[Agents];
    int logged[Cores];
    forever begin
      @(env.cycle_done);
      if (env.reset_active) continue;
      for (int agent = 0; agent < Agents; agent++) begin
        ewh_core_driver  core = env.cores[agent/2];
        ewh_thread_state st = core.threads[agent%2];
        if (st.state == ThreadActive && state_seen[agent] != ThreadActive)
          $display("trace: %0d agent %0d begin age %0d", env.cycle, agent, st.age_time);
        if (st.state == ThreadIdle && state_seen[agent] == ThreadActive)
          $display("trace: %0d agent %0d commit unit %0d", env.cycle, agent, st.unit);
        if (held_seen[agent] && !st.held_last)
          $display("trace: %0d agent %0d held %0d", env.cycle, agent, st.held_span);
        state_seen[agent] = st.state;
        held_seen[agent]  = st.held_last;
      end
      for (int c = 0; c < Cores; c++)
      while (logged[c] < env.cores[c].abort_log.size()) begin
        ewh_abort_note note = env.cores[c].abort_log[logged[c]];
        int winner = -1;
        if (env.model.accesses.exists(note.line))
          for (int i = env.model.accesses[note.line].size() - 1; i >= 0 && winner < 0; i--) begin
            ewh_access_record access = env.model.accesses[note.line][i];
            if (access.tx != null && access.agent != 2 * c + note.thread) winner = access.agent;
          end
        $display("trace: %0d agent %0d abort %s run %0d winners %b bound %0d winner %0d",
                 note.cycle, 2 * c + note.thread, note.cause.name(), note.run, note.winners,
                 note.hold_bound, winner);
        logged[c]++;
      end
    end
  endtask

  // every counter ends at its start value plus the increments committed to it
  function void check_counters();
    int unsigned increments[8];
    foreach (env.model.committed[i]) begin
      foreach (env.model.committed[i].writes[w])
      for (int k = 0; k < 8; k++)
      if (env.model.committed[i].writes[w].chunk == chunk_of(counters[k])) increments[k]++;
    end
    for (int k = 0; k < 8; k++) begin
      logic [63:0] value = env.home.line_data(line_of(counters[k])) [64*counters[k][5:3]+:64];
      if (value != start_values[k] + 64'(increments[k]))
        env.error("test", $sformatf(
                  "counter %0d at %h holds %0d increments, %0d were committed",
                  k,
                  counters[k],
                  value - start_values[k],
                  increments[k]
                  ));
    end
    env.note($sformatf(
             "counters checked against %0d committed transactions", env.model.committed.size()));
  endfunction

  virtual task body();
    int worst;
    int unsigned hold_cap;
    int unsigned backoff_limit;
    for (int k = 0; k < 8; k++)
      start_values[k] = env.home.line_data(line_of(counters[k])) [64*counters[k][5:3]+:64];
    if (requester_wins) set_modes(0, 0, 0);
    else older_wins(budget);
    if ($value$plusargs("hold_cap=%d", hold_cap)) set_hold_cap(hold_cap);
    if ($value$plusargs("backoff_limit=%d", backoff_limit))
      set_predictor_fields(backoff_limit, cfg.fallback_run);
    if ($test$plusargs("fairness_trace"))
      fork
        trace_threads();
      join_none
    feed_until(env.cycle + warmup);
    for (int agent = 0; agent < Agents; agent++) opening[agent] = counts_of(agent);
    feed_until(env.cycle + window);
    for (int agent = 0; agent < Agents; agent++) closing[agent] = counts_of(agent);
    report_threads();
    run_programs(400000);
    finish();
    if (!env.stopped) check_counters();
    worst = worst_conflict_run();
    if (requester_wins) measured("conflict aborts of one transaction", real'(worst));
    else figure("conflict aborts of one transaction", real'(worst), 16.0, 0);
    env.note($sformatf(
             "refusal tracker: %0d local refusals (longest episode %0d cycles), %0d snoop takes",
             env.refusal.local_refusals,
             env.refusal.longest_local,
             env.refusal.remote_takes
             ));
    if (!requester_wins) refusals_figure();
  endtask
endclass

// an older holder that keeps aborting by conflict and reading the line again
// refuses a non-transactional store for at most the budget
class test_dr6_looping_holder extends ewh_older_wins_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    ewh_script holder = script(0);
    ewh_script disturber = script(4);
    ewh_script requester = script(2);
    paddr_t x = line_address(33, 2500);
    paddr_t y = line_address(34, 2500);
    longint start;
    older_wins(64);
    for (int i = 0; i < 30; i++) begin
      holder.tx_begin();
      holder.load(x);
      holder.load(y);
      holder.delay(120);
      holder.tx_commit();
      disturber.delay(90);
      disturber.store_random(y, 16'h0001);
      disturber.fence();
    end
    requester.delay(200);
    for (int i = 0; i < 8; i++) begin
      requester.store_random(x + 16, 16'h0010);
      requester.fence();
    end
    submit(holder);
    submit(disturber);
    submit(requester);
    start = env.cycle;
    while (!env.cores[1].threads[0].finished() && !env.stopped) env.wait_cycles(1);
    figure("cycles for 8 fenced stores against a looping older holder",
           real'(env.cycle - start - 200), 8.0 * (64 + 300), 0);
    run_programs(400000);
    finish();
    refusals_figure();
  endtask
endclass

// more refused requesters than tracker entries
class test_dr7_tracker_full extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.max_retries = 100000;
  endfunction

  virtual task body();
    ewh_script holder = script(0);
    set_modes(1, 0, 0);
    for (int i = 0; i < 6; i++) begin
      holder.tx_begin();
      for (int line = 0; line < 12; line++) holder.load(line_address(line * 3, 2600));
      holder.delay(400);
      holder.tx_commit();
    end
    submit(holder);
    for (int agent = 1; agent < Agents; agent++) begin
      ewh_script thread = script(agent);
      thread.delay(100);
      for (int i = 0; i < 12; i++) begin
        thread.tx_begin();
        thread.store_random(line_address(((agent + i) % 12) * 3, 2600), 16'h0001 << agent);
        thread.tx_commit();
        thread.delay($urandom_range(40));
      end
      submit(thread);
    end
    run_programs(400000);
    finish();
    env.note($sformatf(
             "snoop retries %0d, refusals %0d", env.home.snoop_retries, env.home.snoop_refusals));
    begin
      int worst = 0;
      for (int c = 0; c < Cores; c++)
      if (env.cores[c].conflict_run_max > worst) worst = env.cores[c].conflict_run_max;
      figure("conflict aborts of one transaction", real'(worst), 16.0, 0);
    end
  endtask
endclass

// the two threads of one core write one line in transactions, older-wins mode
class test_older_wins_same_core extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.max_retries = 100000;
  endfunction

  virtual task body();
    set_modes(1, 0, 0);
    for (int t = 0; t < 2; t++) begin
      ewh_script thread = script(t);
      for (int i = 0; i < 10; i++) begin
        thread.tx_begin();
        thread.store_random(line_address(44, 2700), 16'h0001 << t);
        thread.delay(5);
        thread.tx_commit();
      end
      submit(thread);
    end
    run_programs(20000);
    finish();
    figure("conflict aborts of one transaction", real'(env.cores[0].conflict_run_max), 16.0, 0);
  endtask
endclass

// a miss of the oldest transaction meets a younger transaction's entry of the
// same line on its own core while a holder of middle age refuses that entry
class test_dr8_cross_thread_merge extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.max_retries = 100000;
    cfg.latency_min = 2;
    cfg.latency_max = 8;
  endfunction

  virtual task body();
    ewh_script oldest = script(1);
    ewh_script youngest = script(0);
    ewh_script holder = script(2);
    set_modes(1, 0, 0);
    for (int i = 0; i < 8; i++) begin
      paddr_t line = line_address(66 + i, 2800);
      oldest.tx_begin();
      oldest.signal(10 * i);
      oldest.delay(60);
      oldest.load(line + 8);
      oldest.tx_commit();
      oldest.wait_for(10 * i + 3);
      holder.wait_for(10 * i);
      holder.tx_begin();
      holder.store_random(line, 16'h00FF);
      holder.signal(10 * i + 1);
      holder.delay(150);
      holder.tx_commit();
      holder.fence();
      youngest.wait_for(10 * i + 1);
      youngest.tx_begin();
      youngest.load(line + 16);
      youngest.tx_commit();
      youngest.signal(10 * i + 3);
    end
    submit(oldest);
    submit(youngest);
    submit(holder);
    run_programs(100000);
    finish();
    begin
      int worst = 0;
      for (int c = 0; c < Cores; c++)
      if (env.cores[c].conflict_run_max > worst) worst = env.cores[c].conflict_run_max;
      figure("conflict aborts of one transaction", real'(worst), 16.0, 0);
    end
    if (env.cores[0].thread_commits[1] != 8)
      env.error("test", $sformatf(
                "the oldest thread committed %0d of 8 transactions", env.cores[0].thread_commits[1]
                ));
  endtask
endclass

// an older holder against a non-transactional store: refused for the budget,
// then the holder aborts
class test_older_wins_budget_spent_plain extends ewh_older_wins_test;
  localparam int Rounds = 6;
  localparam int unsigned Budget = 64;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.latency_min = 2;
    cfg.latency_max = 8;
  endfunction

  virtual task body();
    ewh_script holder = script(0);
    ewh_script requester = script(2);
    start_watch();
    older_wins(Budget);
    for (int round = 0; round < Rounds; round++) begin
      paddr_t line = line_address(40 + round, 3000);
      holder.tx_begin();
      holder.load(line);
      holder.signal(10 * round);
      holder.delay(600);
      holder.tx_commit();
      requester.wait_for(10 * round);
      requester.delay(20);
      requester.store_random(line + 16, 16'h00FF);
      requester.fence();
    end
    submit(holder);
    submit(requester);
    run_programs(100000);
    finish();
    refusals_figure();
    expect_commits(0, 0, Rounds, "holder");
    for (int round = 0; round < Rounds; round++) begin
      line_addr_t line = line_of(line_address(40 + round, 3000));
      ewh_refusal_episode found[$];
      ewh_port_event aborted = watch.first_on(WatchAbort, 0, 0, line);
      if (aborted == null || aborted.cause != CauseConflict)
        env.error("test", $sformatf("the holder was not aborted by conflict on line %h", line));
      if (episodes_of(0, found, 2, line, 0) == 0) begin
        env.error("test", $sformatf("the store to line %h was never refused", line));
        continue;
      end
      if (found[0].answered - found[0].first < longint'(Budget) - 16 - found[0].held)
        env.error("test", $sformatf(
                  "the store to line %h was answered %0d cycles after its first refusal, budget %0d",
                  line,
                  found[0].answered - found[0].first,
                  Budget
                  ));
    end
  endtask
endclass

// an older holder against a younger transactional store: refused for the
// budget, then SnpRefuse and Cancel, and the requester aborts
class test_older_wins_budget_spent_tx extends ewh_older_wins_test;
  localparam int Rounds = 4;
  localparam int unsigned Budget = 64;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.latency_min = 2;
    cfg.latency_max = 8;
  endfunction

  virtual task body();
    ewh_script holder = script(0);
    ewh_script requester = script(2);
    start_watch();
    older_wins(Budget);
    for (int round = 0; round < Rounds; round++) begin
      paddr_t line = line_address(50 + round, 3100);
      holder.tx_begin();
      holder.load(line);
      holder.signal(10 * round);
      holder.delay(600);
      holder.tx_commit();
      requester.wait_for(10 * round);
      requester.delay(20);
      requester.tx_begin();
      requester.store_random(line + 16, 16'hFF00);
      requester.tx_commit();
    end
    submit(holder);
    submit(requester);
    run_programs(100000);
    finish();
    refusals_figure();
    figure("conflict aborts of one transaction", real'(worst_conflict_run()), 16.0, 0);
    expect_commits(0, 0, Rounds, "holder");
    expect_no_aborts(0, 0, "holder");
    expect_commits(1, 0, Rounds, "requester");
    if (env.home.cancels_sent < Rounds)
      env.error("test", $sformatf(
                "%0d Cancel sent, expected at least %0d", env.home.cancels_sent, Rounds));
    for (int round = 0; round < Rounds; round++) begin
      line_addr_t line = line_of(line_address(50 + round, 3100));
      ewh_refusal_episode found[$];
      ewh_port_event aborted = watch.first_on(WatchAbort, 1, 0, line);
      bit refused = 0;
      if (aborted == null || aborted.cause != CauseConflict)
        env.error("test", $sformatf("the requester was not aborted by conflict on line %h", line));
      void'(episodes_of(0, found, 2, line, 0));
      foreach (found[i]) if (found[i].answer == RspSnpRefuse) refused = 1;
      if (!refused)
        env.error("test", $sformatf(
                  "no refusal of the requester on line %h ended with SnpRefuse", line));
    end
  endtask
endclass

// a requester older than the holder wins at once and is never refused
class test_older_wins_requester_older extends ewh_older_wins_test;
  localparam int Rounds = 6;
  localparam int unsigned Budget = 1024;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    ewh_script holder = script(0);
    ewh_script requester = script(2);
    ewh_refusal_episode found[$];
    start_watch();
    older_wins(Budget);
    for (int round = 0; round < Rounds; round++) begin
      paddr_t line = line_address(60 + round, 3200);
      requester.tx_begin();
      requester.signal(10 * round);
      requester.wait_for(10 * round + 1);
      requester.delay(10);
      requester.store_random(line + 16, 16'h0F0F);
      requester.tx_commit();
      holder.wait_for(10 * round);
      holder.delay(10);
      holder.tx_begin();
      holder.load(line);
      holder.signal(10 * round + 1);
      holder.delay(400);
      holder.tx_commit();
    end
    submit(holder);
    submit(requester);
    run_programs(100000);
    finish();
    expect_commits(0, 0, Rounds, "holder");
    expect_commits(1, 0, Rounds, "requester");
    expect_no_aborts(1, 0, "requester");
    if (episodes_of(0, found, 2) != 0)
      env.error("test", $sformatf(
                "the older requester was refused by the holder's cache from cycle %0d on line %h",
                found[0].first,
                found[0].line
                ));
    for (int round = 0; round < Rounds; round++) begin
      line_addr_t line = line_of(line_address(60 + round, 3200));
      ewh_port_event stored = watch.first_on(WatchStore, 1, 0, line);
      ewh_port_event aborted = watch.first_on(WatchAbort, 0, 0, line);
      if (aborted == null || aborted.cause != CauseConflict) begin
        env.error("test", $sformatf("the holder was not aborted by conflict on line %h", line));
        continue;
      end
      // a quarter of the budget separates an abort at once from one after refusals
      if (stored != null && aborted.cycle - stored.cycle > longint'(Budget / 4))
        env.error("test", $sformatf(
                  "the holder aborted %0d cycles after the older store to line %h was accepted",
                  aborted.cycle - stored.cycle,
                  line
                  ));
      if (nth(WatchCommit, 1, 0, round) > nth(WatchCommit, 0, 0, round))
        env.error("test", $sformatf(
                  "the holder committed before the older requester in round %0d", round));
    end
  endtask
endclass

// the holder aborts by conflict on another line and reads the line again
// while a store to it is refused, which does not restart that store's budget
class test_older_wins_holder_rereads extends ewh_older_wins_test;
  localparam int Rounds = 8;
  localparam int unsigned Budget = 64;

  function new(ewh_env env);
    super.new(env);
  endfunction

  // retried snoops come back later than the holder can read the line again
  virtual function void configure();
    super.configure();
    cfg.latency_min = 6;
    cfg.latency_max = 12;
    cfg.retry_delay_max = 40;
  endfunction

  virtual task body();
    ewh_script holder = script(0);
    ewh_script requester = script(2);
    ewh_script disturber = script(4);
    ewh_refusal_episode found[$];
    ewh_port_event aborts[$];
    int met = 0;
    start_watch();
    older_wins(Budget);
    for (int round = 0; round < Rounds; round++) begin
      paddr_t x = line_address(70 + round, 3300);
      paddr_t y = line_address(90 + round, 3300);
      holder.tx_begin();
      holder.load(x);
      holder.load(y);
      holder.signal(10 * round);
      holder.delay(300);
      holder.tx_commit();
      disturber.wait_for(10 * round);
      disturber.delay(10);
      disturber.store_random(y, 16'h0001);
      disturber.fence();
      requester.wait_for(10 * round);
      requester.delay(40);
      requester.store_random(x + 32, 16'h0100);
      requester.fence();
    end
    submit(holder);
    submit(requester);
    submit(disturber);
    run_programs(100000);
    finish();
    refusals_figure();
    expect_commits(0, 0, Rounds, "holder");
    watch.select(WatchAbort, 0, 0, aborts);
    void'(episodes_of(0, found, 2));
    foreach (found[i]) begin
      bit inside_window = 0;
      foreach (aborts[j])
      if (aborts[j].cycle > found[i].first && aborts[j].cycle < found[i].answered)
        inside_window = 1;
      if (inside_window) met++;
    end
    env.note($sformatf(
             "refused stores with a holder abort inside the refusal: %0d of %0d", met, found.size()
             ));
    if (met == 0) env.error("test", "the holder never aborted while the store was refused");
  endtask
endclass

// with more refused requesters than tracker entries the ninth is handled as
// if its budget were spent, and a transactional one is answered SnpRefuse
class test_older_wins_tracker_full extends ewh_older_wins_test;
  localparam int Rounds = 3;
  localparam int unsigned Budget = 1024;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.latency_min = 2;
    cfg.latency_max = 8;
  endfunction

  function paddr_t shared_line(int round, int index);
    return line_address(index * 3 + 1, 3400 + round);
  endfunction

  virtual task body();
    ewh_script holder = script(0);
    start_watch();
    older_wins(Budget);
    for (int round = 0; round < Rounds; round++) begin
      // own every line before the readers start, so that no reader holds one
      // when the holder asks for it
      for (int i = 0; i < 12; i++) holder.store_random(shared_line(round, i), 16'h0F00);
      holder.fence();
      holder.tx_begin();
      for (int i = 0; i < 12; i++) holder.store_random(shared_line(round, i), 16'h000F);
      holder.signal(10 * round);
      holder.delay(400);
      holder.tx_commit();
      holder.fence();
    end
    submit(holder);
    for (int agent = 2; agent < Agents; agent++) begin
      ewh_script reader = script(agent);
      for (int round = 0; round < Rounds; round++) begin
        reader.wait_for(10 * round);
        reader.delay(20 + agent);
        reader.tx_begin();
        for (int j = 0; j < 3; j++) reader.load(shared_line(round, (agent * 3 + j) % 12) + 32);
        reader.tx_commit();
      end
      submit(reader);
    end
    run_programs(200000);
    finish();
    refusals_figure();
    expect_commits(0, 0, Rounds, "holder");
    expect_no_aborts(0, 0, "holder");
    for (int round = 0; round < Rounds; round++) begin
      longint round_start = round == 0 ? 0 : nth(WatchCommit, 0, 0, round - 1);
      longint holder_commit = nth(WatchCommit, 0, 0, round);
      int early = 0;
      int most = 0;
      foreach (env.refusal.refused_at[0][i])
      if (env.refusal.refused_at[0][i] > round_start && env.refusal.refused_at[0][i] < holder_commit)
        early++;
      foreach (env.refusal.episodes[i]) begin
        ewh_refusal_episode episode = env.refusal.episodes[i];
        int open_now = 0;
        if (episode.cache != 0 || episode.first <= round_start || episode.first >= holder_commit)
          continue;
        foreach (env.refusal.episodes[j]) begin
          ewh_refusal_episode other = env.refusal.episodes[j];
          if (other.cache == 0 && other.first > round_start && other.first <= episode.first &&
              other.answered > episode.first)
            open_now++;
        end
        if (open_now > most) most = open_now;
      end
      if (most > 8)
        foreach (env.refusal.episodes[i]) begin
          ewh_refusal_episode episode = env.refusal.episodes[i];
          if (episode.cache != 0 || episode.first <= round_start || episode.first >= holder_commit)
            continue;
          env.note($sformatf(
                   "  core %0d thread %0d line %h refused from cycle %0d to %0d, answered %s in cycle %0d",
                   episode.requester.core,
                   episode.requester.thread,
                   episode.line,
                   episode.first,
                   episode.last,
                   episode.answer.name(),
                   episode.answered
                   ));
        end
      env.note($sformatf(
               "round %0d: SnpRefuse before the holder's commit %0d, most refused at once %0d",
               round,
               early,
               most
               ));
      if (early == 0)
        env.error(
            "test", $sformatf(
            "round %0d: no requester was answered SnpRefuse before the holder committed", round));
      if (most > 8)
        env.error("test", $sformatf(
                  "round %0d: %0d requesters refused at once with 8 tracker entries", round, most));
    end
  endtask
endclass

// the younger thread of one core loads a line in the older thread's write set
// and replays until that transaction has committed
class test_older_wins_local_load extends ewh_older_wins_test;
  localparam int Rounds = 6;
  localparam int unsigned Budget = 1024;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    ewh_script holder = script(0);
    ewh_script reader = script(1);
    start_watch();
    older_wins(Budget);
    for (int round = 0; round < Rounds; round++) begin
      paddr_t line = line_address(80 + round, 3500);
      holder.tx_begin();
      holder.store_random(line, 16'h00FF);
      holder.signal(10 * round);
      holder.delay(300);
      holder.tx_commit();
      holder.fence();
      reader.wait_for(10 * round);
      reader.delay(80);
      reader.tx_begin();
      reader.load(line + 8);
      reader.tx_commit();
    end
    submit(holder);
    submit(reader);
    run_programs(100000);
    finish();
    expect_commits(0, 0, Rounds, "holder");
    expect_no_aborts(0, 0, "holder");
    expect_commits(0, 1, Rounds, "reader");
    expect_no_aborts(0, 1, "reader");
    for (int round = 0; round < Rounds; round++) begin
      longint round_start = round == 0 ? 0 : nth(WatchCommit, 0, 0, round - 1);
      longint holder_commit = nth(WatchCommit, 0, 0, round);
      int replays = watch.count(WatchReplay, 0, 1, round_start, holder_commit);
      if (replays == 0)
        env.error("test", $sformatf("round %0d: the reader's load was never replayed", round));
      if (nth(WatchCommit, 0, 1, round) < holder_commit)
        env.error("test", $sformatf("round %0d: the reader committed before the holder", round));
    end
  endtask
endclass

// a non-transactional store of the other thread to a line in the older
// thread's read set waits for the budget, then the holder aborts
class test_older_wins_local_store extends ewh_older_wins_test;
  localparam int Rounds = 6;
  localparam int unsigned Budget = 64;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    ewh_script holder = script(0);
    ewh_script writer = script(1);
    start_watch();
    older_wins(Budget);
    for (int round = 0; round < Rounds; round++) begin
      paddr_t line = line_address(100 + round, 3500);
      holder.tx_begin();
      holder.load(line);
      holder.signal(10 * round);
      holder.delay(400);
      holder.tx_commit();
      writer.wait_for(10 * round);
      writer.delay(20);
      writer.store_random(line + 16, 16'h0FF0);
      writer.fence();
    end
    submit(holder);
    submit(writer);
    run_programs(100000);
    finish();
    expect_commits(0, 0, Rounds, "holder");
    for (int round = 0; round < Rounds; round++) begin
      line_addr_t line = line_of(line_address(100 + round, 3500));
      ewh_port_event stored = watch.first_on(WatchStore, 0, 1, line);
      ewh_port_event aborted;
      if (stored == null) begin
        env.error("test", $sformatf("round %0d: the store was never accepted", round));
        continue;
      end
      aborted = watch.first_on(WatchAbort, 0, 0, line, stored.cycle);
      if (aborted == null || aborted.cause != CauseConflict) begin
        env.error("test", $sformatf("the holder was not aborted by conflict on line %h", line));
        continue;
      end
      if (aborted.cycle < stored.cycle + longint'(Budget))
        env.error("test", $sformatf(
                  "the holder aborted %0d cycles after the store to line %h, budget %0d",
                  aborted.cycle - stored.cycle,
                  line,
                  Budget
                  ));
    end
  endtask
endclass

// a transactional ReadUnique fill of the younger thread that installs after
// the older thread has read the line aborts the younger thread, not the holder
class test_older_wins_local_fill extends ewh_older_wins_test;
  localparam int Rounds = 4;
  localparam int unsigned Budget = 1024;

  function new(ewh_env env);
    super.new(env);
  endfunction

  // slow fills leave time for the older thread's read between request and fill
  virtual function void configure();
    super.configure();
    cfg.latency_min = 2;
    cfg.latency_max = 6;
    cfg.fill_delay  = 150;
  endfunction

  virtual task body();
    ewh_script sharer = script(2);
    ewh_script holder = script(0);
    ewh_script writer = script(1);
    start_watch();
    older_wins(Budget);
    for (int round = 0; round < Rounds; round++) begin
      paddr_t line = line_address(110 + round, 3600);
      sharer.load(line);
      sharer.fence();
      sharer.signal(10 * round);
      holder.wait_for(10 * round);
      holder.load(line);
      holder.fence();
      holder.tx_begin();
      holder.signal(10 * round + 1);
      holder.wait_for(10 * round + 2);
      holder.delay(30);
      holder.load(line + 8);
      holder.delay(400);
      holder.tx_commit();
      writer.wait_for(10 * round + 1);
      writer.delay(5);
      writer.tx_begin();
      writer.store_random(line + 16, 16'hF00F);
      writer.signal(10 * round + 2);
      writer.tx_commit();
      writer.fence();
      sharer.wait_for(10 * round + 3);
      writer.signal(10 * round + 3);
    end
    submit(sharer);
    submit(holder);
    submit(writer);
    run_programs(100000);
    finish();
    expect_commits(0, 0, Rounds, "holder");
    expect_no_aborts(0, 0, "holder");
    expect_commits(0, 1, Rounds, "writer");
    for (int round = 0; round < Rounds; round++) begin
      line_addr_t line = line_of(line_address(110 + round, 3600));
      ewh_port_event request = null;
      ewh_port_event fill;
      ewh_port_event read;
      ewh_port_event aborted;
      ewh_port_event requests[$];
      watch.select(WatchRequest, 0, 1, requests);
      foreach (requests[i])
      if (request == null && requests[i].line == line && requests[i].tx) request = requests[i];
      if (request == null) begin
        env.error("test", $sformatf("round %0d: no transactional request of line %h", round, line));
        continue;
      end
      fill = watch.first_on(WatchFill, 0, -1, line, request.cycle);
      read = watch.first_on(WatchLoad, 0, 0, line, request.cycle);
      if (fill == null || read == null || read.cycle > fill.cycle) begin
        env.error("test", $sformatf(
                  "round %0d: the older thread did not read line %h between the request and the fill",
                  round,
                  line
                  ));
        continue;
      end
      aborted = watch.first_on(WatchAbort, 0, 1, line);
      if (aborted == null || aborted.cause != CauseConflict) begin
        env.error(
            "test", $sformatf(
            "round %0d: the younger writer was not aborted by conflict on line %h", round, line));
        continue;
      end
      if (aborted.cycle < fill.cycle)
        env.error("test", $sformatf(
                  "round %0d: the writer aborted in cycle %0d, before the fill of its request from cycle %0d",
                  round,
                  aborted.cycle,
                  request.cycle
                  ));
    end
  endtask
endclass

// requester-wins traffic, a CONTROL write with every thread outside
// transactions, then the same traffic in older-wins mode
class test_older_wins_policy_change extends ewh_older_wins_test;
  localparam int Rounds = 3;
  localparam int unsigned Budget = 1024;

  function new(ewh_env env);
    super.new(env);
  endfunction

  function void phase(int first_flag, int tag);
    ewh_script holder = script(0);
    ewh_script requester = script(2);
    for (int round = 0; round < Rounds; round++) begin
      paddr_t line = line_address(120 + round, tag);
      holder.tx_begin();
      holder.load(line);
      holder.signal(first_flag + round);
      holder.delay(300);
      holder.tx_commit();
      requester.wait_for(first_flag + round);
      requester.delay(20);
      requester.tx_begin();
      requester.store_random(line + 16, 16'h3C3C);
      requester.tx_commit();
    end
    submit(holder);
    submit(requester);
  endfunction

  virtual task body();
    int holder_aborts;
    start_watch();
    phase(0, 3700);
    run_programs(100000);
    env.wait_quiet(50000);
    if (env.refusal.refusals_given != 0)
      env.error("test", $sformatf("%0d refusals under requester-wins", env.refusal.refusals_given));
    for (int round = 0; round < Rounds; round++) begin
      ewh_port_event aborted = watch.first_on(
          WatchAbort, 0, 0, line_of(line_address(120 + round, 3700))
      );
      if (aborted == null || aborted.cause != CauseConflict)
        env.error("test", $sformatf("requester-wins round %0d: the holder was not aborted", round));
    end
    holder_aborts = aborts_of(0, 0);

    older_wins(Budget);
    for (int c = 0; c < Cores; c++) env.apb[c].read_expect(12'h008, 32'h1);
    phase(100, 3800);
    run_programs(100000);
    finish();
    refusals_figure();
    expect_commits(0, 0, 2 * Rounds, "holder");
    expect_commits(1, 0, 2 * Rounds, "requester");
    if (aborts_of(0, 0) != holder_aborts)
      env.error("test", $sformatf(
                "older-wins: the older holder aborted %0d times", aborts_of(0, 0) - holder_aborts));
    for (int round = Rounds; round < 2 * Rounds; round++)
      if (nth(WatchCommit, 1, 0, round) < nth(WatchCommit, 0, 0, round))
        env.error("test", $sformatf(
                  "older-wins round %0d: the younger requester committed before the holder",
                  round - Rounds
                  ));
  endtask
endclass

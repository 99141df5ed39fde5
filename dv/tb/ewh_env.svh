class ewh_refusal_episode;
  int              cache;
  age_t            requester;
  line_addr_t      line;
  bit              transactional;
  longint          first;
  longint          last;
  longint          answered       = Never;
  fab_rsp_out_op_e answer;
  int              retries;
  longint          held_at_first;
  longint          held;
  bit              reported;
endclass

typedef enum int {
  TrackerTake,
  TrackerRelease,
  TrackerCommit,
  TrackerAbort
} tracker_event_e;

class ewh_tracker_event;
  tracker_event_e   kind;
  int               cache;
  longint           cycle;
  int               port;
  refuse_query_t    query;
  bit         [1:0] holders;
  int               thread;
endclass

// one refusal tracker entry as the ports show it
class ewh_tracker_entry;
  age_t           requester;
  line_addr_t     line;
  longint         first;
  longint         last;
  bit       [1:0] holders;
  int             refusals;
  bit             reported;
endclass

class ewh_snoop_answer;
  int           cache;
  fab_snp_t     msg;
  fab_rsp_out_t rsp;
  longint       accepted;
  longint       cycle;
endclass

class ewh_drain_span;
  longint first;
  longint last   = Never;
endclass

class ewh_refusal_monitor;
  ewh_env             env;
  ewh_tb_cfg          cfg;

  fab_snp_t           snoop_msg           [Cores][int];
  longint             snoop_accepted      [Cores][int];
  longint             held_total          [Cores];
  ewh_snoop_answer    judging             [    $];
  ewh_refusal_episode open                [Cores][string];
  ewh_refusal_episode episodes            [    $];

  // drains of committed transactions
  longint             commit_cycle        [Cores]         [          2];
  bit                 empty_seen          [Cores]         [          2][longint];
  ewh_drain_span      drains              [Cores]         [          2]          [$];

  // ownership history per line, for the write-set invariant
  line_addr_t         read_lines          [Cores][int];
  longint             owned_at            [Cores]         [line_addr_t]          [$];
  longint             lost_at             [Cores]         [line_addr_t]          [$];

  longint unsigned    refusals_given;
  longint unsigned    drain_retries;
  longint unsigned    refuse_answers;
  longint             refused_at          [Cores]         [          $];
  longint unsigned    write_lines_checked;

  // refusal tracker ports
  virtual ewh_tracker_if tracker             [Cores];
  refuse_query_t         query_seen          [Cores]         [TrackerPorts][longint];
  ewh_tracker_event      tracker_events      [    $];
  ewh_tracker_entry      entries             [Cores][string];
  longint                freed_at            [Cores][string];
  longint unsigned       local_refusals;
  longint unsigned       remote_takes;
  longint                longest_local;
  int unsigned           given               [Agents];
  int unsigned           received            [Agents];
  int unsigned           refuse_received     [Agents];

  function new(ewh_env env);
    this.env = env;
    this.cfg = env.cfg;
  endfunction

  function void reset();
    for (int c = 0; c < Cores; c++) begin
      snoop_msg[c].delete();
      snoop_accepted[c].delete();
      open[c].delete();
      refused_at[c].delete();
      entries[c].delete();
      freed_at[c].delete();
      for (int p = 0; p < TrackerPorts; p++) query_seen[c][p].delete();
      read_lines[c].delete();
      owned_at[c].delete();
      lost_at[c].delete();
      for (int t = 0; t < 2; t++) begin
        commit_cycle[c][t] = -1;
        empty_seen[c][t].delete();
        drains[c][t].delete();
      end
    end
    judging.delete();
    tracker_events.delete();
  endfunction

  function string key(age_t requester, line_addr_t line);
    return $sformatf("%0d.%0d.%h", requester.core, requester.thread, line);
  endfunction

  function void sample (longint now);
    for (int c = 0; c < Cores; c++) begin
      virtual ewh_fabric_if fabric = env.home.vif[c];
      virtual ewh_core_if   core = env.cores[c].vif;

      if (fabric.snp_valid && fabric.snp_ready) begin
        snoop_msg[c][int'(fabric.snp.id)] = fabric.snp;
        snoop_accepted[c][int'(fabric.snp.id)] = now;
      end
      if (fabric.rsp_out_valid && !fabric.rsp_out_ready) held_total[c]++;
      if (fabric.rsp_out_valid && fabric.rsp_out_ready && fabric.rsp_out.op != RspCompAck &&
          snoop_msg[c].exists(
              int'(fabric.rsp_out.id)
          )) begin
        ewh_snoop_answer answer = new();
        answer.cache = c;
        answer.msg = snoop_msg[c][int'(fabric.rsp_out.id)];
        answer.rsp = fabric.rsp_out;
        answer.accepted = snoop_accepted[c][int'(fabric.rsp_out.id)];
        answer.cycle = now;
        judging.push_back(answer);
        if (!(fabric.rsp_out.op inside {RspSnpRetry, RspSnpRefuse})) begin
          lost_at[c][answer.msg.line].push_back(now);
          if (lost_at[c][answer.msg.line].size() > 8)
            void'(lost_at[c][answer.msg.line].pop_front());
        end
      end

      // fills that grant ownership
      if (fabric.req_valid && fabric.req_ready && fabric.req.op inside {ReqReadShared, ReqReadUnique})
        read_lines[c][int'(fabric.req.txn)] = line_of(fabric.req.addr);
      if (fabric.dat_in_valid && fabric.dat_in_ready && fabric.dat_in.grant == MesiE &&
          read_lines[c].exists(
              int'(fabric.dat_in.txn)
          )) begin
        line_addr_t line = read_lines[c][int'(fabric.dat_in.txn)];
        owned_at[c][line].push_back(now);
        if (owned_at[c][line].size() > 8) void'(owned_at[c][line].pop_front());
      end

      // committed drains
      for (int t = 0; t < 2; t++) begin
        empty_seen[c][t][now] = core.store_buffer_empty[t];
        if (empty_seen[c][t].exists(now - 16)) empty_seen[c][t].delete(now - 16);
        if (drains[c][t].size() > 0 && drains[c][t][$].last == Never && core.store_buffer_empty[t])
          drains[c][t][$].last = now;
      end
      if (core.tx_cmd_valid && core.tx_cmd_ready[core.tx_cmd.thread] && core.tx_cmd.op == TxCommit)
        commit_cycle[c][core.tx_cmd.thread] = now;
      for (int t = 0; t < 2; t++) begin
        if (core.tx_rsp_valid[t] && core.tx_rsp[t].op == RspCommit &&
            core.tx_rsp[t].result == TxOk && core.tx_rsp[t].depth == 0 && commit_cycle[c][t] >= 0)
        begin
          commit_seen(c, t, commit_cycle[c][t], now);
          // the holder's commit pulse comes the cycle after the COMMIT is accepted, and a
          // take one cycle later still is freed with it so that no false episode is kept
          add_event(TrackerCommit, c, commit_cycle[c][t] + 2, t);
        end
        if (core.tx_rsp_valid[t] && core.tx_rsp[t].result == TxAborted)
          add_event(TrackerAbort, c, now - 1, t);
      end
      if (tracker[c] != null) sample_tracker(c, now);
    end

    while (tracker_events.size() > 0 && tracker_events[0].cycle + 8 <= now)
    tracker_event(tracker_events.pop_front());
    while (judging.size() > 0 && judging[0].cycle + 12 <= now) judge(judging.pop_front());
  endfunction

  // refusal tracker

  function string entry_key(age_t requester, line_addr_t line);
    return $sformatf("%0d.%0d.%h", requester.core, requester.thread, line);
  endfunction

  // events kept in cycle order, takes ahead of frees of the same cycle
  function void add_event(tracker_event_e kind, int c, longint cycle, int thread = 0,
                          int port = 0, refuse_query_t query = '0, bit [1:0] holders = '0);
    ewh_tracker_event event_seen = new();
    int at = tracker_events.size();
    event_seen.kind = kind;
    event_seen.cache = c;
    event_seen.cycle = cycle;
    event_seen.thread = thread;
    event_seen.port = port;
    event_seen.query = query;
    event_seen.holders = holders;
    while (at > 0 && (tracker_events[at-1].cycle > cycle ||
                      (tracker_events[at-1].cycle == cycle && tracker_events[at-1].kind > kind)))
    at--;
    tracker_events.insert(at, event_seen);
  endfunction

  function void sample_tracker(int c, longint now);
    virtual ewh_tracker_if ports = tracker[c];
    for (int p = 0; p < TrackerPorts; p++) begin
      query_seen[c][p][now] = ports.query[p];
      if (query_seen[c][p].exists(now - 3)) query_seen[c][p].delete(now - 3);
      if (ports.freed[p].valid) add_event(TrackerRelease, c, now, 0, p, ports.freed[p]);
      if (!ports.take[p]) continue;
      if (p > 0) begin
        refuse_query_t query = query_seen[c][p].exists(now - 1) ? query_seen[c][p][now-1] : '0;
        if (!query.valid) begin
          env.error($sformatf("core %0d refusal tracker", c), $sformatf(
                    "take on port %0d without a query in the cycle before", p));
          continue;
        end
        add_event(TrackerTake, c, now, 0, p, query, 2'b01 << query.holder);
      end else begin
        // the snoop unit's take leaves from a flop after its decision, so its key is that of
        // the query two cycles back even when the next snoop queries in between
        refuse_query_t query = query_seen[c][0].exists(now - 2) ? query_seen[c][0][now-2] : '0;
        if (!query.valid) begin
          env.error($sformatf("core %0d refusal tracker", c),
                    "snoop take without a query two cycles before");
          continue;
        end
        add_event(TrackerTake, c, now, 0, 0, query, ports.snoop_refused_by);
      end
    end
  endfunction

  function void free_entry(int c, string id, longint cycle);
    entries[c].delete(id);
    freed_at[c][id] = cycle;
  endfunction

  function void tracker_event(ewh_tracker_event event_seen);
    int c = event_seen.cache;
    string unit = $sformatf("core %0d refusal monitor", c);
    string freed[$];
    case (event_seen.kind)
      TrackerTake: begin
        refuse_query_t query = event_seen.query;
        string id = entry_key(query.requester, query.line);
        int requester = 2 * int'(query.requester.core) + int'(query.requester.thread);
        ewh_tracker_entry entry;
        if (int'(query.requester.core) >= Cores) return;
        received[requester]++;
        for (int t = 0; t < 2; t++) if (event_seen.holders[t]) given[2*c+t]++;
        if (event_seen.port > 0) local_refusals++;
        else remote_takes++;
        if (!entries[c].exists(id)) begin
          entry = new();
          entry.requester = query.requester;
          entry.line = query.line;
          entry.first = event_seen.cycle;
          entries[c][id] = entry;
        end
        entry = entries[c][id];
        entry.last = event_seen.cycle;
        entry.refusals++;
        entry.holders |= event_seen.holders;
        if (event_seen.port > 0 && entry.last - entry.first > longest_local)
          longest_local = entry.last - entry.first;
        if (entry.last - entry.first > longint'(cfg.budget) + 2 && !entry.reported) begin
          entry.reported = 1;
          env.error(unit, $sformatf(
                    "%s refusal of core %0d thread %0d on line %h in cycle %0d, %0d cycles after its first in cycle %0d with budget %0d",
                    event_seen.port > 0 ? "local" : "remote",
                    query.requester.core,
                    query.requester.thread,
                    query.line,
                    entry.last,
                    entry.last - entry.first,
                    entry.first,
                    cfg.budget
                    ));
        end
      end
      TrackerRelease: begin
        string id = entry_key(event_seen.query.requester, event_seen.query.line);
        if (entries[c].exists(id)) free_entry(c, id, event_seen.cycle);
      end
      TrackerCommit: begin
        foreach (entries[c][id]) begin
          ewh_tracker_entry entry = entries[c][id];
          entry.holders[event_seen.thread] = 0;
          if (entry.holders == 0) freed.push_back(id);
        end
      end
      TrackerAbort: begin
        // a local transactional requester gives up its entry when it aborts
        foreach (entries[c][id])
        if (int'(entries[c][id].requester.core) == c &&
            int'(entries[c][id].requester.thread) == event_seen.thread)
          freed.push_back(id);
      end
      default: ;
    endcase
    foreach (freed[i]) free_entry(c, freed[i], event_seen.cycle);
  endfunction

  // the drain runs from the commit point until the store buffer is seen empty
  function void commit_seen(int c, int t, longint commit, longint now);
    ewh_drain_span span = new();
    span.first = commit;
    for (longint cycle = commit; cycle <= now; cycle++) begin
      if (empty_seen[c][t].exists(cycle) && empty_seen[c][t][cycle]) begin
        span.last = cycle;
        break;
      end
    end
    drains[c][t].push_back(span);
    if (drains[c][t].size() > 8) void'(drains[c][t].pop_front());
    check_write_set(c, t, commit);
  endfunction

  function bit draining(int c, longint first, longint last);
    for (int t = 0; t < 2; t++)
    foreach (drains[c][t][i])
    if (drains[c][t][i].first <= last && drains[c][t][i].last >= first) return 1;
    return 0;
  endfunction

  function void judge(ewh_snoop_answer answer);
    int c = answer.cache;
    string unit = $sformatf("core %0d refusal monitor", c);
    string id = key(answer.msg.age, answer.msg.line);
    if (int'(answer.msg.age.core) >= Cores) return;

    if (answer.rsp.op == RspSnpRetry) begin
      ewh_refusal_episode episode;
      longint allowed;
      // a snoop that meets a tag error is retried and uses no budget
      if (env.tag_flips != null &&
          env.tag_flips.excuses_retry(c, answer.msg.line, answer.accepted, answer.cycle))
        return;
      if (draining(c, answer.accepted, answer.cycle)) begin
        drain_retries++;
        return;
      end
      refusals_given++;
      // the commit of every holder frees the entry, and a snoop accepted after it
      // starts a new budget. A retry of a snoop accepted before the free and
      // answered after it may belong to either budget and is not timed.
      if (open[c].exists(id) && freed_at[c].exists(id) && freed_at[c][id] > open[c][id].first)
      begin
        if (freed_at[c][id] > answer.accepted) return;
        open[c][id].answered = freed_at[c][id];
        open[c].delete(id);
      end
      if (!cfg.older_wins) begin
        env.error(unit, $sformatf(
                  "SnpRetry of line %h to core %0d thread %0d outside a committed drain under requester-wins",
                  answer.msg.line,
                  answer.msg.age.core,
                  answer.msg.age.thread
                  ));
        return;
      end
      if (!open[c].exists(id)) begin
        episode = new();
        episode.cache = c;
        episode.requester = answer.msg.age;
        episode.line = answer.msg.line;
        episode.transactional = answer.msg.tx;
        episode.first = answer.cycle;
        episode.held_at_first = held_total[c];
        open[c][id] = episode;
        episodes.push_back(episode);
      end
      episode = open[c][id];
      episode.last = answer.cycle;
      episode.retries++;
      episode.held = held_total[c] - episode.held_at_first;
      allowed = longint'(cfg.budget) + 16 + episode.held;
      if (episode.last - episode.first > allowed && !episode.reported) begin
        episode.reported = 1;
        env.error(unit, $sformatf(
                  "core %0d thread %0d refused on line %h from cycle %0d to cycle %0d, more than budget %0d plus %0d",
                  answer.msg.age.core,
                  answer.msg.age.thread,
                  answer.msg.line,
                  episode.first,
                  episode.last,
                  cfg.budget,
                  allowed - longint'(cfg.budget)
                  ));
      end
      return;
    end

    if (answer.rsp.op == RspSnpRefuse) begin
      refuse_answers++;
      refuse_received[2*int'(answer.msg.age.core)+int'(answer.msg.age.thread)]++;
      refused_at[c].push_back(answer.cycle);
      if (!cfg.older_wins)
        env.error(unit, $sformatf("SnpRefuse of line %h under requester-wins", answer.msg.line));
      if (!answer.msg.tx)
        env.error(unit, $sformatf(
                  "SnpRefuse of line %h to non-transactional core %0d thread %0d",
                  answer.msg.line,
                  answer.msg.age.core,
                  answer.msg.age.thread
                  ));
    end
    if (open[c].exists(id)) begin
      open[c][id].answered = answer.cycle;
      open[c][id].answer   = answer.rsp.op;
      open[c].delete(id);
    end
  endfunction

  // a committed write-set line was owned by its cache from the last grant
  // after any snoop that took it away
  function void check_write_set(int c, int t, longint commit);
    ewh_tx_record tx = env.cores[c].threads[t].tx;
    if (tx == null || !tx.committed || tx.commit_accepted != commit) return;
    foreach (tx.write_lines[line]) begin
      longint owned = -1, lost = -1;
      if (owned_at[c].exists(line))
        foreach (owned_at[c][line][i])
        if (owned_at[c][line][i] < commit) owned = owned_at[c][line][i];
      if (lost_at[c].exists(line))
        foreach (lost_at[c][line][i]) if (lost_at[c][line][i] < commit) lost = lost_at[c][line][i];
      write_lines_checked++;
      if (owned < 0 || lost > owned)
        env.error($sformatf("core %0d thread %0d", c, t), $sformatf(
                  "transaction %0d committed in cycle %0d with line %h in its write set, last granted in cycle %0d and given up by a snoop answer in cycle %0d",
                  tx.id,
                  commit,
                  line,
                  owned,
                  lost
                  ));
    end
  endfunction

  function ewh_refusal_episode longest(int cache = -1);
    ewh_refusal_episode found = null;
    foreach (episodes[i]) begin
      if (cache >= 0 && episodes[i].cache != cache) continue;
      if (found == null || episodes[i].last - episodes[i].first > found.last - found.first)
        found = episodes[i];
    end
    return found;
  endfunction
endclass

// a way invalidated by the retire operation, with its line when the control copy's tag corrects
class ewh_way_invalidation;
  longint     cycle;
  set_t       set;
  bit         line_known;
  line_addr_t line;
endclass

class ewh_env;
  ewh_tb_cfg          cfg;
  ewh_model           model;
  ewh_core_driver     cores                [Cores];
  ewh_home_node       home;
  ewh_refusal_monitor refusal;
  ewh_apb_driver      apb                  [Cores];
  virtual ewh_sys_if  sys;
  ewh_array_backdoor  backdoor;
  ewh_flip_campaign   flips;
  ewh_tag_flips       tag_flips;
  // the test makes errors on purpose and checks the error registers itself
  bit                 errors_planned;

  longint             cycle;
  timestamp_t         current_time;
  timestamp_t         previous_time;
  longint             last_progress;
  int                 errors;
  bit                 stopped;
  event               cycle_done;
  int unsigned        next_tx_id;
  bit                 flags[int];
  bit                 reset_active                  = 1;
  longint             release_edge                  = -10;
  bit                 poke_during_reset;
  longint unsigned    reset_cycles_checked;
  string              test_name;
  bit                 require_refusals;

  // ways invalidated by the retire operation, for the error aborts
  virtual ewh_retire_if retire[Cores];
  ewh_way_invalidation invalidations[Cores][$];

  function new();
    cfg = new();
    model = new(this);
    home = new(this);
    refusal = new(this);
    refusal.reset();
    require_refusals = $test$plusargs("require_refusals");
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
      sample_retire(cycle);
      for (int c = 0; c < Cores; c++) cores[c].sample(cycle);
      home.cycle(cycle);
      refusal.sample(cycle);
      for (int c = 0; c < Cores; c++) cores[c].drive(cycle);
      watchdog();
      ->cycle_done;
    end
  endtask

  // The tag is read through the backdoor in the cycle of the invalidation. Without the backdoor
  // nothing is recorded, so every error abort then needs a bad word.
  function void sample_retire(longint now);
    for (int c = 0; c < Cores; c++) begin
      state_update_t       update;
      ewh_way_invalidation record;
      tag_t                tag;
      while (invalidations[c].size() > 0 && invalidations[c][0].cycle < now - 8)
      void'(invalidations[c].pop_front());
      if (retire[c] == null || backdoor == null) continue;
      update = retire[c].update;
      if (update.valid !== 1'b1) continue;
      record = new();
      record.cycle = now;
      record.set = update.set;
      record.line_known =
          corrected_tag(backdoor.tag_code(c, CopyControl, update.set, update.way), tag);
      record.line = {tag, update.set};
      invalidations[c].push_back(record);
    end
  endfunction

  // The aborts of a retire carry the line of the control copy's corrected tag. Where that copy
  // cannot be corrected, they carry the line of the report, which the ports do not show, so any
  // line of the set is accepted.
  function bit way_invalidated(int c, line_addr_t line, longint at);
    foreach (invalidations[c][i]) begin
      ewh_way_invalidation record = invalidations[c][i];
      if (record.cycle != at || record.set != set_of(line)) continue;
      if (!record.line_known || record.line == line) return 1;
    end
    return 0;
  endfunction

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
    refusal.reset();
    cfg.reset_predictor();
    model.rebase(home.memory, home.poison);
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

  // A store shows in its buffer only from the cycle after its acceptance, so the buffer must
  // read empty in a later cycle than the last store it took.
  function bit buffers_empty();
    for (int c = 0; c < Cores; c++) begin
      if (cores[c].vif.store_buffer_empty !== 2'b11) return 0;
      for (int t = 0; t < 2; t++) if (cores[c].threads[t].last_store_accepted >= cycle) return 0;
    end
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
      string failure = model.check_line(
          line, home.line_data(line), cycle, cycle, home.line_poison(line)
      );
      if (failure != "") begin
        failures++;
        if (failures <= 3) error("memory", $sformatf("final memory of line %h: %s", line, failure));
      end
    end
    void'(model.recheck(3));
    note($sformatf("final memory checked on %0d lines", touched.size()));
  endtask

  // older-wins runs must show that refusals were given at all
  function void refusal_figure();
    bit met = refusal.refusals_given >= 1;
    $display("figure: refusals given = %0d (target >= 1) %s", refusal.refusals_given,
             met ? "met" : "MISSED");
    if (!met) error("figure", "no refusal was given");
  endfunction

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
    $display(
        "figures: refusals given %0d, retries during committed drains %0d, SnpRefuse %0d, write-set lines checked %0d",
        refusal.refusals_given, refusal.drain_retries, refusal.refuse_answers,
        refusal.write_lines_checked);
    if (require_refusals) refusal_figure();
    if (errors == 0) $display("TEST PASSED %s", name);
    else $display("TEST FAILED %s (%0d errors)", name, errors);
  endfunction
endclass

// copies of unit ports for the abort timing tests, written by the testbench top
bit probe_tx_interrupt[Cores][2];
abort_req_t probe_abort_req[Cores][2][AbortSources];
bit probe_drain_grant[Cores];
thread_t probe_drain_thread[Cores];
ctrl_req_t probe_drain_req[Cores];
set_t probe_drain_set[Cores];
tag_t probe_drain_tag[Cores];
miss_req_t probe_drain_miss[Cores];
bit probe_drain_miss_ack[Cores];

class ewh_source_request;
  int         core;
  int         thread;
  int         source;
  longint     cycle;
  abort_req_t request;
endclass

class ewh_command_seen;
  int     core;
  int     thread;
  longint cycle;
  tx_op_e op;
endclass

class ewh_response_seen;
  int      core;
  int      thread;
  longint  cycle;
  tx_rsp_t response;
endclass

class ewh_load_seen;
  int           core;
  int           thread;
  int           id;
  paddr_t       addr;
  longint       accepted;
  longint       answered  = Never;
  load_status_e status;
endclass

// one control-port operation of the drain, line from C1 and C2
class ewh_drain_op;
  int         core;
  int         thread;
  longint     granted;
  longint     decided;
  bit         lookup_only;
  line_addr_t line_c1;
  line_addr_t line_c2;
  set_t       set;

  function bit on(line_addr_t line);
    return line == line_c1 || line == line_c2;
  endfunction
endclass

class ewh_miss_seen;
  int        core;
  longint    cycle;
  miss_req_t request;
endclass

typedef enum int {
  TriggerSnoop,
  TriggerLoad,
  TriggerDrain,
  TriggerFill
} trigger_e;

// actions keyed to the decision cycle of the next event of a kind on a line
class ewh_trigger;
  trigger_e   kind;
  int         core;
  int         thread;
  line_addr_t line;
  longint     after;
  int         flag         = -1;
  int         flag_offset;
  int         pin_thread   = -1;
  int         pin_offset;
  bit         write_op;
  longint     decided      = Never;
  bit         late;
endclass

// unit ports and port events of one run, sampled in one thread so that the
// triggers act in the cycle their event is seen
class ewh_abort_watch;
  ewh_env            env;
  ewh_hazard_watch   hazard;
  ewh_port_watch     ports;
  ewh_source_request requests          [    $];
  longint            interrupts        [Cores] [2]      [$];
  longint            empty_rises       [Cores] [2]      [$];
  bit                empty_last        [Cores] [2];
  ewh_command_seen   commands          [    $];
  ewh_response_seen  responses         [    $];
  ewh_load_seen      loads             [    $];
  ewh_load_seen      open_loads        [Cores] [2][int];
  ewh_drain_op       drain_ops         [    $];
  ewh_drain_op       drain_waiting     [Cores] [$];
  ewh_miss_seen      misses            [    $];
  ewh_port_event     cancels           [    $];
  ewh_trigger        triggers          [    $];
  int                flags_due[longint]        [$];
  int                pins_due[longint]         [$];

  function new(ewh_env env);
    this.env = env;
    hazard = new(env);
    ports = hazard.ports;
  endfunction

  task run();
    forever begin
      @(env.cycle_done);
      if (env.reset_active) continue;
      for (int c = 0; c < Cores; c++) begin
        ports.sample(c);
        hazard.sample(c, env.cycle);
        sample (c, env.cycle);
      end
      fire(env.cycle);
      act(env.cycle);
    end
  endtask

  function void sample (int c, longint now);
    virtual ewh_core_if   core = env.cores[c].vif;
    virtual ewh_fabric_if fabric = env.home.vif[c];

    // transaction manager inputs
    for (int t = 0; t < 2; t++) begin
      if (probe_tx_interrupt[c][t]) interrupts[c][t].push_back(now);
      for (int s = 0; s < AbortSources; s++) begin
        ewh_source_request seen;
        if (!probe_abort_req[c][t][s].valid) continue;
        seen = new();
        seen.core = c;
        seen.thread = t;
        seen.source = s;
        seen.cycle = now;
        seen.request = probe_abort_req[c][t][s];
        requests.push_back(seen);
      end
      if (core.store_buffer_empty[t] && !empty_last[c][t]) empty_rises[c][t].push_back(now);
      empty_last[c][t] = core.store_buffer_empty[t];
    end

    // core ports
    for (int t = 0; t < 2; t++) begin
      if (core.tx_rsp_valid[t]) begin
        ewh_response_seen answer = new();
        answer.core = c;
        answer.thread = t;
        answer.cycle = now;
        answer.response = core.tx_rsp[t];
        responses.push_back(answer);
      end
    end
    if (core.tx_cmd_valid && core.tx_cmd_ready[core.tx_cmd.thread]) begin
      ewh_command_seen command = new();
      command.core = c;
      command.thread = int'(core.tx_cmd.thread);
      command.cycle = now;
      command.op = core.tx_cmd.op;
      commands.push_back(command);
    end
    for (int p = 0; p < LoadPorts; p++) begin
      if (core.load_rsp_valid[p]) begin
        int t = int'(core.load_rsp[p].thread);
        int id = int'(core.load_rsp[p].id);
        if (open_loads[c][t].exists(id)) begin
          open_loads[c][t][id].answered = now;
          open_loads[c][t][id].status   = core.load_rsp[p].status;
          open_loads[c][t].delete(id);
        end
      end
    end
    for (int p = 0; p < LoadPorts; p++) begin
      if (core.load_req_valid[p] && core.load_req_ready[p]) begin
        ewh_load_seen load = new();
        load.core = c;
        load.thread = int'(core.load_req[p].thread);
        load.id = int'(core.load_req[p].id);
        load.addr = core.load_req[p].addr;
        load.accepted = now;
        loads.push_back(load);
        open_loads[c][load.thread][load.id] = load;
      end
    end
    if (fabric.rsp_in_valid && fabric.rsp_in_ready && fabric.rsp_in.op == RspCancel &&
        ports.txn_lines[c].exists(
            int'(fabric.rsp_in.txn)
        )) begin
      ewh_port_event cancel = new();
      cancel.core  = c;
      cancel.cycle = now;
      cancel.line  = ports.txn_lines[c][int'(fabric.rsp_in.txn)];
      cancel.txn   = int'(fabric.rsp_in.txn);
      cancels.push_back(cancel);
    end

    // drain operations: grant in t, set and tag in C1, decision in C2
    foreach (drain_waiting[c][i]) begin
      ewh_drain_op op = drain_waiting[c][i];
      if (now == op.granted + 1) begin
        op.set = probe_drain_set[c];
        op.line_c1 = {probe_drain_tag[c], probe_drain_set[c]};
      end
      if (now == op.granted + 2) op.line_c2 = {probe_drain_tag[c], op.set};
    end
    while (drain_waiting[c].size() > 0 && drain_waiting[c][0].granted + 2 <= now)
    void'(drain_waiting[c].pop_front());
    if (probe_drain_grant[c]) begin
      ewh_drain_op op = new();
      op.core = c;
      op.thread = int'(probe_drain_thread[c]);
      op.granted = now;
      op.decided = now + 2;
      op.lookup_only = probe_drain_req[c].macros_first == '0 && probe_drain_req[c].macros_second == '0;
      op.line_c1 = '1;
      op.line_c2 = '1;
      drain_waiting[c].push_back(op);
      drain_ops.push_back(op);
    end
    if (probe_drain_miss[c].valid && probe_drain_miss_ack[c]) begin
      ewh_miss_seen miss = new();
      miss.core = c;
      miss.cycle = now;
      miss.request = probe_drain_miss[c];
      misses.push_back(miss);
    end
  endfunction

  // triggers whose event was seen in this cycle schedule their flag and pin
  function void fire(longint now);
    foreach (triggers[i]) begin
      ewh_trigger trigger = triggers[i];
      longint decided = Never;
      if (trigger.decided != Never) continue;
      case (trigger.kind)
        TriggerSnoop: begin
          foreach (hazard.decisions[j]) begin
            ewh_snoop_decision snoop = hazard.decisions[j];
            if (snoop.cache == trigger.core && snoop.msg.line == trigger.line &&
                snoop.accepted >= trigger.after && snoop.granted == now)
              decided = now + 2;
          end
        end
        TriggerLoad: begin
          ewh_port_event load = ports.first_on(
              WatchLoad, trigger.core, trigger.thread, trigger.line, trigger.after
          );
          if (load != null && load.cycle == now) decided = now + 2;
        end
        TriggerDrain: begin
          foreach (drain_ops[j])
          if (drain_ops[j].core == trigger.core && drain_ops[j].lookup_only != trigger.write_op &&
              drain_ops[j].granted + 1 == now && drain_ops[j].set == set_of(
                  trigger.line
              ) && drain_ops[j].granted >= trigger.after)
            decided = drain_ops[j].decided;
        end
        default: begin
          foreach (hazard.fills[j])
          if (hazard.fills[j].cache == trigger.core && hazard.fills[j].granted + 1 == now &&
              hazard.fills[j].sig_line == trigger.line && hazard.fills[j].granted >= trigger.after)
            decided = hazard.fills[j].granted + 2;
        end
      endcase
      if (decided == Never) continue;
      trigger.decided = decided;
      // an op is presented two cycles after its flag, a pin one cycle after it is set
      if (trigger.flag >= 0)
        schedule_flag(trigger.flag, decided + trigger.flag_offset - 2, trigger);
      if (trigger.pin_thread >= 0)
        schedule_pin(trigger.core, trigger.pin_thread, decided + trigger.pin_offset - 1, trigger);
    end
  endfunction

  function void schedule_flag(int flag, longint cycle, ewh_trigger trigger = null);
    if (cycle < env.cycle) begin
      if (trigger != null) trigger.late = 1;
      cycle = env.cycle;
    end
    flags_due[cycle].push_back(flag);
  endfunction

  function void schedule_pin(int core, int thread, longint cycle, ewh_trigger trigger = null);
    if (cycle < env.cycle) begin
      if (trigger != null) trigger.late = 1;
      return;
    end
    pins_due[cycle].push_back(2 * core + thread);
  endfunction

  // runs after the core drivers have driven the cycle, so a pin set here
  // holds for exactly the next cycle
  function void act(longint now);
    if (flags_due.exists(now)) begin
      foreach (flags_due[now][i]) env.flags[flags_due[now][i]] = 1;
      flags_due.delete(now);
    end
    if (pins_due.exists(now)) begin
      foreach (pins_due[now][i])
      env.cores[pins_due[now][i]/2].vif.interrupt[pins_due[now][i]%2] <= 1'b1;
      pins_due.delete(now);
    end
  endfunction

  function ewh_trigger arm(trigger_e kind, int core, line_addr_t line, int thread = 0);
    ewh_trigger trigger = new();
    trigger.kind   = kind;
    trigger.core   = core;
    trigger.line   = line;
    trigger.thread = thread;
    trigger.after  = env.cycle;
    triggers.push_back(trigger);
    return trigger;
  endfunction

  // lookups

  function longint abort_pulse(int core, int thread, longint first);
    return hazard.first_after(hazard.abort_pulses[core][thread], first);
  endfunction

  function int pulses_in(int core, int thread, longint first, longint last);
    int total = 0;
    foreach (hazard.abort_pulses[core][thread][i])
    if (hazard.abort_pulses[core][thread][i] >= first && hazard.abort_pulses[core][thread][i] <= last)
      total++;
    return total;
  endfunction

  function ewh_source_request source_request(int core, int thread, int source, longint first,
                                             longint last = Never);
    foreach (requests[i])
    if (requests[i].core == core && requests[i].thread == thread && requests[i].source == source &&
        requests[i].cycle >= first && requests[i].cycle <= last)
      return requests[i];
    return null;
  endfunction

  function ewh_command_seen command_of(int core, int thread, tx_op_e op, longint first,
                                       longint last = Never);
    foreach (commands[i])
    if (commands[i].core == core && commands[i].thread == thread && commands[i].op == op &&
        commands[i].cycle >= first && commands[i].cycle <= last)
      return commands[i];
    return null;
  endfunction

  function ewh_response_seen response_of(int core, int thread, tx_rsp_op_e op, longint first);
    foreach (responses[i])
    if (responses[i].core == core && responses[i].thread == thread &&
        responses[i].response.op == op && responses[i].cycle >= first)
      return responses[i];
    return null;
  endfunction

  function ewh_load_seen load_of(int core, int thread, line_addr_t line, longint first);
    foreach (loads[i])
    if (loads[i].core == core && loads[i].thread == thread && line_of(
            loads[i].addr
        ) == line && loads[i].accepted >= first)
      return loads[i];
    return null;
  endfunction

  function ewh_drain_op drain_lookup(int core, line_addr_t line, longint first);
    foreach (drain_ops[i])
    if (drain_ops[i].core == core && drain_ops[i].lookup_only && drain_ops[i].on(
            line
        ) && drain_ops[i].granted >= first)
      return drain_ops[i];
    return null;
  endfunction

  function ewh_fill_decision fill_of(int core, line_addr_t line, longint first);
    foreach (hazard.fills[i])
    if (hazard.fills[i].cache == core && hazard.fills[i].sig_line == line &&
        hazard.fills[i].granted >= first)
      return hazard.fills[i];
    return null;
  endfunction

  function ewh_port_event abort_of(int core, int thread, longint first, longint last = Never);
    foreach (ports.events[i])
    if (ports.events[i].kind == WatchAbort && ports.events[i].core == core &&
        ports.events[i].thread == thread && ports.events[i].cycle >= first &&
        ports.events[i].cycle <= last)
      return ports.events[i];
    return null;
  endfunction

  function int aborts_in(int core, int thread, longint first, longint last);
    int total = 0;
    foreach (ports.events[i])
    if (ports.events[i].kind == WatchAbort && ports.events[i].core == core &&
        ports.events[i].thread == thread && ports.events[i].cycle >= first &&
        ports.events[i].cycle <= last)
      total++;
    return total;
  endfunction

  function ewh_port_event commit_of(int core, int thread, longint first, longint last = Never);
    foreach (ports.events[i])
    if (ports.events[i].kind == WatchCommit && ports.events[i].core == core &&
        ports.events[i].thread == thread && ports.events[i].cycle >= first &&
        ports.events[i].cycle <= last)
      return ports.events[i];
    return null;
  endfunction

  function bit replayed(int core, int thread, longint cycle);
    foreach (ports.events[i])
    if (ports.events[i].kind == WatchReplay && ports.events[i].core == core &&
        ports.events[i].thread == thread && ports.events[i].cycle == cycle)
      return 1;
    return 0;
  endfunction

  function ewh_miss_seen miss_of(int core, int thread, line_addr_t line, longint first);
    foreach (misses[i])
    if (misses[i].core == core && int'(misses[i].request.thread) == thread && line_of(
            misses[i].request.addr
        ) == line && misses[i].cycle >= first)
      return misses[i];
    return null;
  endfunction

  function ewh_port_event cancel_of(int core, line_addr_t line, longint first);
    foreach (cancels[i])
    if (cancels[i].core == core && cancels[i].line == line && cancels[i].cycle >= first)
      return cancels[i];
    return null;
  endfunction

  function int interrupts_in(int core, int thread, longint first, longint last,
                             output longint seen);
    int total = 0;
    seen = Never;
    foreach (interrupts[core][thread][i])
    if (interrupts[core][thread][i] >= first && interrupts[core][thread][i] <= last) begin
      if (total == 0) seen = interrupts[core][thread][i];
      total++;
    end
    return total;
  endfunction
endclass

// shared steps: one error per kind of failure with its first case and count
virtual class ewh_abort_test extends ewh_test;
  localparam int NoOffset = -1000;

  ewh_abort_watch watch;
  int             failures[string];
  string          first_failure[string];

  function new(ewh_env env);
    super.new(env);
    watch = new(env);
  endfunction

  virtual function void configure();
    cfg.fabric_random = 0;
    cfg.latency_min = 1;
    cfg.max_retries = 100000;
    cfg.error_limit = 20;
    cfg.load_idle_percent = 0;
    cfg.store_idle_percent = 0;
  endfunction

  function void fail(string category, string text);
    if (!failures.exists(category)) begin
      failures[category] = 0;
      first_failure[category] = text;
    end
    failures[category]++;
  endfunction

  function void report_failures();
    foreach (failures[category])
    env.error("test", $sformatf(
              "%0d rounds failed (%s), the first: %s",
              failures[category],
              category,
              first_failure[category]
              ));
  endfunction

  task start(bit older, int unsigned budget = 1024);
    fork
      watch.run();
    join_none
    if (older) begin
      set_modes(1, 0, 0);
      for (int c = 0; c < Cores; c++) apb_write(c, 12'h00C, 32'(budget));
      cfg.budget = budget;
    end
  endtask

  function string cause_text(ewh_port_event aborted);
    if (aborted == null) return "no abort";
    return $sformatf(
        "cause %s line %h in cycle %0d", aborted.cause.name(), aborted.line, aborted.cycle
    );
  endfunction
endclass

// the losing decision of a load pipe, the store drain or the fill path swept
// across the holder's commit point, the cycle in which its outer COMMIT executes
class test_abort_commit_point extends ewh_abort_test;
  localparam int Steps = 12;
  localparam int FlagBase = 300000;

  int     source;
  bit     older;
  string  source_names    [    3] = '{"load pipe", "store drain", "fill path"};
  int     source_ids      [    3] = '{SourceLoad, SourceDrain, SourceMshr};
  int     targets         [Steps] = '{0, -1, 1, 0, -1, 1, -3, 3, 0, -1, 1, 0};
  longint go_cycle[int];
  longint done_cycle[int];
  longint released[int];
  int     commit_lag              = 2;
  string  where_names     [    3] = '{"before", "of", "after"};

  function new(ewh_env env, int source, bit older);
    super.new(env);
    this.source = source;
    this.older  = older;
  endfunction

  function int flag(int round, int step);
    return FlagBase + 20 * round + step;
  endfunction

  function paddr_t round_line(int round);
    return line_address((7 + 5 * round + 40 * source) % 128, 6000 + 100 * source + round);
  endfunction

  // cycle of the decision that the holder loses, from the requester's side
  function longint decision(int round);
    line_addr_t line = line_of(round_line(round));
    case (source)
      0: begin
        ewh_load_seen load = watch.load_of(0, 1, line, go_cycle[round]);
        return load == null ? Never : load.accepted + 2;
      end
      1: begin
        ewh_drain_op op = watch.drain_lookup(0, line, go_cycle[round]);
        return op == null ? Never : op.decided;
      end
      default: begin
        ewh_fill_decision fill = watch.fill_of(0, line, go_cycle[round]);
        return fill == null ? Never : fill.granted + 2;
      end
    endcase
  endfunction

  // the round's own COMMIT comes before the holder's next BEGIN, and is
  // skipped when the holder saw its abort first
  function longint commit_accepted(int round);
    ewh_command_seen next = watch.command_of(0, 0, TxBegin, go_cycle[round], done_cycle[round]);
    ewh_command_seen commit = watch.command_of(
        0, 0, TxCommit, go_cycle[round], next == null ? done_cycle[round] : next.cycle
    );
    return commit == null ? Never : commit.cycle;
  endfunction

  // where the COMMIT was skipped, its acceptance is estimated from its release
  function int estimated_offset(int round);
    longint decided = decision(round);
    if (decided == Never) return NoOffset;
    return int'(decided - (released[round] + commit_lag + 1));
  endfunction

  function int round_offset(int round);
    longint decided = decision(round);
    longint accepted = commit_accepted(round);
    if (decided == Never || accepted == Never) return NoOffset;
    return int'(decided - (accepted + 1));
  endfunction

  function void build(int round, ewh_script holder, ewh_script requester, ewh_script sharer);
    paddr_t line = round_line(round);

    // the holder's set: W for a load, R for a store or a fill
    if (source == 0) begin
      holder.store_random(line);
      holder.fence();
    end else if (source == 1) begin
      holder.load(line);
      holder.fence();
    end else begin
      sharer.load(line);
      sharer.fence();
      sharer.signal(flag(round, 6));
      holder.wait_for(flag(round, 6));
      holder.load(line);
      holder.fence();
      holder.signal(flag(round, 7));
      holder.wait_for(flag(round, 8));
    end
    if (older && source != 2) holder.wait_for(flag(round, 0));
    holder.tx_begin();
    if (source == 0) holder.store_random(line + 16, 16'h0FF0);
    else holder.load(line + 8);
    holder.delay(30);
    holder.signal(flag(round, 1));
    holder.wait_for(flag(round, 5));
    holder.tx_commit(1, 0);
    holder.fence();
    // a commit drops a timestamp kept by a conflict abort, so the holder stays
    // younger than the next requester
    if (older) begin
      holder.tx_begin();
      holder.tx_commit(1, 0);
    end
    holder.signal(flag(round, 3));

    // the requester: older when it begins first. Its COMMIT waits for the
    // holder, so that it takes no command slot from the holder's COMMIT.
    if (source == 2) begin
      requester.wait_for(flag(round, 9));
      requester.tx_begin();
      requester.store_random(line + 16, 16'hF00F);
      requester.wait_for(flag(round, 11));
      requester.tx_commit(1, 0);
    end else begin
      if (older) begin
        requester.tx_begin();
        requester.signal(flag(round, 0));
      end
      requester.wait_for(flag(round, 2));
      if (source == 0) requester.load(line + 32);
      else requester.store_random(line + 48, 16'hF00F);
      if (older) begin
        requester.wait_for(flag(round, 11));
        requester.tx_commit(1, 0);
      end
    end
    requester.fence();
    requester.signal(flag(round, 4));
  endfunction

  task release_requester(int round);
    if (source == 2) env.home.release_fills(line_of(round_line(round)), env.cycle);
    else env.flags[flag(round, 2)] = 1;
  endtask

  virtual task body();
    ewh_script holder = script(0);
    ewh_script requester = script(1);
    ewh_script sharer = script(4);
    int base = source == 0 ? 1 : source == 1 ? 6 : 12;
    int offsets[int];

    start(older);
    for (int round = 0; round < Steps; round++) build(round, holder, requester, sharer);
    submit(holder);
    submit(requester);
    if (source == 2) submit(sharer);

    for (int round = 0; round < Steps && !env.stopped; round++) begin
      int wait_cycles = base - targets[round];
      int offset;
      line_addr_t line = line_of(round_line(round));
      if (source == 2) begin
        // the requester's ReadUnique is held at the home node until the holder has read the line
        wait_flag(flag(round, 7));
        env.home.hold_fills(line);
        env.flags[flag(round, 9)] = 1;
        while (env.home.parked_count(line) == 0 && !env.stopped) env.wait_cycles(1);
        env.flags[flag(round, 8)] = 1;
      end
      wait_flag(flag(round, 1));
      env.wait_cycles(4);
      go_cycle[round] = env.cycle;
      if (wait_cycles >= 0) begin
        release_requester(round);
        env.wait_cycles(wait_cycles);
        released[round] = env.cycle;
        env.flags[flag(round, 5)] = 1;
      end else begin
        released[round] = env.cycle;
        env.flags[flag(round, 5)] = 1;
        env.wait_cycles(-wait_cycles);
        release_requester(round);
      end
      wait_flag(flag(round, 3));
      env.flags[flag(round, 11)] = 1;
      wait_flag(flag(round, 4));
      done_cycle[round] = env.cycle;
      offset = round_offset(round);
      if (offset != NoOffset) commit_lag = int'(commit_accepted(round) - released[round]);
      else offset = estimated_offset(round);
      if (offset != NoOffset) base = offset + wait_cycles;
    end
    run_programs(100000);
    finish();
    if (env.stopped) return;
    check();
  endtask

  function void check();
    int offsets[int];
    string text = "";
    for (int round = 0; round < Steps; round++) begin
      line_addr_t line = line_of(round_line(round));
      longint go = go_cycle[round];
      longint done = done_cycle[round];
      longint decided = decision(round);
      longint accepted = commit_accepted(round);
      int offset = round_offset(round);
      bit skipped = offset == NoOffset && decided != Never;
      ewh_port_event aborted = watch.abort_of(0, 0, go, done);
      ewh_port_event committed = accepted == Never ? null : watch.commit_of(
          0, 0, accepted + 1, accepted + 5
      );
      string where;
      if (skipped) offset = estimated_offset(round);
      if (offset == NoOffset) begin
        fail("no decision", $sformatf(
             "round %0d (line %h): no %s decision", round, line, source_names[source]));
        continue;
      end
      where = $sformatf(
          "round %0d (line %h): %s decision in cycle %0d, COMMIT executed in cycle %0d (offset %0d), holder %s",
          round,
          line,
          source_names[source],
          decided,
          accepted == Never ? -1 : accepted + 1,
          offset,
          committed != null ? "committed" : cause_text(
              aborted
          )
      );
      // a round whose COMMIT was never accepted counts for no offset
      if (skipped) where = {where, " (COMMIT skipped, offset estimated)"};
      else if (offsets.exists(offset)) offsets[offset]++;
      else offsets[offset] = 1;

      if (offset < 0 || skipped) begin
        // the holder lost before its commit point, and the abort lands in the next cycle
        longint pulse = watch.abort_pulse(0, 0, decided - 2);
        ewh_source_request request = watch.source_request(
            0, 0, source_ids[source], decided - 2, decided + 2
        );
        if (aborted == null || aborted.cause != CauseConflict || aborted.line != line)
          fail("lost, no conflict abort", {where, ": expected a conflict abort with the line"});
        if (committed != null)
          fail("lost, committed", {where, ": the holder committed after losing"});
        if (pulse != decided + 1)
          fail("abort cycle", $sformatf(
               "%s: the manager's abort pulse came in cycle %0d, expected %0d",
               where,
               pulse,
               decided + 1
               ));
        if (request == null || request.cycle != decided + 1 ||
            request.request.cause != CauseConflict || request.request.line != line)
          fail("source register", $sformatf(
               "%s: the %s abort request reached the manager in cycle %0d, expected cycle %0d with cause conflict and the line",
               where,
               source_names[source],
               request == null ? -1 : request.cycle,
               decided + 1
               ));
      end else begin
        // in or after the commit point the holder counts as committed
        if (committed == null || aborted != null)
          fail($sformatf("offset %0d, no commit", offset > 1 ? 2 : offset), {
               where, ": expected the commit"});
        if (source == 0 && offset <= 1) begin
          ewh_load_seen load = watch.load_of(0, 1, line, go);
          if (load != null && !watch.replayed(0, 1, load.accepted + 4))
            fail("load not replayed", {
                 where, ": the load of a W line of a committing thread was not replayed"});
        end
      end
    end
    foreach (offsets[offset]) text = {text, $sformatf(" %0d:%0d", offset, offsets[offset])};
    env.note($sformatf(
             "%s, decision minus COMMIT execution (offset:rounds):%s", source_names[source], text));
    for (int offset = -1; offset <= 1; offset++)
    if (!offsets.exists(offset))
      env.error("test", $sformatf(
                "case not reached: no %s decision in the cycle %s the commit point",
                source_names[source],
                where_names[offset+1]
                ));
    for (int cause = 0; cause < 8; cause++)
    if (env.cores[0].thread_aborts[1][cause] != 0)
      env.error("test", $sformatf(
                "the requester aborted %0d times with cause %s",
                env.cores[0].thread_aborts[1][cause],
                abort_cause_e'(cause)
                ));
    report_failures();
  endfunction
endclass

// an interrupt one cycle before, in and after the decision of a snoop or a
// load-pipe conflict that the thread loses
class test_abort_two_causes extends ewh_abort_test;
  localparam int Rounds = 12;
  localparam int FlagBase = 310000;

  longint     go_cycle[int];
  longint     done_cycle[int];
  ewh_trigger armed[int];
  string      kind_names      [2] = '{"snoop", "load"};

  function new(ewh_env env);
    super.new(env);
  endfunction

  function int flag(int round, int step);
    return FlagBase + 20 * round + step;
  endfunction

  function paddr_t round_line(int round);
    return line_address((11 + 9 * round) % 128, 6400 + round);
  endfunction

  // rounds 0 to 5 meet a snoop, 6 to 11 a load of the other thread
  function bit by_snoop(int round);
    return round < Rounds / 2;
  endfunction

  function int relation(int round);
    return round % 3 - 1;
  endfunction

  virtual task body();
    ewh_script victim = script(0);
    ewh_script local_reader = script(1);
    ewh_script remote = script(4);

    start(0);
    for (int round = 0; round < Rounds; round++) begin
      paddr_t line = round_line(round);
      victim.store_random(line);
      victim.fence();
      victim.tx_begin();
      victim.store_random(line + 16, 16'h00FF);
      victim.delay(30);
      victim.signal(flag(round, 1));
      victim.wait_for(flag(round, 9));
      victim.tx_commit(1, 0);
      victim.fence();
      victim.signal(flag(round, 3));
      if (by_snoop(round)) begin
        remote.wait_for(flag(round, 2));
        remote.store_random(line + 48, 16'h0F0F);
        remote.fence();
        remote.signal(flag(round, 4));
      end else begin
        local_reader.wait_for(flag(round, 2));
        local_reader.load(line + 32);
        local_reader.fence();
        local_reader.signal(flag(round, 4));
      end
    end
    submit(victim);
    submit(local_reader);
    submit(remote);

    for (int round = 0; round < Rounds && !env.stopped; round++) begin
      line_addr_t line = line_of(round_line(round));
      ewh_trigger trigger;
      wait_flag(flag(round, 1));
      env.wait_cycles(2);
      go_cycle[round] = env.cycle;
      trigger = by_snoop(round) ? watch.arm(TriggerSnoop, 0, line) :
          watch.arm(TriggerLoad, 0, line, 1);
      trigger.pin_thread = 0;
      trigger.pin_offset = relation(round);
      armed[round] = trigger;
      env.flags[flag(round, 2)] = 1;
      for (int i = 0; i < 400 && trigger.decided == Never && !env.stopped; i++) env.wait_cycles(1);
      env.wait_cycles(40);
      env.flags[flag(round, 9)] = 1;
      wait_flag(flag(round, 3));
      wait_flag(flag(round, 4));
      done_cycle[round] = env.cycle;
    end
    run_programs(100000);
    finish();
    if (env.stopped) return;
    check();
  endtask

  function void check();
    int reached[string];
    for (int round = 0; round < Rounds; round++) begin
      line_addr_t line = line_of(round_line(round));
      ewh_trigger trigger = armed[round];
      int rel = relation(round);
      string kind = kind_names[by_snoop(round)?0 : 1];
      string line_text = "with the line";
      longint pin;
      int pins = watch.interrupts_in(0, 0, go_cycle[round], done_cycle[round], pin);
      ewh_port_event aborted = watch.abort_of(0, 0, go_cycle[round], done_cycle[round]);
      longint pulse;
      abort_cause_e cause = rel < 0 ? CauseInterrupt : CauseConflict;
      longint expected_pulse;
      string where;
      if (rel < 0) line_text = "without a line";
      if (trigger.decided == Never || trigger.late || pins != 1 || pin != trigger.decided + rel) begin
        fail("alignment", $sformatf(
             "round %0d (%s, interrupt %0d): decision in cycle %0d, interrupt seen %0d times first in cycle %0d%s",
             round,
             kind,
             rel,
             trigger.decided,
             pins,
             pin,
             trigger.late ? ", trigger late" : ""
             ));
        continue;
      end
      reached[$sformatf("%s %0d", kind, rel)] = 1;
      expected_pulse = rel < 0 ? pin + 1 : trigger.decided + 1;
      pulse = watch.abort_pulse(0, 0, go_cycle[round]);
      where = $sformatf(
          "round %0d (%s decided in cycle %0d, interrupt in cycle %0d, line %h): abort pulse in cycle %0d, %s",
          round,
          kind,
          trigger.decided,
          pin,
          line,
          pulse,
          cause_text(
              aborted
          )
      );
      if (aborted == null || aborted.cause != cause || aborted.line != (cause == CauseConflict ? line : '0))
        fail($sformatf("%s %0d, reported cause", kind, rel), $sformatf(
             "%s: expected cause %s %s", where, cause.name(), line_text));
      if (pulse != expected_pulse)
        fail($sformatf("%s %0d, abort cycle", kind, rel), $sformatf(
             "%s: expected the abort pulse in cycle %0d", where, expected_pulse));
      if (watch.aborts_in(0, 0, go_cycle[round], done_cycle[round]) != 1)
        fail("abort count", $sformatf(
             "%s: %0d aborts reported",
             where,
             watch.aborts_in(
                 0, 0, go_cycle[round], done_cycle[round]
             )
             ));
    end
    foreach (reached[name]) env.note($sformatf("reached: %s", name));
    for (int kind = 0; kind < 2; kind++)
    for (int rel = -1; rel <= 1; rel++)
    if (!reached.exists($sformatf("%s %0d", kind_names[kind], rel)))
      env.error(
          "test", $sformatf(
          "case not reached: %s decision with the interrupt at offset %0d", kind_names[kind], rel));
    report_failures();
  endfunction
endclass

// a transactional load and the other thread's ownership lookup of one line,
// the load's C2 one cycle before, in and after the lookup's C2
class test_abort_load_lookup extends ewh_abort_test;
  localparam int Steps = 12;
  localparam int FlagBase = 320000;

  int     targets         [Steps] = '{0, -1, 1, 0, -1, 1, 0, -3, 3, 0, -1, 1};
  longint go_cycle[int];
  longint done_cycle[int];

  function new(ewh_env env);
    super.new(env);
  endfunction

  function int flag(int round, int step);
    return FlagBase + 20 * round + step;
  endfunction

  function paddr_t round_line(int round);
    return line_address((13 + 7 * round) % 128, 6500 + round);
  endfunction

  function int round_offset(int round, output longint load_c2, output longint lookup_c2);
    line_addr_t   line = line_of(round_line(round));
    ewh_load_seen load = watch.load_of(0, 0, line, go_cycle[round]);
    ewh_drain_op  lookup = watch.drain_lookup(0, line, go_cycle[round]);
    load_c2   = load == null ? Never : load.accepted + 2;
    lookup_c2 = lookup == null ? Never : lookup.decided;
    if (load == null || lookup == null) return NoOffset;
    return int'(load_c2 - lookup_c2);
  endfunction

  virtual task body();
    ewh_script reader = script(0);
    ewh_script writer = script(1);
    int base = -4;

    start(0);
    for (int round = 0; round < Steps; round++) begin
      paddr_t line = round_line(round);
      reader.load(line);
      reader.fence();
      reader.tx_begin();
      reader.signal(flag(round, 1));
      reader.wait_for(flag(round, 2));
      reader.load(line + 8);
      reader.delay(80);
      reader.tx_commit(1, 0);
      reader.fence();
      reader.signal(flag(round, 3));
      writer.wait_for(flag(round, 1));
      writer.tx_begin();
      writer.wait_for(flag(round, 5));
      writer.store_random(line + 8, 16'h0FF0);
      writer.tx_commit(1, 0);
      writer.fence();
      writer.signal(flag(round, 4));
    end
    submit(reader);
    submit(writer);

    for (int round = 0; round < Steps && !env.stopped; round++) begin
      int wait_cycles = base - targets[round];
      int offset;
      longint load_c2, lookup_c2;
      wait_flag(flag(round, 1));
      env.wait_cycles(8);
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
      offset = round_offset(round, load_c2, lookup_c2);
      if (offset != NoOffset) base = offset + wait_cycles;
    end
    run_programs(100000);
    finish();
    if (env.stopped) return;
    check();
  endtask

  function void check();
    int offsets[int];
    string text = "";
    for (int round = 0; round < Steps; round++) begin
      line_addr_t line = line_of(round_line(round));
      longint load_c2, lookup_c2;
      int offset = round_offset(round, load_c2, lookup_c2);
      ewh_port_event reader_abort = watch.abort_of(0, 0, go_cycle[round], done_cycle[round]);
      ewh_port_event writer_abort = watch.abort_of(0, 1, go_cycle[round], done_cycle[round]);
      string where;
      if (offset == NoOffset) begin
        fail("no decision", $sformatf(
             "round %0d (line %h): no load or no ownership lookup seen", round, line));
        continue;
      end
      if (offsets.exists(offset)) offsets[offset]++;
      else offsets[offset] = 1;
      where = $sformatf(
          "round %0d (line %h): load C2 in cycle %0d, ownership lookup C2 in cycle %0d (offset %0d), reader %s, writer %s",
          round,
          line,
          load_c2,
          lookup_c2,
          offset,
          cause_text(
              reader_abort
          ),
          cause_text(
              writer_abort
          )
      );
      // in one cycle neither sees the other on the flops, so the load replays without R
      if (offset == 0 && !watch.replayed(0, 0, load_c2 + 2))
        fail("same cycle, no replay", {where, ": the load was not replayed"});
      // the load set R first, so the writer's lookup meets it and wins
      if (offset < 0 && (reader_abort == null || reader_abort.cause != CauseConflict))
        fail("load first, reader kept", {where, ": expected the reader's conflict abort"});
      // the lookup set W first, so the load meets it, replays and wins
      if (offset > 0 && !watch.replayed(0, 0, load_c2 + 2))
        fail("lookup first, no replay", {where, ": the load of a W line was not replayed"});
    end
    foreach (offsets[offset]) text = {text, $sformatf(" %0d:%0d", offset, offsets[offset])};
    env.note($sformatf("load C2 minus ownership lookup C2 (offset:rounds):%s", text));
    for (int offset = -1; offset <= 1; offset++)
    if (!offsets.exists(offset))
      env.error("test", $sformatf("case not reached: no load at offset %0d from the lookup", offset
                ));
    report_failures();
  endfunction
endclass

typedef enum int {
  EntriesFirst,
  EntriesDevice,
  EntriesCapacity,
  EntriesOwnership
} entries_plan_e;

// a store, a nested BEGIN and the ownership request of a store presented in
// the abort cycle, for aborts from a snoop, a load pipe, the store drain, the
// fill path, the interrupt input, a device load and a fill with no free way
class test_abort_cycle_entries extends ewh_abort_test;
  localparam int FlagBase = 330000;
  localparam int Sources = 7;
  localparam int Entries = 3;
  localparam int Attempts = 4;
  localparam int DrainAttempts = 9;

  string source_names[Sources] = '{
      "snoop", "load pipe", "store drain", "fill path", "interrupt", "device load", "capacity"
  };
  string entry_names[Entries] = '{"store", "BEGIN", "ownership request"};
  entries_plan_e plan;
  int rounds;
  int round_source[int];
  int round_entry[int];
  longint go_cycle[int];
  longint done_cycle[int];
  longint decided[int];
  bit late[int];
  int own_latency = -1;

  // rounds whose decision is predicted from an earlier round of the source
  bit predicted[int];
  longint released[int];
  int latency[int];

  // drain attempts after the first step the entry's store around the cycle
  // predicted from the last attempt whose write no lookup of the victim held back
  int round_attempt[int];
  int drain_steps[DrainAttempts-1] = '{0, 0, -1, -1, 1, 1, 0, 0};
  int write_latency = -1;

  function new(ewh_env env, entries_plan_e plan = EntriesFirst);
    super.new(env);
    this.plan = plan;
  endfunction

  function int flag(int round, int step);
    return FlagBase + 20 * round + step;
  endfunction

  function paddr_t round_line(int round);
    return line_address((17 + 11 * round) % 128, 6600 + round);
  endfunction

  // a line that no cache holds, for the entry's store
  function paddr_t entry_line(int round);
    return line_address((19 + 11 * round) % 128, 6700 + round);
  endfunction

  // the ownership request is aligned where the test picks the abort cycle
  // ahead of it, or predicts it from an earlier round of the same source
  function bit planned(int source, int entry);
    case (plan)
      EntriesDevice: return source == 5 && entry != 2;
      EntriesCapacity: return source == 6 && entry != 2;
      EntriesOwnership: return source inside {0, 2, 3} && entry != 1;
      default: return source < 5 && (entry != 2 || source == 1 || source == 4);
    endcase
  endfunction

  // the agent's store ahead of its store to the victim's line, with its fill held
  function paddr_t blocker_line(int round);
    return line_address((13 + 11 * round) % 128, 7200 + round);
  endfunction

  // a drain ownership round decided by the agent's store write
  function bit by_write(int round);
    return round_source[round] == 2 && predicted[round];
  endfunction

  // A tie at the drain goes to the thread not served last. Every other attempt
  // puts a lookup of the victim in the cycle ahead of the entry's, where it
  // wins against the agent's write and so leaves the next tie to the write.
  function bit with_lookup(int round);
    return by_write(round) && round_attempt[round] > 0 && round_attempt[round] % 2 == 0;
  endfunction

  function paddr_t held_line(int round);
    return line_address((15 + 11 * round) % 128, 7300 + round);
  endfunction

  function paddr_t device_address(int round);
    return cfg.device_base + paddr_t'(64 * round + 8);
  endfunction

  // eight lines of one set for the write set, and a ninth that finds no way
  function paddr_t set_line(int round, int index);
    return line_address((21 + 11 * round) % 128, 6800 + 16 * round + index);
  endfunction

  function line_addr_t abort_line(int round);
    case (round_source[round])
      5: return line_of(device_address(round));
      6: return line_of(set_line(round, 8));
      4: return '0;
      default: return line_of(round_line(round));
    endcase
  endfunction

  function void build(int round, ewh_script victim, ewh_script local_agent, ewh_script remote,
                      ewh_script observer);
    int source = round_source[round];
    int entry = round_entry[round];
    paddr_t line = round_line(round);
    paddr_t other = entry_line(round);

    // the victim's set: W for a snoop, a load, an interrupt or a device load, R
    // for a store or a fill, the eight ways of one set for a capacity abort
    if (source == 6) victim.wait_for(flag(round, 6));
    if (source == 2) begin
      if (with_lookup(round)) victim.load(held_line(round));
      victim.load(line);
      victim.fence();
      // the agent's store is looked up before the victim reads the line
      if (by_write(round)) begin
        victim.signal(flag(round, 12));
        victim.wait_for(flag(round, 13));
        victim.delay(20);
      end
    end else if (source == 3) begin
      remote.load(line);
      remote.fence();
      remote.signal(flag(round, 6));
      victim.wait_for(flag(round, 6));
      victim.load(line);
      victim.fence();
      victim.signal(flag(round, 7));
      victim.wait_for(flag(round, 8));
    end else begin
      victim.store_random(line);
      victim.fence();
    end
    victim.tx_begin();
    if (source == 2 || source == 3) victim.load(line + 8);
    else victim.store_random(line + 16, 16'h00FF);
    if (source == 6) begin
      for (int i = 0; i < 8; i++) victim.store_random(set_line(round, i), 16'h0FF0);
      victim.delay(150);
      victim.load(set_line(round, 8));
    end
    victim.delay(30);
    victim.signal(flag(round, 1));
    if (source == 5) begin
      victim.wait_for(flag(round, 2));
      victim.load(device_address(round));
    end
    victim.wait_for(flag(round, 5));
    if (entry == 1) begin
      victim.tx_begin();
      victim.tx_commit(0);
    end else begin
      if (with_lookup(round)) victim.store_random(held_line(round) + 16, 16'h00FF);
      victim.store_random(other, 16'h3C3C);
    end
    victim.delay(10);
    victim.tx_commit(1, 0);
    victim.fence();
    // a nested BEGIN that took effect would leave the thread active at depth 1
    victim.tx_begin();
    victim.tx_commit(1, 0);
    victim.signal(flag(round, 3));

    // the agent whose access the victim loses
    case (source)
      0: begin
        remote.wait_for(flag(round, 2));
        remote.store_random(line + 48, 16'h0F0F);
        remote.fence();
      end
      1: begin
        local_agent.wait_for(flag(round, 2));
        local_agent.load(line + 32);
        local_agent.fence();
      end
      2: begin
        if (by_write(round)) begin
          local_agent.wait_for(flag(round, 12));
          local_agent.store_random(blocker_line(round), 16'h0FF0);
          local_agent.store_random(line + 48, 16'hF00F);
          local_agent.signal(flag(round, 13));
        end else begin
          local_agent.wait_for(flag(round, 2));
          local_agent.store_random(line + 48, 16'hF00F);
        end
        local_agent.fence();
      end
      3: begin
        local_agent.wait_for(flag(round, 9));
        local_agent.tx_begin();
        local_agent.store_random(line + 16, 16'hF00F);
        local_agent.wait_for(flag(round, 11));
        local_agent.tx_commit(1, 0);
        local_agent.fence();
      end
      default: ;
    endcase
    local_agent.signal(flag(round, 4));

    // the entry's line and the victim's line read back from another core
    observer.wait_for(flag(round, 3));
    observer.wait_for(flag(round, 4));
    observer.load(other);
    observer.load(other + 8);
    observer.load(line + 16);
    if (source == 6) observer.load(set_line(round, 0));
    observer.fence();
    observer.signal(flag(round, 10));
  endfunction

  // store acceptance to ownership request of a missing line, from a committed transaction
  task calibrate(ewh_script victim);
    paddr_t line = line_address(3, 6790);
    ewh_port_event stored;
    ewh_miss_seen miss;
    longint first = env.cycle;
    victim.tx_begin();
    victim.store_random(line, 16'h0FF0);
    victim.tx_commit(1, 0);
    victim.fence();
    victim.signal(FlagBase - 1);
    submit(victim);
    wait_flag(FlagBase - 1);
    stored = watch.ports.first_on(WatchStore, 0, 0, line_of(line), first);
    miss   = watch.miss_of(0, 0, line_of(line), first);
    if (stored == null || miss == null)
      env.error("test", "calibration store made no ownership request");
    else own_latency = int'(miss.cycle - stored.cycle);
    env.note($sformatf(
             "ownership request taken %0d cycles after its store was accepted", own_latency));
  endtask

  virtual task body();
    ewh_script victim = script(0);
    ewh_script local_agent = script(1);
    ewh_script remote = script(4);
    ewh_script observer = script(5);

    start(0);
    calibrate(script(0));
    for (int source = 0; source < Sources; source++)
      for (int entry = 0; entry < Entries; entry++) begin
        // a snoop, drain or fill decision cannot be seen far enough ahead, so
        // its ownership rounds are predicted from earlier rounds of the source
        bit guessed = entry == 2 && source inside {0, 2, 3};
        int attempts = !guessed ? 1 : source == 2 ? DrainAttempts : Attempts;
        if (!planned(source, entry)) continue;
        for (int attempt = 0; attempt < attempts; attempt++) begin
          round_source[rounds]  = source;
          round_entry[rounds]   = entry;
          predicted[rounds]     = guessed;
          round_attempt[rounds] = attempt;
          rounds++;
        end
      end
    for (int round = 0; round < rounds; round++) begin
      if (by_write(round)) env.home.hold_fills(line_of(blocker_line(round)));
      build(round, victim, local_agent, remote, observer);
    end
    submit(victim);
    submit(local_agent);
    submit(remote);
    submit(observer);

    for (int round = 0; round < rounds && !env.stopped; round++) run_round(round);
    run_programs(100000);
    finish();
    if (env.stopped) return;
    check();
  endtask

  task run_round(int round);
    int source = round_source[round];
    int entry = round_entry[round];
    line_addr_t line = line_of(round_line(round));
    ewh_trigger trigger = null;
    // the entry is presented in the abort cycle, the ownership request's store
    // so much earlier that its request would be taken then
    int lead = entry == 2 ? own_latency : 0;

    if (source == 3) begin
      wait_flag(flag(round, 7));
      env.home.hold_fills(line);
      env.flags[flag(round, 9)] = 1;
      while (env.home.parked_count(line) == 0 && !env.stopped) env.wait_cycles(1);
      env.flags[flag(round, 8)] = 1;
    end
    if (source == 6) begin
      env.home.hold_fills(line_of(set_line(round, 8)));
      env.flags[flag(round, 6)] = 1;
    end
    wait_flag(flag(round, 1));
    if (source == 6)
      while (env.home.parked_count(line_of(set_line(round, 8))) == 0 && !env.stopped)
      env.wait_cycles(1);
    if (by_write(round))
      while (env.home.parked_count(line_of(blocker_line(round))) == 0 && !env.stopped)
      env.wait_cycles(1);
    env.wait_cycles(4);
    go_cycle[round] = env.cycle;
    decided[round]  = Never;
    case (source)
      0: trigger = watch.arm(TriggerSnoop, 0, line);
      1: trigger = null;
      2: trigger = watch.arm(TriggerDrain, 0, line);
      3: trigger = watch.arm(TriggerFill, 0, line);
      6: trigger = watch.arm(TriggerFill, 0, line_of(set_line(round, 8)));
      default: trigger = null;
    endcase
    if (by_write(round)) begin
      // The entry's lookup asks for the control port in the cycle that the
      // agent's write is granted. A lookup of the agent would need its store on
      // the one store port in the entry's cycle, so the agent's write waits
      // behind a store whose fill is released here instead. The first attempt
      // only measures the write's latency.
      longint start = env.cycle + 4 + lead;
      int attempt = round_attempt[round];
      trigger.write_op = 1;
      if (write_latency < 0) begin
        trigger.flag = flag(round, 5);
        trigger.flag_offset = 1;
      end else
        watch.schedule_flag(flag(round, 5),
                            start + write_latency + 1 - lead - 2 + drain_steps[attempt-1]);
      env.wait_cycles(int'(start - env.cycle));
      released[round] = env.cycle;
      env.home.release_fills(line_of(blocker_line(round)), env.cycle);
      for (int i = 0; i < 400 && trigger.decided == Never && !env.stopped; i++) env.wait_cycles(1);
      decided[round] = trigger.decided;
      late[round] = trigger.late;
      if (trigger.decided != Never && !entry_lookup_first(round))
        write_latency = int'(trigger.decided - released[round]);
    end else if (trigger != null && predicted[round]) begin
      // released so that the predicted decision's abort cycle meets the
      // ownership request of a store accepted own_latency cycles before it
      longint start = env.cycle + 4 + lead;
      longint expected = start + latency[source];
      if (!latency.exists(source)) begin
        env.error("test", $sformatf("no %s latency measured", source_names[source]));
        return;
      end
      watch.schedule_flag(flag(round, 5), expected + 1 - lead - 2);
      env.wait_cycles(int'(start - env.cycle));
      released[round] = env.cycle;
      if (source == 3) env.home.release_fills(line, env.cycle);
      else env.flags[flag(round, 2)] = 1;
      for (int i = 0; i < 400 && trigger.decided == Never && !env.stopped; i++) env.wait_cycles(1);
      decided[round] = trigger.decided;
      if (trigger.decided != Never) latency[source] += int'(trigger.decided - expected);
    end else if (trigger != null) begin
      trigger.flag = flag(round, 5);
      trigger.flag_offset = 1;
      released[round] = env.cycle;
      if (source == 3) env.home.release_fills(line, env.cycle);
      else if (source == 6) env.home.release_fills(line_of(set_line(round, 8)), env.cycle);
      else env.flags[flag(round, 2)] = 1;
      for (int i = 0; i < 400 && trigger.decided == Never && !env.stopped; i++) env.wait_cycles(1);
      decided[round] = trigger.decided;
      late[round] = trigger.late;
      if (trigger.decided != Never && !latency.exists(source))
        latency[source] = int'(trigger.decided - released[round]);
    end else begin
      // the load is released, or the pin raised, at a cycle chosen now, with
      // the entry's flag so that it is presented in the abort cycle
      longint start = env.cycle + 4 + lead;
      if (source == 1 || source == 5) begin
        watch.schedule_flag(flag(round, 2), start);
        decided[round] = start + 4;
      end else begin
        watch.schedule_pin(0, 0, start + 1);
        decided[round] = start + 2;
      end
      watch.schedule_flag(flag(round, 5), decided[round] + 1 - lead - 2);
    end
    wait_flag(flag(round, 3));
    env.flags[flag(round, 11)] = 1;
    wait_flag(flag(round, 10));
    wait_flag(flag(round, 4));
    done_cycle[round] = env.cycle;
  endtask

  // first lookup of the drain on a line's set from a cycle on
  function longint lookup_granted(line_addr_t line, longint first);
    foreach (watch.drain_ops[i])
    if (watch.drain_ops[i].core == 0 && watch.drain_ops[i].lookup_only &&
        watch.drain_ops[i].set == set_of(line) && watch.drain_ops[i].granted >= first)
      return watch.drain_ops[i].granted;
    return Never;
  endfunction

  function bit entry_lookup_first(int round);
    longint entry_lookup = lookup_granted(line_of(entry_line(round)), released[round]);
    longint held_lookup = lookup_granted(line_of(held_line(round)), released[round]);
    if (decided[round] == Never) return 0;
    if (with_lookup(round) && held_lookup < decided[round] - 2) return 1;
    return entry_lookup != Never && entry_lookup < decided[round] - 2;
  endfunction

  function void check();
    bit reached[string];
    for (int round = 0; round < rounds; round++) begin
      int source = round_source[round];
      int entry = round_entry[round];
      line_addr_t line = line_of(round_line(round));
      line_addr_t other = line_of(entry_line(round));
      longint go = go_cycle[round];
      longint done = done_cycle[round];
      longint pulse = watch.abort_pulse(0, 0, go);
      ewh_port_event aborted = watch.abort_of(0, 0, go, done);
      ewh_port_event stored = watch.ports.first_on(WatchStore, 0, 0, other, go, done);
      ewh_port_event request = watch.ports.first_on(WatchRequest, 0, -1, other, go, done);
      ewh_command_seen nested = watch.command_of(0, 0, TxBegin, go, done);
      ewh_miss_seen miss = watch.miss_of(0, 0, other, go);
      abort_cause_e causes[Sources] = '{
          CauseConflict, CauseConflict, CauseConflict, CauseConflict, CauseInterrupt,
          CauseDisallowed, CauseCapacity
      };
      abort_cause_e cause = causes[source];
      longint entered = entry == 1 ? (nested == null ? Never : nested.cycle) :
          (stored == null ? Never : stored.cycle);
      longint wanted = entry == 2 ? pulse - own_latency : pulse;
      string name = $sformatf("%s, %s", source_names[source], entry_names[entry]);
      string where = $sformatf(
          "round %0d (%s, line %h): decision in cycle %0d, abort pulse in cycle %0d, entry taken in cycle %0d, %s",
          round,
          name,
          source >= 5 ? abort_line(round) : line,
          decided[round],
          pulse,
          entered,
          cause_text(
              aborted
          )
      );
      if (by_write(round)) begin
        string ahead = with_lookup(round) ? ", a lookup of the victim ahead of the entry's" : "";
        where = $sformatf(
            "%s, the agent's write granted in cycle %0d and the lookup of the entry's line in cycle %0d%s",
            where,
            decided[round] == Never ? -1 : decided[round] - 2,
            lookup_granted(other, released[round]) == Never ? -1 : lookup_granted(
                other, released[round]
            ),
            ahead
        );
      end

      if (aborted == null || aborted.cause != cause || aborted.line != abort_line(round))
        fail($sformatf("%s, cause", source_names[source]), {
             where, $sformatf(": expected cause %s line %h", cause.name(), abort_line(round))});
      if (decided[round] != Never && pulse != decided[round] + 1)
        fail($sformatf("%s, abort cycle", source_names[source]), {
             where, ": expected the abort pulse in the cycle after the decision"});
      if (pulse == Never || entered != wanted || late[round]) begin
        // a predicted decision that came early or late is another attempt
        if (predicted[round])
          env.note($sformatf("%s: attempt missed, the entry was wanted in cycle %0d", where, wanted));
        else
          fail($sformatf("%s, alignment", name), {
               where, $sformatf(": expected the entry in cycle %0d", wanted)});
        continue;
      end
      reached[name] = 1;
      if (by_write(round)) env.note({where, ": aligned"});
      // a BEGIN accepted in the abort cycle is answered with the abort
      if (entry == 1) begin
        ewh_response_seen answer = watch.response_of(0, 0, RspBegin, entered + 1);
        if (answer == null || answer.response.result != TxAborted ||
            answer.response.cause != cause || answer.response.line != abort_line(round))
          fail($sformatf("%s, BEGIN answer", name), $sformatf(
               "%s: the nested BEGIN was answered %s",
               where,
               answer == null ? "never" : $sformatf(
                   "%s cause %s line %h depth %0d in cycle %0d",
                   answer.response.result.name(),
                   answer.response.cause.name(),
                   answer.response.line,
                   answer.response.depth,
                   answer.cycle
               )
               ));
      end
      // nothing of the discarded entry may ask the fabric for its line
      if (entry != 1 && request != null)
        fail($sformatf("%s, ownership request", name), $sformatf(
             "%s: line %h of the discarded store was requested in cycle %0d",
             where,
             other,
             request.cycle
             ));
      if (entry != 1 && miss != null && miss.cycle >= pulse)
        fail($sformatf("%s, MSHR allocation", name), $sformatf(
             "%s: the drain's ownership miss of line %h was taken in cycle %0d, in or after the abort cycle",
             where,
             other,
             miss.cycle
             ));
      // the store buffer empties with the discard and takes nothing after it,
      // up to the BEGIN that follows the round's fence
      begin
        ewh_command_seen after = watch.command_of(0, 0, TxBegin, pulse + 1, done);
        longint refilled = watch.hazard.first_after(watch.empty_rises[0][0], pulse + 3);
        if (after == null || refilled <= after.cycle)
          fail($sformatf("%s, store buffer", name), $sformatf(
               "%s: the store buffer emptied again in cycle %0d before the next BEGIN in cycle %0d, so a store entered it after the abort",
               where,
               refilled,
               after == null ? -1 : after.cycle
               ));
      end
    end
    foreach (reached[name]) env.note($sformatf("reached: %s", name));
    for (int source = 0; source < Sources; source++)
    for (int entry = 0; entry < Entries; entry++)
    if (planned(
            source, entry
        ) && !reached.exists(
            $sformatf("%s, %s", source_names[source], entry_names[entry])
        ))
      env.error("test", $sformatf(
                "case not reached: %s presented in the abort cycle of a %s abort",
                entry_names[entry],
                source_names[source]
                ));
    report_failures();
  endfunction
endclass

// a plain miss of the thread in flight across its abort, and a plain partial
// store written just before its BEGIN, for aborts by an interrupt pending at
// the BEGIN, an ABORT, a snoop and a load of the other thread
class test_abort_plain_work extends ewh_abort_test;
  localparam int Rounds = 8;
  localparam int FlagBase = 340000;

  string source_names[4] = '{"interrupt", "ABORT", "snoop", "load pipe"};
  longint go_cycle[int];
  longint done_cycle[int];

  function new(ewh_env env);
    super.new(env);
  endfunction

  function int flag(int round, int step);
    return FlagBase + 20 * round + step;
  endfunction

  function int source_of(int round);
    return round % 4;
  endfunction

  function paddr_t held_line(int round);
    return line_address((23 + 13 * round) % 128, 6800 + round);
  endfunction

  function paddr_t plain_line(int round);
    return line_address((25 + 13 * round) % 128, 6850 + round);
  endfunction

  function paddr_t missed_line(int round);
    return line_address((27 + 13 * round) % 128, 6900 + round);
  endfunction

  virtual task body();
    ewh_script victim = script(0);
    ewh_script local_reader = script(1);
    ewh_script remote = script(4);
    ewh_script observer = script(5);

    start(0);
    for (int round = 0; round < Rounds; round++) begin
      int source = source_of(round);
      paddr_t line = held_line(round);
      paddr_t plain = plain_line(round);
      paddr_t missed = missed_line(round);
      env.home.hold_fills(line_of(missed));
      victim.wait_for(flag(round, 0));
      victim.store_random(line);
      victim.store_random(plain);
      victim.fence();
      victim.load(missed + 8);
      victim.store_random(plain + 16, 16'h0FF0);
      if (source == 0) victim.interrupt(30);
      victim.tx_begin();
      victim.store_random(line + 16, 16'h00FF);
      if (source == 1) victim.tx_abort(8'(8'h40 + round));
      else begin
        victim.delay(30);
        victim.signal(flag(round, 1));
        victim.wait_for(flag(round, 9));
        victim.tx_commit(1, 0);
      end
      victim.fence();
      victim.signal(flag(round, 3));
      if (source == 2) begin
        remote.wait_for(flag(round, 2));
        remote.store_random(line + 48, 16'h0F0F);
        remote.fence();
      end
      if (source == 3) begin
        local_reader.wait_for(flag(round, 2));
        local_reader.load(line + 32);
        local_reader.fence();
      end
      observer.wait_for(flag(round, 3));
      observer.load(plain + 16);
      observer.load(plain + 24);
      observer.load(missed + 8);
      observer.fence();
      observer.signal(flag(round, 10));
    end
    submit(victim);
    submit(local_reader);
    submit(remote);
    submit(observer);

    for (int round = 0; round < Rounds && !env.stopped; round++) begin
      int source = source_of(round);
      go_cycle[round] = env.cycle;
      env.flags[flag(round, 0)] = 1;
      if (source >= 2) begin
        wait_flag(flag(round, 1));
        env.flags[flag(round, 2)] = 1;
      end
      for (
          int i = 0; i < 2000 && watch.abort_of(0, 0, go_cycle[round]) == null && !env.stopped; i++
      )
      env.wait_cycles(1);
      env.wait_cycles(20);
      env.home.release_fills(line_of(missed_line(round)), env.cycle);
      env.flags[flag(round, 9)] = 1;
      wait_flag(flag(round, 3));
      wait_flag(flag(round, 10));
      env.wait_cycles(20);
      done_cycle[round] = env.cycle;
    end
    run_programs(100000);
    finish();
    if (env.stopped) return;
    check();
  endtask

  function void check();
    int reached[int];
    abort_cause_e causes[4] = '{CauseInterrupt, CauseExplicit, CauseConflict, CauseConflict};
    for (int round = 0; round < Rounds; round++) begin
      int source = source_of(round);
      longint go = go_cycle[round];
      longint done = done_cycle[round];
      longint pulse = watch.abort_pulse(0, 0, go);
      ewh_port_event aborted = watch.abort_of(0, 0, go, done);
      ewh_load_seen missed = watch.load_of(0, 0, line_of(missed_line(round)), go);
      ewh_command_seen began = watch.command_of(0, 0, TxBegin, go, done);
      // the partial store is the last store to its line before the BEGIN
      ewh_port_event stored = null;
      longint written;
      string where;
      foreach (watch.ports.events[i])
      if (watch.ports.events[i].kind == WatchStore && watch.ports.events[i].core == 0 &&
          watch.ports.events[i].thread == 0 && watch.ports.events[i].line == line_of(
              plain_line(round)
          ) && watch.ports.events[i].cycle >= go && began != null &&
              watch.ports.events[i].cycle < began.cycle)
        stored = watch.ports.events[i];
      written = stored == null ? Never :
          watch.hazard.first_after(watch.empty_rises[0][0], stored.cycle + 1);
      where = $sformatf(
          "round %0d (%s): plain miss accepted in cycle %0d answered in cycle %0d, plain store accepted in cycle %0d and written by cycle %0d, BEGIN accepted in cycle %0d, abort pulse in cycle %0d, %s",
          round,
          source_names[source],
          missed == null ? -1 : missed.accepted,
          missed == null ? -1 : missed.answered,
          stored == null ? -1 : stored.cycle,
          written,
          began == null ? -1 : began.cycle,
          pulse,
          cause_text(
              aborted
          )
      );
      env.note(where);
      if (aborted == null || aborted.cause != causes[source])
        fail($sformatf("%s, cause", source_names[source]), {
             where, $sformatf(": expected cause %s", causes[source].name())});
      if (missed == null || stored == null || began == null || pulse == Never) begin
        fail("alignment", {where, ": an access, the BEGIN or the abort is missing"});
        continue;
      end
      if (missed.answered == Never || missed.status != LoadOk)
        fail("plain miss", {where, ": the plain miss was not answered with data"});
      if (missed.accepted >= pulse || missed.answered <= pulse || written > began.cycle) begin
        fail("alignment", {
             where,
             ": the miss was not in flight across the abort, or the store was written after the BEGIN"
             });
        continue;
      end
      reached[source] = 1;
    end
    for (int source = 0; source < 4; source++)
    if (!reached.exists(source))
      env.error("test", $sformatf(
                "case not reached: a plain miss in flight across a %s abort", source_names[source]
                ));
    report_failures();
  endfunction
endclass

// a Cancel of a ReadUnique whose transaction aborted arrives while its thread
// runs a new transaction, which it must leave alone
class test_abort_stale_cancel extends ewh_abort_test;
  localparam int Rounds = 2;
  localparam int unsigned Budget = 128;
  localparam int FlagBase = 350000;

  longint go_cycle[int];
  longint done_cycle[int];

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.latency_min = 2;
  endfunction

  function int flag(int round, int step);
    return FlagBase + 20 * round + step;
  endfunction

  function paddr_t held_line(int round);
    return line_address(41 + 17 * round, 6950 + round);
  endfunction

  function paddr_t own_line(int round);
    return line_address(43 + 17 * round, 6960 + round);
  endfunction

  virtual task body();
    ewh_script holder = script(4);
    ewh_script victim = script(0);

    start(1, Budget);
    for (int round = 0; round < Rounds; round++) begin
      paddr_t line = held_line(round);
      paddr_t own = own_line(round);
      holder.wait_for(flag(round, 0));
      holder.tx_begin();
      holder.store_random(line);
      holder.delay(5);
      holder.signal(flag(round, 1));
      holder.wait_for(flag(round, 9));
      holder.tx_commit(1, 0);
      holder.fence();
      holder.signal(flag(round, 3));

      victim.wait_for(flag(round, 1));
      victim.delay(5);
      victim.tx_begin();
      victim.store_random(line + 16, 16'hFF00);
      victim.delay(30);
      if (round == 0) begin
        victim.interrupt(3);
        victim.delay(10);
        victim.tx_commit(1, 0);
      end else victim.tx_abort(8'h5C);
      victim.tx_begin();
      victim.load(own);
      victim.store_random(own + 16, 16'h00F0);
      victim.delay(4 * Budget + 200);
      victim.tx_commit(1, 0);
      victim.fence();
      victim.signal(flag(round, 2));
    end
    submit(holder);
    submit(victim);

    for (int round = 0; round < Rounds && !env.stopped; round++) begin
      go_cycle[round] = env.cycle;
      env.flags[flag(round, 0)] = 1;
      wait_flag(flag(round, 2));
      env.flags[flag(round, 9)] = 1;
      wait_flag(flag(round, 3));
      done_cycle[round] = env.cycle;
    end
    run_programs(100000);
    finish();
    if (env.stopped) return;
    check();
  endtask

  function void check();
    abort_cause_e causes[Rounds] = '{CauseInterrupt, CauseExplicit};
    for (int round = 0; round < Rounds; round++) begin
      line_addr_t line = line_of(held_line(round));
      longint go = go_cycle[round];
      longint done = done_cycle[round];
      ewh_port_event aborted = watch.abort_of(0, 0, go, done);
      ewh_command_seen first = watch.command_of(0, 0, TxBegin, go, done);
      ewh_command_seen second = first == null ? null : watch.command_of(
          0, 0, TxBegin, first.cycle + 1, done
      );
      ewh_command_seen commit = second == null ? null : watch.command_of(
          0, 0, TxCommit, second.cycle + 1, done
      );
      ewh_port_event cancel = watch.cancel_of(0, line, go);
      ewh_port_event committed = second == null ? null : watch.commit_of(0, 0, second.cycle, done);
      int aborts = watch.aborts_in(0, 0, go, done);
      string where = $sformatf(
          "round %0d (line %h): first abort %s, second BEGIN in cycle %0d, its COMMIT in cycle %0d, Cancel in cycle %0d, %0d aborts",
          round,
          line,
          cause_text(
              aborted
          ),
          second == null ? -1 : second.cycle,
          commit == null ? -1 : commit.cycle,
          cancel == null ? -1 : cancel.cycle,
          aborts
      );
      env.note(where);
      if (aborted == null || aborted.cause != causes[round])
        fail("first abort", {where, $sformatf(": expected cause %s", causes[round].name())});
      if (second == null || commit == null || cancel == null || cancel.cycle <= second.cycle ||
          cancel.cycle >= commit.cycle) begin
        fail("alignment", {where, ": the Cancel did not arrive during the second transaction"});
        continue;
      end
      if (aborts != 1 || committed == null)
        fail("new transaction aborted", {
             where, ": expected one abort and the second transaction's commit"});
    end
    report_failures();
  endfunction
endclass

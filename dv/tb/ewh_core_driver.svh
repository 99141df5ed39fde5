class ewh_load_flight;
  int               id;
  int               thread;
  ewh_op            op;
  int               index;
  longint           accepted       = -1;
  longint           issued         = -1;
  int               port;
  bit               transactional;
  ewh_tx_record     tx;
  bit               dead;
  bit               discarded;
  bit               replay;
  ewh_access_record access;
endclass

// a load response of the last cycles, kept until the thread's abort cycle is known
class ewh_load_answer;
  ewh_load_flight flight;
  ewh_tx_record   tx;
  int             port;
  longint         accepted;
  longint         cycle;
  load_status_e   status;
endclass

class ewh_interval;
  longint first;
  longint last;
endclass

class ewh_thread_state;
  int                   agent;
  int                   thread;
  ewh_program           programs           [$];
  ewh_op                ops                [$];
  bit                   done               [$];
  int                   pc;

  thread_state_e        state                   = ThreadIdle;
  int                   depth;
  int unsigned          consecutive;
  abort_cause_e         pending_cause;
  logic           [7:0] pending_code;
  line_addr_t           pending_line;

  int                   cmd_index               = -2;
  bit                   cmd_waiting;
  tx_op_e               cmd_op;
  logic           [7:0] cmd_code;
  longint               cmd_accepted;
  bit                   ack_needed;

  ewh_tx_record         tx;
  int                   retries;
  ewh_load_flight       loads[int];
  int                   free_ids           [$];
  ewh_load_flight       replays            [$];
  ewh_load_answer       answers            [$];
  ewh_tx_record         history            [$];
  longint               delay_until;
  longint               last_store_accepted     = -1;
  bit                   store_kept;
  bit                   empty_seen;

  bit                   auto_ack                = 1;
  int                   block_start             = -1;
  int                   accepted_index          = -1;
  int                   block_end               = -1;
  bit                   block_retry;
  timestamp_t           age_time;
  bit                   age_kept;
  bit                   last_conflict;
  timestamp_t           recent_ages        [$];
  longint               cmd_time_cycle;
  timestamp_t           cmd_time;
  longint               interrupt_until         = -1;
  ewh_interval          interrupt_visible  [$];
  longint               interrupt_deadline      = Never;
  longint               interrupt_first         = Never;

  // retry predictor
  int unsigned          run;
  int                   unit                    = 64;
  bit                   cmd_abandon;
  bit                   after_abort;
  longint               abort_cycle             = -1;
  longint               hold_end                = -1;
  int unsigned          hold_bound;
  bit                   hold_due;
  bit             [2:0] empty_history;
  bit                   held_last;
  int unsigned          held_cycles;
  int unsigned          held_begins;
  int unsigned          held_span;
  int unsigned          held_span_max;

  function bit quiet();
    return loads.size() == 0 && replays.size() == 0;
  endfunction

  function bit finished();
    return programs.size() == 0 && pc >= ops.size() && loads.size() == 0 && cmd_index == -2 &&
        !cmd_waiting && !ack_needed && state == ThreadIdle;
  endfunction

  function bit interrupt_in(longint first, longint last);
    foreach (interrupt_visible[i]) begin
      if (interrupt_visible[i].last >= first && interrupt_visible[i].first <= last) return 1;
    end
    return 0;
  endfunction
endclass

class ewh_abort_note;
  int           thread;
  abort_cause_e cause;
  line_addr_t   line;
  longint       cycle;
  int unsigned  run;
  retry_hint_e  hint;
  int unsigned  consecutive;
  bit [1:0]     winners;
  int unsigned  hold_bound;
  bit           hold_due;
endclass

class ewh_core_driver;
  ewh_env             env;
  ewh_tb_cfg          cfg;
  ewh_model           model;
  virtual ewh_core_if vif;
  int                 core;
  ewh_thread_state    threads               [            2];

  ewh_load_flight     load_present          [    LoadPorts];
  int                 store_thread                               = -1;
  int                 store_index           [            2];
  int unsigned        resets;
  int                 cmd_thread                                 = -1;
  bit                 enabled                                    = 1;
  bit                 predictor_on;

  // figures
  longint unsigned    loads_accepted;
  longint unsigned    loads_ok;
  longint unsigned    load_errors;
  longint unsigned    hits;
  longint unsigned    misses;
  longint unsigned    replays;
  longint unsigned    stores_accepted;
  longint unsigned    commits;
  longint unsigned    aborts;
  longint unsigned    abort_causes          [abort_cause_e];
  int unsigned        thread_commits        [            2];
  int unsigned        thread_aborts         [            2] [8];
  longint             begin_cycles          [            2] [$];
  longint             end_cycles            [            2] [$];
  int                 commit_latency_max;
  int                 abort_latency_max;
  int                 interrupt_latency_max;
  bit                 require_hits;
  int unsigned        outside_conflicts;
  int                 conflict_run          [            2];
  int                 conflict_run_max;
  int                 thread_conflict_run_max [          2];
  longint unsigned    aborted_cycles        [            2];
  ewh_abort_note      abort_log             [            $];
  longint unsigned    thread_bytes          [            2];
  int unsigned        holds_drawn           [            2];
  int unsigned        ambiguous_winners;
  int unsigned        abandons              [            2];
  int unsigned        abandons_after_conflict [          2];
  int unsigned        aborted_answers_hold_due [         2];
  bit                 begin_presented       [            2];

  bit                 trace;

  function new(ewh_env env, int core);
    this.env = env;
    trace = $test$plusargs("trace_tx");
    this.cfg = env.cfg;
    this.model = env.model;
    this.core = core;
    reset();
  endfunction

  function void reset();
    resets++;
    for (int t = 0; t < 2; t++) begin
      ewh_thread_state previous = threads[t];
      threads[t] = new();
      threads[t].agent = 2 * core + t;
      threads[t].thread = t;
      for (int id = 0; id < 64; id++) threads[t].free_ids.push_back(id);
    end
    for (int p = 0; p < LoadPorts; p++) load_present[p] = null;
    store_thread = -1;
    cmd_thread   = -1;
    predictor_on = 0;
    abort_log.delete();
    for (int t = 0; t < 2; t++) begin
      thread_commits[t] = 0;
      foreach (thread_aborts[t][c]) thread_aborts[t][c] = 0;
      aborted_cycles[t] = 0;
      thread_conflict_run_max[t] = 0;
      begin_cycles[t].delete();
      end_cycles[t].delete();
    end
  endfunction

  function void add_program(int thread, ewh_program next_program);
    threads[thread].programs.push_back(next_program);
  endfunction

  function bit finished();
    return threads[0].finished() && threads[1].finished();
  endfunction

  function string where(int thread);
    return $sformatf("core %0d thread %0d", core, thread);
  endfunction

  // sampling at the end of cycle `now`

  function void sample (longint now);
    bit begin_taken[2];
    for (int t = 0; t < 2; t++) begin
      ewh_thread_state st = threads[t];
      begin_presented[t] = cmd_thread == t && st.cmd_op == TxBegin && st.state == ThreadIdle &&
          !st.ack_needed && !st.cmd_waiting;
      begin_taken[t] = vif.tx_cmd_ready[t];
      if (cmd_thread == t && st.state == ThreadAborted && !st.cmd_waiting && !vif.tx_cmd_ready[t])
        env.error($sformatf("core %0d command port", core), $sformatf(
                  "%s of thread %0d in the aborted state not accepted at once", st.cmd_op.name(), t));
      if (cmd_thread == t && st.state == ThreadAborted && !st.cmd_waiting && st.hold_due &&
          st.cmd_op != TxAck && vif.tx_cmd_ready[t])
        aborted_answers_hold_due[t]++;
    end
    for (int p = 0; p < LoadPorts; p++) begin
      if (load_present[p] != null && vif.load_req_ready[p]) accept_load(load_present[p], p, now);
    end
    if (store_thread >= 0 && vif.store_req_ready[store_thread]) accept_store(store_thread, now);
    if (cmd_thread >= 0 && vif.tx_cmd_ready[cmd_thread]) accept_command(cmd_thread, now);

    for (int p = 0; p < LoadPorts; p++) begin
      if (vif.load_rsp_valid[p]) load_response(p, vif.load_rsp[p], now);
    end
    for (int t = 0; t < 2; t++) begin
      if (vif.tx_rsp_valid[t]) tx_response(t, vif.tx_rsp[t], now);
    end
    for (int t = 0; t < 2; t++) begin
      if (threads[t].store_kept && threads[t].last_store_accepted == now - 1 && vif.store_buffer_empty[t])
        env.error($sformatf("core %0d store port", core), $sformatf(
                  "store buffer of thread %0d empty in the cycle after a store was accepted", t));
      threads[t].empty_seen = vif.store_buffer_empty[t];
      if (env.flips != null && vif.store_buffer_empty[t]) env.flips.empty_at[core][t] = now;
      threads[t].empty_history = {threads[t].empty_history[1:0], vif.store_buffer_empty[t]};
      if (vif.store_buffer_empty[t]) model.stores_visible(threads[t].agent, now);
      check_interrupt(threads[t], now);
      check_hold(threads[t], begin_presented[t], begin_taken[t], now);
    end
  endfunction

  // An outer BEGIN after a conflict abort may wait only while the hold drawn in the abort
  // cycle can last. The abort cycle is taken as the cycle before the response, its latest
  // possible place, so the bound is never tighter than the specification's.
  function void check_hold(ewh_thread_state st, bit presented, bit taken, longint now);
    // no port takes a transfer before the first cycle after reset
    bit held = presented && !taken && now >= env.release_edge + 4;
    if (held) begin
      st.held_cycles++;
      if (!st.held_last) begin
        st.held_begins++;
        st.held_span = 0;
      end
      st.held_span++;
      if (st.held_span > st.held_span_max) st.held_span_max = st.held_span;
    end
    st.held_last = held;
    if (!held || !st.after_abort || now <= st.hold_end || st.empty_history != 3'b111 ||
        st.last_store_accepted >= now - 3)
      return;
    env.error($sformatf("core %0d command port", core), $sformatf(
              "outer BEGIN of thread %0d not accepted in cycle %0d, the hold of the abort in cycle %0d ends by cycle %0d (run %0d, unit %0d, K %0d, cap %0d, bound %0d, predictor %0d)",
              st.thread,
              now,
              st.abort_cycle,
              st.hold_end,
              st.run,
              st.unit,
              cfg.backoff_limit,
              cfg.hold_cap,
              st.hold_bound,
              predictor_on
              ));
    st.hold_end = Never;
  endfunction

  // the longest hold the specification allows for run k
  function int unsigned hold_limit(int unsigned k, int unit);
    int unsigned n = k < cfg.backoff_limit ? k : cfg.backoff_limit;
    longint unsigned limit = ((longint'(1) << n) - 1) * longint'(unit);
    return limit < cfg.hold_cap ? int'(limit) : cfg.hold_cap;
  endfunction

  // who could have won a conflict on the line: bit 1 a transactional request, bit 0 a plain one
  function bit could_win(ewh_access_record access, ewh_tx_record tx, line_addr_t line, longint now);
    if (access.agent == tx.agent || access.accepted > now) return 0;
    if (model.set_until(access) < tx.begin_accepted) return 0;
    return access.write || tx.write_lines.exists(line);
  endfunction

  // One winner of each kind is enough, so the transactional accesses are searched newest first
  // and the plain ones in their own list, which keeps long runs on a few lines fast.
  function bit [1:0] winner_kinds(ewh_thread_state st, line_addr_t line, longint now);
    bit [1:0] kinds = '0;
    ewh_tx_record tx = st.tx;
    if (env.home.cancelled(core, line, tx.begin_accepted)) kinds[1] = 1;
    if (!kinds[1] && model.accesses.exists(line)) begin
      for (int i = model.accesses[line].size() - 1; i >= 0; i--) begin
        ewh_access_record access = model.accesses[line][i];
        if (access.tx != null && could_win(access, tx, line, now)) begin
          kinds[1] = 1;
          break;
        end
      end
    end
    if (model.plain_accesses.exists(line)) begin
      foreach (model.plain_accesses[line][i]) begin
        if (could_win(model.plain_accesses[line][i], tx, line, now)) begin
          kinds[0] = 1;
          break;
        end
      end
    end
    if (kinds == '0) kinds = 2'b11;
    return kinds;
  endfunction

  function void check_run(ewh_thread_state st, tx_rsp_t rsp);
    retry_hint_e hint = st.run >= cfg.fallback_run ? HintFallBack : HintRetry;
    if (int'(rsp.run) != st.run || rsp.hint != hint)
      env.error($sformatf("core %0d tx response %0d", core, st.thread), $sformatf(
                "%s %s reports run %0d hint %s, expected run %0d hint %s (threshold %0d)",
                rsp.op.name(),
                rsp.result.name(),
                rsp.run,
                rsp.hint.name(),
                st.run,
                hint.name(),
                cfg.fallback_run
                ));
  endfunction

  function void accept_load(ewh_load_flight flight, int port, longint now);
    ewh_thread_state st = threads[flight.thread];
    line_addr_t line = line_of(flight.op.addr);
    env.progress(now);
    loads_accepted++;
    flight.accepted = now;
    flight.op.accepted_at = now;
    if (flight.op.first_accepted_at < 0) flight.op.first_accepted_at = now;
    flight.port = port;
    flight.replay = 0;
    flight.op.loaded_valid = 0;
    if (flight.index >= 0) st.done[flight.index] = 1;
    flight.index = -1;
    foreach (st.replays[i]) begin
      if (st.replays[i] == flight) begin
        st.replays.delete(i);
        break;
      end
    end
    flight.transactional = st.state == ThreadActive;
    flight.tx = flight.transactional ? st.tx : null;
    if (env.tag_flips != null)
      env.tag_flips.load_accepted(core, port, flight.op, st.state != ThreadIdle || st.ack_needed,
                                  now);
    if (st.state == ThreadAborted || st.ack_needed) begin
      flight.dead = 1;
      flight.discarded = st.state == ThreadAborted;
    end
    flight.access = model.log_access(line, st.agent, 0, now);
    if (flight.transactional) begin
      if (flight.op.kind == OpDeviceLoad) begin
        st.tx.device_lines.push_back(line);
        if (st.tx.device_accepted == Never) st.tx.device_accepted = now;
      end else st.tx.touch(line, 0);
    end
  endfunction

  function void accept_store(int thread, longint now);
    ewh_thread_state st = threads[thread];
    ewh_op op = st.ops[store_index[thread]];
    line_addr_t line = line_of(op.addr);
    env.progress(now);
    stores_accepted++;
    st.done[store_index[thread]] = 1;
    st.last_store_accepted = now;
    st.store_kept = st.state == ThreadIdle && !st.ack_needed;
    if (st.ack_needed) return;
    thread_bytes[thread] += $countones(op.mask);
    if (st.state == ThreadActive) begin
      if (op.kind == OpDeviceStore) begin
        st.tx.device_lines.push_back(line);
        if (st.tx.device_accepted == Never) st.tx.device_accepted = now;
      end else begin
        ewh_store_record write = new();
        write.agent = st.agent;
        write.order = now;
        write.chunk = op.addr;
        write.data  = op.data;
        write.mask  = op.mask;
        if (env.flips != null) env.flips.stored(core, thread, op.addr);
        st.tx.writes.push_back(write);
        st.tx.touch(line, 1);
        st.tx.store_access.push_back(model.log_access(line, st.agent, 1, now));
      end
    end else if (op.kind == OpDeviceStore) begin
      env.home.expect_device_store(core, thread, op);
    end else begin
      if (env.flips != null) env.flips.stored(core, thread, op.addr);
      void'(model.plain_store(st.agent, now, op.addr, op.data, op.mask));
      void'(model.log_access(line, st.agent, 1, now));
    end
  endfunction

  function void accept_command(int thread, longint now);
    ewh_thread_state st = threads[thread];
    env.progress(now);
    if (st.cmd_index >= 0) st.done[st.cmd_index] = 1;
    st.accepted_index = st.cmd_index;
    st.cmd_waiting = 1;
    st.cmd_accepted = now;
    st.cmd_time = env.current_time;
    if (st.cmd_op == TxBegin && st.state == ThreadIdle && !vif.store_buffer_empty[thread])
      env.error($sformatf("core %0d command port", core), $sformatf(
                "outer BEGIN of thread %0d accepted while its store buffer is not empty", thread));
  endfunction

  // load responses

  function void load_response(int port, load_rsp_t rsp, longint now);
    ewh_thread_state st = threads[rsp.thread];
    ewh_load_flight flight;
    int latency;
    if (!st.loads.exists(int'(rsp.id)) || st.loads[int'(rsp.id)].accepted < 0) begin
      env.error($sformatf("core %0d load port %0d", core, port), $sformatf(
                "response for thread %0d load ID %0d, which awaits no response", rsp.thread, rsp.id
                ));
      return;
    end
    flight  = st.loads[int'(rsp.id)];
    latency = int'(now - flight.accepted);
    env.progress(now);
    if (env.tag_flips != null)
      env.tag_flips.load_answered(core, flight.port, flight.accepted, rsp.status, latency);
    if (flight.discarded)
      env.error($sformatf("core %0d load port %0d", core, port), $sformatf(
                "load %h of %s accepted in the aborted state in cycle %0d was answered",
                flight.op.addr,
                where(
                    flight.thread
                ),
                flight.accepted
                ));
    else if (flight.transactional && flight.tx != null && flight.tx.aborted)
      late_answer(port, flight, flight.accepted, rsp.status, now, flight.tx.aborted_at);
    keep_answer(st, flight, port, rsp.status, now);
    if (latency < HitLatency)
      env.error($sformatf("core %0d load port %0d", core, port), $sformatf(
                "load %h of %s answered %0d cycles after acceptance in cycle %0d",
                flight.op.addr,
                where(
                    flight.thread
                ),
                latency,
                flight.accepted
                ));

    if (rsp.status == LoadReplay) begin
      replays++;
      flight.op.replays++;
      // a transactional miss to a lost word is replayed when its fill arrives, with an error abort
      if ((latency != HitLatency || port != flight.port) &&
          !(flight.transactional && model.line_may_be_poisoned(line_of(flight.op.addr))))
        env.error($sformatf("core %0d load port %0d", core, port), $sformatf(
                  "replay of load %h of %s accepted in cycle %0d on port %0d came after %0d cycles",
                  flight.op.addr,
                  where(
                      flight.thread
                  ),
                  flight.accepted,
                  flight.port,
                  latency
                  ));
      flight.accepted = -1;
      flight.replay   = 1;
      if (flight.dead || st.ack_needed) begin
        st.loads.delete(flight.id);
        st.free_ids.push_back(flight.id);
      end else st.replays.push_back(flight);
      return;
    end

    if (!(rsp.status inside {LoadOk, LoadError}))
      env.error(
          $sformatf("core %0d load port %0d", core, port), $sformatf(
          "load %h of %s answered with status %0d", flight.op.addr, where(flight.thread), rsp.status
          ));
    flight.op.status = rsp.status;
    flight.op.answered = 1;
    flight.op.answered_port = port;
    if (rsp.status == LoadError) begin
      load_errors++;
      if (rsp.data != '0)
        env.error($sformatf("core %0d load port %0d", core, port), $sformatf(
                  "load %h of %s answered LoadError with data %h",
                  flight.op.addr,
                  where(
                      flight.thread
                  ),
                  rsp.data
                  ));
      if (flight.transactional && !flight.dead)
        env.error($sformatf("core %0d load port %0d", core, port), $sformatf(
                  "transactional load %h of %s accepted in cycle %0d answered LoadError instead of a replay and an abort",
                  flight.op.addr,
                  where(
                      flight.thread
                  ),
                  flight.accepted
                  ));
    end else loads_ok++;
    if (!flight.dead && rsp.status == LoadOk) begin
      thread_bytes[flight.thread] += size_bytes(flight.op.size);
      flight.op.loaded = rsp.data;
      flight.op.loaded_valid = 1;
    end
    if (latency == HitLatency) begin
      hits++;
      if (env.flips != null && rsp.status == LoadOk && flight.op.kind == OpLoad)
        env.flips.hit(core, flight.op.addr, flight.accepted);
      if (port != flight.port)
        env.error($sformatf("core %0d load port %0d", core, port), $sformatf(
                  "hit of load accepted on port %0d answered on port %0d", flight.port, port));
    end else begin
      misses++;
      if (require_hits)
        env.error($sformatf("core %0d load port %0d", core, port), $sformatf(
                  "load %h of %s accepted in cycle %0d answered after %0d cycles in a hit stream",
                  flight.op.addr,
                  where(
                      flight.thread
                  ),
                  flight.accepted,
                  latency
                  ));
    end
    flight.access.done = now;
    flight.op.latency = latency;
    st.loads.delete(flight.id);
    st.free_ids.push_back(flight.id);
    check_load_data(st, flight, rsp.data, now, port, rsp.status == LoadError);
  endfunction

  // The abort cycle is known only from the abort response a cycle later, so the responses of
  // that cycle are kept and judged when it arrives.
  function void keep_answer(ewh_thread_state st, ewh_load_flight flight, int port,
                            load_status_e status, longint now);
    ewh_load_answer answer;
    while (st.answers.size() > 0 && st.answers[0].cycle < now - 1) void'(st.answers.pop_front());
    if (!flight.transactional || flight.tx == null || flight.tx.aborted) return;
    answer = new();
    answer.flight = flight;
    answer.tx = flight.tx;
    answer.port = port;
    answer.accepted = flight.accepted;
    answer.cycle = now;
    answer.status = status;
    st.answers.push_back(answer);
  endfunction

  function void late_answer(int port, ewh_load_flight flight, longint accepted,
                            load_status_e status, longint now, longint abort_cycle);
    if (now <= abort_cycle) return;
    env.error($sformatf("core %0d load port %0d", core, port), $sformatf(
              "transactional load %h of %s accepted in cycle %0d answered %s in cycle %0d, after the abort cycle %0d",
              flight.op.addr,
              where(
                  flight.thread
              ),
              accepted,
              status.name(),
              now,
              abort_cycle
              ));
  endfunction

  function void check_load_data(ewh_thread_state st, ewh_load_flight flight, logic [63:0] data,
                                longint now, int port, bit error);
    int bytes = size_bytes(flight.op.size);
    string unit = $sformatf("core %0d load port %0d", core, port);
    if (flight.op.expect_error != error)
      env.error(unit, $sformatf(
                "load %h of %s accepted in cycle %0d answered %s, expected %s",
                flight.op.addr,
                where(
                    flight.thread
                ),
                flight.accepted,
                error ? "LoadError" : $sformatf(
                    "LoadOk with %h", data
                ),
                flight.op.expect_error ? "LoadError" : "LoadOk"
                ));
    else if (flight.op.expect_data && !error && data !== flight.op.expected)
      env.error(unit, $sformatf(
                "load %h of %s accepted in cycle %0d returned %h, expected %h",
                flight.op.addr,
                where(
                    flight.thread
                ),
                flight.accepted,
                data,
                flight.op.expected
                ));
    if (bytes < 8 && (data >> (8 * bytes)) != 0)
      env.error(unit, $sformatf(
                "load %h size %0d returned %h, nonzero above its size", flight.op.addr, bytes, data
                ));
    if (flight.op.kind == OpDeviceLoad) begin
      if (error) env.error(unit, $sformatf("device load %h answered LoadError", flight.op.addr));
      else if (flight.transactional)
        env.error(unit, $sformatf(
                  "device load %h of active %s was answered", flight.op.addr, where(flight.thread)
                  ));
      else begin
        string failure = env.home.take_device_read(core, flight.op.addr, bytes, data);
        if (failure != "") env.error(unit, failure);
      end
      return;
    end
    begin
      ewh_load_record record = new();
      string failure;
      record.agent = st.agent;
      record.addr = flight.op.addr;
      record.bytes = bytes;
      record.data = data;
      record.accepted = flight.accepted;
      record.responded = now;
      record.transactional = flight.transactional;
      record.error = error;
      record.tx = flight.tx;
      record.fixed_mask = '0;
      record.fixed_data = '0;
      if (flight.transactional && flight.tx != null) begin
        foreach (flight.tx.writes[w]) begin
          ewh_store_record write = flight.tx.writes[w];
          if (write.order > flight.accepted) continue;
          for (int i = 0; i < bytes; i++) begin
            paddr_t addr = flight.op.addr + paddr_t'(i);
            if (chunk_of(addr) == write.chunk && write.mask[addr[3:0]]) begin
              record.fixed_mask[i] = 1;
              record.fixed_data[8*i+:8] = write.data[8*addr[3:0]+:8];
            end
          end
        end
      end
      failure = model.check_load(record);
      if (failure != "")
        env.error(unit, $sformatf(
                  "%s load %h size %0d of %s accepted in cycle %0d: %s",
                  flight.transactional ? "transactional" : "plain",
                  flight.op.addr,
                  bytes,
                  where(
                      flight.thread
                  ),
                  flight.accepted,
                  failure
                  ));
      if (flight.transactional && flight.tx != null && !error) flight.tx.reads.push_back(record);
    end
  endfunction

  // transaction responses

  function void tx_response(int thread, tx_rsp_t rsp, longint now);
    ewh_thread_state st = threads[thread];
    string unit = $sformatf("core %0d tx response %0d", core, thread);
    env.progress(now);
    if (trace)
      $display(
          "cycle %0d core %0d thread %0d %s %s cause %s line %h depth %0d run %0d",
          now,
          core,
          thread,
          rsp.op.name(),
          rsp.result.name(),
          rsp.cause.name(),
          rsp.line,
          rsp.depth,
          rsp.consecutive_aborts
      );
    if (rsp.thread != thread_t'(thread))
      env.error(unit, $sformatf("response carries thread %0d", rsp.thread));

    if (rsp.op == RspAbortEvent) begin
      if (st.state != ThreadActive) begin
        env.error(unit, $sformatf(
                  "abort event (%s) while the thread is %s", rsp.cause.name(), st.state.name()));
        return;
      end
      if (rsp.result != TxAborted) env.error(unit, "abort event without result aborted");
      take_abort(st, rsp, now, 0);
      check_run(st, rsp);
      return;
    end

    if (!st.cmd_waiting) begin
      env.error(unit, $sformatf("%s response with no command awaiting one", rsp.op.name()));
      return;
    end
    begin
      tx_op_e op = st.cmd_op;
      int latency = int'(now - st.cmd_accepted);
      tx_rsp_op_e expected_op = op == TxBegin ? RspBegin : op == TxCommit ? RspCommit :
          op == TxAbort ? RspAbort : RspAck;
      st.cmd_waiting = 0;
      st.cmd_index   = -2;
      if (latency < 1 || latency > CommandLatency)
        env.error(unit, $sformatf(
                  "%s accepted in cycle %0d answered after %0d cycles",
                  op.name(),
                  st.cmd_accepted,
                  latency
                  ));
      if (rsp.op != expected_op) begin
        env.error(unit, $sformatf("%s answered with %s", op.name(), rsp.op.name()));
        return;
      end
      if (op == TxCommit && st.state == ThreadActive && st.depth == 1 && latency > commit_latency_max)
        commit_latency_max = latency;
      if (op == TxAbort && st.state == ThreadActive && latency > abort_latency_max)
        abort_latency_max = latency;
      command_outcome(st, op, rsp, now);
      check_run(st, rsp);
    end
  endfunction

  function void expect_fields(ewh_thread_state st, tx_rsp_t rsp, tx_result_e result, int depth,
                              string what);
    string unit = $sformatf("core %0d tx response %0d", core, st.thread);
    if (rsp.result != result || int'(rsp.depth) != depth || rsp.cause != CauseNone ||
        rsp.code != 0 || rsp.line != 0 || int'(rsp.consecutive_aborts) != st.consecutive)
      env.error(unit, $sformatf(
                "%s: got result %s depth %0d cause %s code %h line %h consecutive %0d, expected %s depth %0d consecutive %0d",
                what,
                rsp.result.name(),
                rsp.depth,
                rsp.cause.name(),
                rsp.code,
                rsp.line,
                rsp.consecutive_aborts,
                result.name(),
                depth,
                st.consecutive
                ));
  endfunction

  function void command_outcome(ewh_thread_state st, tx_op_e op, tx_rsp_t rsp, longint now);
    string unit = $sformatf("core %0d tx response %0d", core, st.thread);
    case (st.state)
      ThreadAborted: begin
        if (op == TxAck) begin
          expect_fields(st, rsp, TxOk, 0, "ACK in the aborted state");
          leave_aborted(st, now);
        end else if (rsp.result != TxAborted || rsp.cause != st.pending_cause ||
                     rsp.code != st.pending_code || rsp.line != st.pending_line ||
                     rsp.depth != 0 || int'(rsp.consecutive_aborts) != st.consecutive)
          env.error(unit, $sformatf(
                    "%s in the aborted state: got %s cause %s code %h line %h depth %0d consecutive %0d, expected the pending abort %s code %h line %h",
                    op.name(),
                    rsp.result.name(),
                    rsp.cause.name(),
                    rsp.code,
                    rsp.line,
                    rsp.depth,
                    rsp.consecutive_aborts,
                    st.pending_cause.name(),
                    st.pending_code,
                    st.pending_line
                    ));
      end
      ThreadIdle: begin
        if (op == TxBegin) begin
          if (rsp.result != TxOk) begin
            env.error(unit, $sformatf(
                      "outer BEGIN answered %s cause %s", rsp.result.name(), rsp.cause.name()));
            return;
          end
          expect_fields(st, rsp, TxOk, 1, "outer BEGIN");
          start_transaction(st, now);
        end else
          expect_fields(st, rsp, TxError, 0, $sformatf("%s outside a transaction", op.name()));
      end
      ThreadActive: begin
        if (rsp.result == TxAborted) begin
          take_abort(st, rsp, now, 1);
          return;
        end
        case (op)
          TxBegin: begin
            if (st.depth >= 7) env.error(unit, "BEGIN at depth 7 did not abort");
            expect_fields(st, rsp, TxOk, st.depth + 1, "nested BEGIN");
            st.depth++;
          end
          TxCommit: begin
            if (st.depth == 1) st.consecutive = 0;
            expect_fields(st, rsp, TxOk, st.depth > 0 ? st.depth - 1 : 0, "COMMIT");
            if (st.depth > 1) st.depth--;
            else commit_transaction(st, now);
          end
          TxAbort: env.error(unit, $sformatf("ABORT answered %s", rsp.result.name()));
          default: expect_fields(st, rsp, TxError, st.depth, "ACK while active");
        endcase
      end
      default: ;
    endcase
  endfunction

  function void start_transaction(ewh_thread_state st, longint now);
    ewh_tx_record tx = new();
    tx.id = env.next_tx_id++;
    tx.agent = st.agent;
    tx.begin_accepted = st.cmd_accepted;
    tx.begin_responded = now;
    st.tx = tx;
    st.history.push_back(tx);
    if (st.history.size() > 16) void'(st.history.pop_front());
    if (st.accepted_index >= 0) begin
      st.block_start = st.ops[st.accepted_index].block_start;
      st.block_end   = st.ops[st.accepted_index].block_end;
      st.block_retry = st.ops[st.accepted_index].retry;
    end
    if (!st.last_conflict) st.age_time = env.previous_time;
    st.last_conflict = 0;
    st.after_abort = 0;
    st.hold_due = 0;
    st.hold_end = -1;
    st.recent_ages.push_back(st.age_time);
    if (st.recent_ages.size() > 4) void'(st.recent_ages.pop_front());
    begin_cycles[st.thread].push_back(now - 1);
    st.state = ThreadActive;
    st.depth = 1;
    model.stores_visible(st.agent, st.cmd_accepted);
    foreach (st.interrupt_visible[i]) begin
      ewh_interval visible = st.interrupt_visible[i];
      if (visible.last >= st.cmd_accepted) begin
        longint first = visible.first > st.cmd_accepted ? visible.first : st.cmd_accepted + 1;
        if (first + CommandLatency < st.interrupt_deadline) begin
          st.interrupt_deadline = first + CommandLatency;
          st.interrupt_first = first;
        end
      end
    end
  endfunction

  function void commit_transaction(ewh_thread_state st, longint now);
    string unit = $sformatf("core %0d thread %0d", core, st.thread);
    ewh_tx_record tx = st.tx;
    string failure;
    int lines[set_t];
    tx.commit_accepted = st.cmd_accepted;
    tx.commit_responded = now;
    tx.committed = 1;
    commits++;
    thread_commits[st.thread]++;
    conflict_run[st.thread] = 0;
    end_cycles[st.thread].push_back(now - 1);
    begin
      // both responses come the cycle after their effect, so their distance is the length
      int length = int'(now - tx.begin_responded);
      if (length < 16) length = 16;
      if (length > 1024) length = 1024;
      st.unit = st.unit + ((length - st.unit) >>> 3);
    end
    st.run = 0;
    st.after_abort = 0;
    st.hold_due = 0;
    st.hold_end = -1;
    st.consecutive = 0;
    st.last_conflict = 0;
    st.state = ThreadIdle;
    st.depth = 0;
    st.interrupt_deadline = Never;
    st.retries = 0;
    foreach (tx.store_access[i]) tx.store_access[i].done = now;
    failure = model.commit(tx);
    if (failure != "")
      env.error(unit, $sformatf(
                "transaction %0d committed in cycle %0d: %s", tx.id, tx.commit_accepted, failure));
    if (tx.device_lines.size() > 0)
      env.error(unit, $sformatf("transaction %0d with a device access committed", tx.id));
    if (!cfg.way_masks) begin
      foreach (tx.write_lines[line]) lines[set_of(line)]++;
      if (!cfg.spill)
        foreach (tx.read_lines[line]) if (!tx.write_lines.exists(line)) lines[set_of(line)]++;
      foreach (lines[set])
      if (lines[set] > 8)
        env.error(unit, $sformatf(
                  "transaction %0d committed with %0d lines in set %0d", tx.id, lines[set], set));
    end
  endfunction

  function string judge_abort(ewh_thread_state st, abort_cause_e cause, line_addr_t line,
                              longint now);
    ewh_tx_record tx = st.tx;
    case (cause)
      CauseConflict: begin
        if (env.home.cancelled(core, line, tx.begin_accepted)) return "";
        if (!tx.in_footprint(line)) outside_conflicts++;
        if (!cfg.spill && !tx.in_footprint(line))
          return $sformatf("conflict on line %h outside the transaction's lines", line);
        if (!model.conflict_source(tx, line, 0, now))
          return $sformatf("conflict on line %h that no other thread accessed", line);
      end
      CauseCapacity: begin
        if (!tx.sets.exists(set_of(line)))
          return $sformatf("capacity abort on line %h in a set the transaction did not use", line);
      end
      CauseInterrupt: begin
        if (!st.interrupt_in(tx.begin_accepted, now)) return "interrupt abort with no interrupt";
      end
      CauseDisallowed: begin
        if (!(line inside {tx.device_lines}))
          return $sformatf("disallowed access on line %h that was no device access", line);
      end
      CauseError: begin
        if (!tx.in_footprint(line))
          return $sformatf("error abort on line %h outside the transaction's lines", line);
        // a retire or lost tag invalidates the way in the cycle before the abort
        if (!model.line_may_be_poisoned(line) && !env.way_invalidated(core, line, now - 2))
          return $sformatf(
              "error abort on line %h, which holds no poisoned or uncorrectable word", line
          );
      end
      default: return $sformatf("asynchronous abort with cause %s", cause.name());
    endcase
    return "";
  endfunction

  // A command acts in the cycle after its acceptance, and an abort it raises lands a cycle
  // later. A cause decided earlier lands by the command's effect cycle and answers it alone,
  // with its response at most two cycles after the acceptance.
  function bit landed_by_effect(ewh_thread_state st, longint now);
    return now - st.cmd_accepted <= 2;
  endfunction

  // an abort reported by an event, or as the answer to a command accepted in the abort cycle
  function void take_abort(ewh_thread_state st, tx_rsp_t rsp, longint now, bit command);
    string unit = $sformatf("core %0d tx response %0d", core, st.thread);
    string failure = "";
    bit line_field = rsp.cause inside {CauseConflict, CauseCapacity, CauseDisallowed, CauseError};
    bit [1:0] winners;

    if (command && st.cmd_op == TxAbort && rsp.cause == CauseExplicit) begin
      if (rsp.code != st.cmd_code)
        failure = $sformatf(
            "explicit abort with code %h, command carried %h", rsp.code, st.cmd_code
        );
    end else if (command && st.cmd_op == TxBegin && st.depth == 7 && rsp.cause == CauseNesting) begin
      failure = "";
    end else if (command && st.cmd_op == TxAbort && rsp.cause > CauseExplicit &&
                 rsp.cause != CauseError && !landed_by_effect(st, now)) begin
      failure = $sformatf("ABORT answered with lower-ranked cause %s", rsp.cause.name());
    end else if (command && st.cmd_op == TxBegin && st.depth == 7 && rsp.cause > CauseNesting &&
                 rsp.cause != CauseError && !landed_by_effect(st, now)) begin
      failure = $sformatf("eighth BEGIN answered with lower-ranked cause %s", rsp.cause.name());
    end else begin
      failure = judge_abort(st, rsp.cause, rsp.line, now);
    end
    if (failure != "") env.error(unit, $sformatf("transaction %0d: %s", st.tx.id, failure));

    if (rsp.cause != CauseExplicit && rsp.code != 0)
      env.error(unit, $sformatf("cause %s with code %h", rsp.cause.name(), rsp.code));
    if (!line_field && rsp.line != 0)
      env.error(unit, $sformatf("cause %s with line %h", rsp.cause.name(), rsp.line));
    if (st.consecutive < 16'hFFFF) st.consecutive++;
    if (rsp.depth != 0 || int'(rsp.consecutive_aborts) != st.consecutive)
      env.error(unit, $sformatf(
                "abort reports depth %0d consecutive %0d, expected 0 and %0d",
                rsp.depth,
                rsp.consecutive_aborts,
                st.consecutive
                ));

    if (rsp.cause == CauseInterrupt && st.interrupt_first != Never) begin
      int latency = int'(now - st.interrupt_first);
      if (latency > interrupt_latency_max) interrupt_latency_max = latency;
    end
    begin
      ewh_abort_note abort_note = new();
      abort_note.thread = st.thread;
      abort_note.cause = rsp.cause;
      abort_note.line = rsp.line;
      abort_note.cycle = now;
      abort_note.run = int'(rsp.run);
      abort_note.hint = rsp.hint;
      abort_note.consecutive = int'(rsp.consecutive_aborts);
      winners = rsp.cause == CauseConflict ? winner_kinds(st, rsp.line, now) : 2'b00;
      abort_note.winners = winners;
      abort_note.hold_due = st.hold_due;
      abort_note.hold_bound = st.hold_bound;
      abort_log.push_back(abort_note);
    end
    update_run(st, rsp, now, winners);
    aborts++;
    thread_aborts[st.thread][rsp.cause]++;
    if (rsp.cause == CauseConflict) begin
      conflict_run[st.thread]++;
      if (conflict_run[st.thread] > conflict_run_max) conflict_run_max = conflict_run[st.thread];
      if (conflict_run[st.thread] > thread_conflict_run_max[st.thread])
        thread_conflict_run_max[st.thread] = conflict_run[st.thread];
    end
    end_cycles[st.thread].push_back(now - CommandLatency);
    aborted_cycles[st.thread] += longint'(now - st.tx.begin_accepted);
    if (abort_causes.exists(rsp.cause)) abort_causes[rsp.cause]++;
    else abort_causes[rsp.cause] = 1;
    st.tx.aborted = 1;
    st.tx.aborted_at = now - 1;
    st.tx.cause = rsp.cause;
    foreach (st.answers[i])
    if (st.answers[i].tx == st.tx)
      late_answer(st.answers[i].port, st.answers[i].flight, st.answers[i].accepted,
                  st.answers[i].status, st.answers[i].cycle, st.tx.aborted_at);
    st.answers.delete();
    st.last_conflict = rsp.cause == CauseConflict;
    st.state = ThreadAborted;
    st.depth = 0;
    st.pending_cause = rsp.cause;
    st.pending_code = rsp.code;
    st.pending_line = rsp.line;
    st.ack_needed = 1;
    st.interrupt_deadline = Never;
    st.interrupt_first = Never;
    st.interrupt_until = -1;
    foreach (st.loads[id]) if (st.loads[id].transactional) st.loads[id].dead = 1;
    st.replays.delete();
    foreach (st.loads[id])
    if (st.loads[id].replay && !st.loads[id].dead) st.replays.push_back(st.loads[id]);
  endfunction

  // A conflict lost to a transactional request adds to the run and draws a hold, one lost to a
  // plain request leaves both alone, and any other cause ends the run. Where the ports cannot
  // tell which kind of request won, either outcome is accepted and the response decides.
  function void update_run(ewh_thread_state st, tx_rsp_t rsp, longint now, bit [1:0] kinds);
    int unsigned more = st.run < 255 ? st.run + 1 : 255;
    bit drawn = 0;
    st.after_abort = 1;
    st.abort_cycle = now - 1;
    st.hold_end = -1;
    st.hold_bound = 0;
    st.hold_due = 0;
    if (rsp.cause != CauseConflict) begin
      st.run = 0;
      return;
    end
    if (kinds == 2'b11) ambiguous_winners++;
    if (kinds == 2'b10 || (kinds == 2'b11 && int'(rsp.run) == more)) begin
      st.run = more;
      drawn = 1;
    end
    if (!drawn || !predictor_on) return;
    holds_drawn[st.thread]++;
    st.hold_due = 1;
    st.hold_bound = hold_limit(st.run, st.unit);
    st.hold_end = st.abort_cycle + longint'(st.hold_bound);
  endfunction

  function void leave_aborted(ewh_thread_state st, longint now);
    int doomed[$];
    ewh_op op;
    st.state = ThreadIdle;
    st.ack_needed = 0;
    if (st.cmd_abandon) begin
      abandons[st.thread]++;
      if (st.last_conflict) abandons_after_conflict[st.thread]++;
      st.run = 0;
      st.last_conflict = 0;
      st.hold_due = 0;
      if (st.hold_end > st.cmd_accepted + 1) st.hold_end = st.cmd_accepted + 1;
    end
    foreach (st.loads[id]) if (st.loads[id].dead) doomed.push_back(id);
    foreach (doomed[i]) begin
      st.loads.delete(doomed[i]);
      st.free_ids.push_back(doomed[i]);
    end
    if (st.block_start >= 0 && st.auto_ack) begin
      int resume = st.block_end;
      if (st.block_retry && st.retries < cfg.max_retries) begin
        resume = st.block_start;
        st.retries++;
      end else st.retries = 0;
      for (int i = resume; i < st.block_end; i++) st.done[i] = 0;
      for (int i = st.block_start; i < resume; i++) st.done[i] = 1;
      st.pc = resume;
    end
    st.block_start = -1;
  endfunction

  function void check_interrupt(ewh_thread_state st, longint now);
    bit visible = vif.interrupt[st.thread];
    if (visible && st.state != ThreadActive && st.hold_end >= now) st.hold_end = now - 1;
    if (visible) begin
      if (st.interrupt_visible.size() > 0 && st.interrupt_visible[$].last == now - 1)
        st.interrupt_visible[$].last = now;
      else begin
        ewh_interval interval = new();
        interval.first = now;
        interval.last  = now;
        st.interrupt_visible.push_back(interval);
        if (st.interrupt_visible.size() > 64) void'(st.interrupt_visible.pop_front());
      end
      if (st.state == ThreadActive && !(st.cmd_waiting && st.cmd_op == TxCommit && st.depth == 1 &&
                                         st.cmd_accepted < now)) begin
        if (now + CommandLatency < st.interrupt_deadline) begin
          st.interrupt_deadline = now + CommandLatency;
          st.interrupt_first = now;
        end
      end
    end
    if (st.state == ThreadActive && now > st.interrupt_deadline) begin
      env.error($sformatf("core %0d tx response %0d", core, st.thread), $sformatf(
                "interrupt from cycle %0d has not aborted the transaction", st.interrupt_first));
      st.interrupt_deadline = Never;
    end
    if (st.state == ThreadActive && st.tx != null && st.tx.device_accepted != Never &&
        now > st.tx.device_accepted + 12) begin
      env.error($sformatf("core %0d thread %0d", core, st.thread), $sformatf(
                "device access in cycle %0d has not aborted the transaction", st.tx.device_accepted
                ));
      st.tx.device_accepted = Never;
    end
  endfunction

  // presenting the next requests for cycle now + 1

  function void advance(ewh_thread_state st, longint now);
    forever begin
      while (st.pc < st.ops.size() && st.done[st.pc]) st.pc++;
      if (st.pc >= st.ops.size()) begin
        if (st.programs.size() == 0 || !st.quiet() || st.cmd_waiting || st.ack_needed ||
            st.state != ThreadIdle)
          return;
        begin
          ewh_program next_program = st.programs.pop_front();
          st.ops = next_program.ops;
          st.done.delete();
          foreach (st.ops[i]) st.done.push_back(0);
          st.pc = 0;
          st.retries = 0;
        end
        continue;
      end
      if ((st.ack_needed && st.auto_ack) || st.cmd_waiting || now < st.delay_until) return;
      case (st.ops[st.pc].kind)
        OpDelay: begin
          st.delay_until = now + st.ops[st.pc].cycles;
          st.done[st.pc] = 1;
        end
        OpInterrupt: begin
          st.interrupt_until = now + st.ops[st.pc].cycles;
          st.done[st.pc] = 1;
        end
        OpFence: begin
          if (st.quiet() && st.empty_seen && st.last_store_accepted < now) st.done[st.pc] = 1;
          else return;
        end
        OpSignal: begin
          if (trace)
            $display(
                "cycle %0d core %0d thread %0d raises flag %0d",
                now,
                core,
                st.thread,
                st.ops[st.pc].cycles
            );
          env.flags[int'(st.ops[st.pc].cycles)] = 1;
          st.done[st.pc] = 1;
        end
        OpWait: begin
          if (env.flags.exists(int'(st.ops[st.pc].cycles))) begin
            if (trace)
              $display(
                  "cycle %0d core %0d thread %0d passes flag %0d",
                  now,
                  core,
                  st.thread,
                  st.ops[st.pc].cycles
              );
            st.done[st.pc] = 1;
          end else return;
        end
        default: return;
      endcase
    end
  endfunction

  // the program leaves its transaction for the code after it instead of retrying
  function bit falls_back(ewh_thread_state st);
    return st.block_start >= 0 && !(st.block_retry && st.retries < cfg.max_retries);
  endfunction

  // a store may pass older loads only when it shares no chunk with them
  function bit store_blocked(ewh_thread_state st, paddr_t chunk, int index);
    foreach (st.loads[id]) begin
      if (st.loads[id].index < 0 && chunk_of(st.loads[id].op.addr) == chunk) return 1;
    end
    for (int i = st.pc; i < index; i++) begin
      if (!st.done[i] && chunk_of(st.ops[i].addr) == chunk) return 1;
    end
    return 0;
  endfunction

  function ewh_load_flight new_flight(ewh_thread_state st, int index);
    ewh_load_flight flight = new();
    flight.id = st.free_ids.pop_front();
    flight.thread = st.thread;
    flight.op = st.ops[index];
    flight.index = index;
    st.loads[flight.id] = flight;
    return flight;
  endfunction

  function void drive(longint now);
    ewh_load_flight candidates[$];
    int store_candidates[$];
    int cmd_candidates[$];
    bit cmd_chosen[2];

    for (int t = 0; t < 2; t++) advance(threads[t], now);

    // commands first, since a thread presenting a command presents nothing else
    for (int t = 0; t < 2; t++) begin
      ewh_thread_state st = threads[t];
      if (st.cmd_waiting) continue;
      if (st.ack_needed && st.auto_ack) begin
        cmd_candidates.push_back(t);
        continue;
      end
      if (st.pc < st.ops.size() && now >= st.delay_until && st.replays.size() == 0 &&
          st.ops[st.pc].kind inside {OpBegin, OpCommit, OpAbort, OpAck})
        cmd_candidates.push_back(t);
    end
    cmd_thread = -1;
    if (cmd_candidates.size() > 0 && enabled) begin
      ewh_thread_state st;
      cmd_thread = cmd_candidates[$urandom_range(cmd_candidates.size()-1)];
      st = threads[cmd_thread];
      cmd_chosen[cmd_thread] = 1;
      st.cmd_abandon = 0;
      if (st.ack_needed && st.auto_ack) begin
        st.cmd_index = -1;
        st.cmd_op = TxAck;
        st.cmd_code = '0;
        if (falls_back(st))
          st.cmd_abandon = cfg.abandon_mode == 2 ? 1'($urandom_range(1)) : cfg.abandon_mode == 1;
      end else begin
        ewh_op op = st.ops[st.pc];
        st.cmd_abandon = op.kind == OpAck && op.abandon;
        st.cmd_index = st.pc;
        st.cmd_op = op.kind == OpBegin ? TxBegin : op.kind == OpCommit ? TxCommit :
            op.kind == OpAbort ? TxAbort : TxAck;
        if (op.kind == OpAck) begin
          st.cmd_op = TxAck;
        end
        st.cmd_code = op.code;
      end
    end

    // loads ahead of the first store, replays, and that store when no load it may
    // overlap is still to be answered
    for (int t = 0; t < 2; t++) begin
      ewh_thread_state st = threads[t];
      int found = 0;
      store_index[t] = -1;
      if (cmd_chosen[t] || st.cmd_waiting || (st.ack_needed && st.auto_ack)) continue;
      foreach (st.replays[i]) candidates.push_back(st.replays[i]);
      if (now < st.delay_until) continue;
      for (int i = st.pc; i < st.ops.size(); i++) begin
        ewh_op op = st.ops[i];
        if (st.done[i]) continue;
        if (op.kind inside {OpLoad, OpDeviceLoad}) begin
          if (found < 2 && st.loads.size() < cfg.loads_in_flight && st.free_ids.size() > 0) begin
            ewh_load_flight flight = null;
            foreach (st.loads[id]) if (st.loads[id].index == i) flight = st.loads[id];
            if (flight == null) flight = new_flight(st, i);
            candidates.push_back(flight);
          end
          found++;
          continue;
        end
        if (op.kind inside {OpStore, OpDeviceStore} && !store_blocked(st, op.addr, i) &&
            (op.source == null || op.source.loaded_valid))
          store_index[t] = i;
        break;
      end
    end
    for (int p = 0; p < LoadPorts; p++) begin
      int allowed[$];
      load_present[p] = null;
      foreach (candidates[i])
      if (candidates[i].op.port < 0 || candidates[i].op.port == p) allowed.push_back(i);
      if (!enabled || allowed.size() == 0 || $urandom_range(99) < cfg.load_idle_percent) continue;
      begin
        int pick = allowed[$urandom_range(allowed.size()-1)];
        load_present[p] = candidates[pick];
        candidates.delete(pick);
      end
    end
    // a new load not presented this cycle gives its ID back
    for (int t = 0; t < 2; t++) begin
      int unused[$];
      foreach (threads[t].loads[id]) begin
        ewh_load_flight flight = threads[t].loads[id];
        if (flight.index >= 0 && flight != load_present[0] && flight != load_present[1])
          unused.push_back(id);
      end
      foreach (unused[i]) begin
        threads[t].loads.delete(unused[i]);
        threads[t].free_ids.push_front(unused[i]);
      end
    end

    // stores
    for (int t = 0; t < 2; t++) if (store_index[t] >= 0) store_candidates.push_back(t);
    store_thread = -1;
    if (enabled && store_candidates.size() > 0 && $urandom_range(99) >= cfg.store_idle_percent)
      store_thread = store_candidates[$urandom_range(store_candidates.size()-1)];

    put(now);
  endfunction

  function void put(longint now);
    for (int p = 0; p < LoadPorts; p++) begin
      load_req_t request = '0;
      if (load_present[p] != null) begin
        ewh_load_flight flight = load_present[p];
        request.thread = thread_t'(flight.thread);
        request.id = load_id_t'(flight.id);
        request.addr = flight.op.addr;
        request.size = flight.op.size;
        request.device = flight.op.kind == OpDeviceLoad;
        flight.issued = now + 1;
      end
      vif.load_req_valid[p] <= load_present[p] != null;
      vif.load_req[p] <= request;
    end
    begin
      store_req_t request = '0;
      if (store_thread >= 0) begin
        ewh_op op = threads[store_thread].ops[store_index[store_thread]];
        if (op.source != null) op.data = op.increment_data();
        request.thread = thread_t'(store_thread);
        request.addr   = op.addr;
        request.data   = op.data;
        request.mask   = op.mask;
        request.device = op.kind == OpDeviceStore;
      end
      vif.store_req_valid <= store_thread >= 0;
      vif.store_req <= request;
    end
    begin
      tx_cmd_t command = '0;
      if (cmd_thread >= 0) begin
        command.thread = thread_t'(cmd_thread);
        command.op = threads[cmd_thread].cmd_op;
        command.code = threads[cmd_thread].cmd_code;
        command.abandon = threads[cmd_thread].cmd_op == TxAck && threads[cmd_thread].cmd_abandon;
      end
      vif.tx_cmd_valid <= cmd_thread >= 0;
      vif.tx_cmd <= command;
    end
    for (int t = 0; t < 2; t++) vif.interrupt[t] <= enabled && now < threads[t].interrupt_until;
  endfunction

  function void idle();
    for (int p = 0; p < LoadPorts; p++) load_present[p] = null;
    store_thread = -1;
    cmd_thread   = -1;
    vif.load_req_valid <= '0;
    vif.load_req <= '0;
    vif.store_req_valid <= 1'b0;
    vif.store_req <= '0;
    vif.tx_cmd_valid <= 1'b0;
    vif.tx_cmd <= '0;
    vif.interrupt <= '0;
  endfunction

endclass

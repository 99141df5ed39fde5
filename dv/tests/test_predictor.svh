// shared steps of the retry predictor tests
virtual class ewh_predictor_test extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.max_retries = 100000;
  endfunction

  function ewh_thread_state thread_of(int agent);
    return env.cores[agent/2].threads[agent%2];
  endfunction

  // a transaction that reads the line, raises the flag and keeps the line for a while
  function void reader_transaction(ewh_script reader, paddr_t line, int flag, int cycles,
                                   bit retry = 1);
    reader.tx_begin();
    reader.load(line);
    if (flag >= 0) reader.signal(flag);
    reader.delay(cycles);
    reader.tx_commit(1, retry);
  endfunction

  function void writer_transaction(ewh_script writer, paddr_t line);
    writer.tx_begin();
    writer.store_random(line, 16'h00F0);
    writer.tx_commit();
  endfunction

  // wait until the outer BEGIN of the agent has been held for the given cycles
  task wait_held(int agent, int cycles, longint limit, output bit reached);
    ewh_thread_state st;
    longint start = env.cycle;
    reached = 0;
    while (!env.stopped && env.cycle - start < limit) begin
      st = thread_of(agent);
      if (st.held_last && st.held_span >= cycles) begin
        reached = 1;
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  function void print_thread(int agent, string label);
    ewh_core_driver  core = env.cores[agent/2];
    ewh_thread_state st = thread_of(agent);
    env.note($sformatf(
             "%s: core %0d thread %0d commits %0d, conflict aborts %0d, holds drawn %0d, BEGINs held %0d for %0d cycles (longest %0d), run %0d, unit %0d",
             label,
             agent / 2,
             agent % 2,
             core.thread_commits[agent%2],
             core.thread_aborts[agent%2][CauseConflict],
             core.holds_drawn[agent%2],
             st.held_begins,
             st.held_cycles,
             st.held_span_max,
             st.run,
             st.unit
             ));
  endfunction

  function void reached(bit condition, string what);
    if (!condition) env.error("test", $sformatf("case not reached: %s", what));
    else env.note($sformatf("case reached: %s", what));
  endfunction
endclass

// A reader loses to a plain store every 800 cycles. Such a conflict adds nothing to the run
// and draws no hold, so the reader is never held with the predictor on.
class test_predictor_plain_writer extends ewh_predictor_test;
  bit predictor;

  function new(ewh_env env, bit predictor);
    super.new(env);
    this.predictor = predictor;
  endfunction

  virtual task body();
    ewh_script reader = script(0);
    ewh_script writer = script(2);
    paddr_t line = line_address(40, 3100);
    int conflicts;
    set_predictor(predictor);
    for (int i = 0; i < 50; i++) begin
      reader_transaction(reader, line, -1, 150);
      reader.delay(20);
    end
    for (int i = 0; i < 14; i++) begin
      writer.delay(800);
      writer.store_random(line, 16'h0F00);
      writer.fence();
    end
    submit(reader);
    submit(writer);
    run_programs(200000);
    conflicts = env.cores[0].thread_aborts[0][CauseConflict];
    print_thread(0, $sformatf(
                 "reader against a periodic plain writer, predictor %s", predictor ? "on" : "off"));
    reached(conflicts > 0, "conflict aborts of the reader lost to plain stores");
    if (env.cores[0].holds_drawn[0] != 0 || thread_of(0).held_cycles != 0)
      env.error("test", $sformatf(
                "reader drew %0d holds and was held %0d cycles after losing only to plain stores",
                env.cores[0].holds_drawn[0],
                thread_of(
                    0
                ).held_cycles
                ));
    check_held_counters(0, 0);
    finish();
  endtask
endclass

// ACK with abandon makes the next BEGIN take a fresh timestamp, ACK without keeps it
class test_predictor_abandon extends ewh_predictor_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  function bit timestamps_of(line_addr_t line, ref timestamp_t found[$]);
    found.delete();
    foreach (env.home.age_log[i])
    if (env.home.age_log[i].core == 0 && env.home.age_log[i].thread == 0 &&
        env.home.age_log[i].line == line)
      found.push_back(env.home.age_log[i].timestamp);
    return found.size() > 0;
  endfunction

  // a conflict abort of core 0 thread 0 on the line
  function bit lost(paddr_t addr);
    foreach (env.cores[0].abort_log[i])
    if (env.cores[0].abort_log[i].thread == 0 && env.cores[0].abort_log[i].cause == CauseConflict &&
        env.cores[0].abort_log[i].line == line_of(
            addr
        ))
      return 1;
    return 0;
  endfunction

  virtual task body();
    ewh_script reader = script(0);
    ewh_script writer = script(2);
    int abandoned = 0, kept = 0;
    cfg.abandon_mode = 1;
    set_predictor(1);
    env.home.log_ages = 1;
    for (int i = 0; i < 6; i++) begin
      // abandoned after its conflict abort
      reader_transaction(reader, line_address(41 + i, 3200), 100 + 2 * i, 300, 0);
      reader.tx_begin();
      reader.load(line_address(41 + i, 3201));
      reader.store_random(line_address(41 + i, 3201) + 16);
      reader.tx_commit();
      // retried after its conflict abort
      reader_transaction(reader, line_address(41 + i, 3202), 101 + 2 * i, 300, 1);
      for (int k = 0; k < 2; k++) begin
        writer.wait_for(100 + 2 * i + k);
        writer.delay(30);
        writer_transaction(writer, line_address(41 + i, 3200 + 2 * k));
      end
    end
    submit(reader);
    submit(writer);
    run_programs(200000);

    foreach (env.home.age_log[i]) begin
      ewh_age_entry entry = env.home.age_log[i];
      if (entry.core != 0 || entry.thread != 0) continue;
      if (entry.timestamp != entry.expected)
        env.error("core 0 fabric request", $sformatf(
                  "request of line %h in cycle %0d has timestamp %h, the transaction's age is %h",
                  entry.line,
                  entry.cycle,
                  entry.timestamp,
                  entry.expected
                  ));
    end
    for (int i = 0; i < 6; i++) begin
      timestamp_t first[$], next[$], retried[$];
      if (!timestamps_of(
              line_of(line_address(41 + i, 3200)), first
          ) || !timestamps_of(
              line_of(line_address(41 + i, 3201)), next
          ) || !timestamps_of(
              line_of(line_address(41 + i, 3202)), retried
          ))
        continue;
      if (lost(line_address(41 + i, 3200))) begin
        abandoned++;
        if (!(next[0] > first[0]))
          env.error("test", $sformatf(
                    "round %0d: the BEGIN after an abandoned transaction took timestamp %h, not younger than %h",
                    i,
                    next[0],
                    first[0]
                    ));
      end
      if (lost(line_address(41 + i, 3202))) begin
        kept++;
        if (retried.size() < 2)
          env.error("test", $sformatf("round %0d: no request of the retried transaction", i));
        else if (retried[1] != retried[0])
          env.error("test", $sformatf(
                    "round %0d: the retry after a conflict abort and ACK without abandon requested with timestamp %h, the first attempt with %h",
                    i,
                    retried[1],
                    retried[0]
                    ));
      end
    end
    env.note($sformatf(
             "abandoned ACKs after a conflict abort %0d, rounds compared: fresh %0d, kept %0d",
             env.cores[0].abandons_after_conflict[0],
             abandoned,
             kept
             ));
    reached(env.cores[0].abandons_after_conflict[0] > 0 && abandoned > 0,
            "ACK with abandon after a conflict abort, next request compared");
    reached(kept > 0, "ACK without abandon after a conflict abort, retried request compared");
    finish();
  endtask
endclass

// the LFSR of core 0 thread 0 draws holds like any other
class test_predictor_core0_thread0 extends ewh_predictor_test;
  int unsigned hold_cap;

  // a nonzero cap no larger than the smallest unit caps every hold of one unit or more
  function new(ewh_env env, int unsigned cap = 0);
    super.new(env);
    hold_cap = cap;
  endfunction

  virtual task body();
    ewh_script reader = script(0);
    ewh_script writer = script(2);
    paddr_t line = line_address(50, 3300);
    set_predictor(1);
    if (hold_cap != 0) set_hold_cap(hold_cap);
    for (int i = 0; i < 4; i++) reader_transaction(reader, line + 64 * i, 110 + i, 300);
    for (int i = 0; i < 4; i++) begin
      writer.wait_for(110 + i);
      for (int k = 0; k < 6; k++) begin
        writer.delay(70);
        writer_transaction(writer, line + 64 * i);
      end
    end
    submit(reader);
    submit(writer);
    run_programs(200000);
    print_thread(0, "core 0 thread 0 against a repeating transactional writer");
    reached(env.cores[0].holds_drawn[0] > 0, "hold drawn for core 0 thread 0");
    // a capped hold may end before the core presents its BEGIN
    if (hold_cap == 0) begin
      reached(thread_of(0).held_cycles > 0, "outer BEGIN of core 0 thread 0 held");
    end else begin
      reached(thread_of(0).held_span_max <= int'(hold_cap), "every held span within the cap");
    end
    check_held_counters(0, 0);
    finish();
  endtask
endclass

// BEGIN and COMMIT in the aborted state are answered at once while a hold is due
class test_predictor_before_ack extends ewh_predictor_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    ewh_script reader = script(0);
    ewh_script writer = script(2);
    set_predictor(1);
    env.cores[0].threads[0].auto_ack = 0;
    for (int i = 0; i < 10; i++) begin
      paddr_t line = line_address(55 + i % 4, 3400 + i);
      reader.command(OpBegin);
      reader.load(line);
      reader.signal(120 + i);
      reader.delay(300);
      reader.command(OpBegin);
      reader.command(OpCommit);
      reader.ack(0);
      reader.command(OpBegin);
      reader.load(line + 8);
      reader.command(OpCommit);
      writer.wait_for(120 + i);
      writer.delay(20);
      writer_transaction(writer, line);
    end
    submit(reader);
    submit(writer);
    run_programs(200000);
    env.cores[0].threads[0].auto_ack = 1;
    print_thread(0, "commands before ACK");
    env.note($sformatf(
             "commands answered in the aborted state while a hold was due: %0d",
             env.cores[0].aborted_answers_hold_due[0]
             ));
    reached(env.cores[0].aborted_answers_hold_due[0] >= 2,
            "BEGIN and COMMIT before ACK while a hold was due");
    check_held_counters(0, 0);
    finish();
  endtask
endclass

typedef enum int {
  HoldEndInterrupt,
  HoldEndModeOff,
  HoldEndReset
} hold_end_e;

// a held outer BEGIN released by an interrupt, by clearing the predictor or by reset
class test_predictor_hold_end extends ewh_predictor_test;
  hold_end_e ending;

  function new(ewh_env env, hold_end_e ending);
    super.new(env);
    this.ending = ending;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.load_idle_percent = 0;
  endfunction

  function void traffic(paddr_t line);
    ewh_script reader = script(0);
    ewh_script writer = script(2);
    for (int i = 0; i < 3; i++) reader_transaction(reader, line, -1, 400);
    writer.delay(40);
    for (int k = 0; k < 40; k++) begin
      writer_transaction(writer, line);
      writer.delay(90);
    end
    submit(reader);
    submit(writer);
  endfunction

  task end_by_interrupt(output bit done);
    ewh_thread_state st = thread_of(0);
    int interrupts = env.cores[0].thread_aborts[0][CauseInterrupt];
    longint raised = env.cycle;
    st.interrupt_until = env.cycle + 4;
    env.wait_cycles(12);
    done = env.cores[0].thread_aborts[0][CauseInterrupt] > interrupts;
    if (!done)
      env.error("test", $sformatf(
                "interrupt raised in cycle %0d over a held BEGIN gave no interrupt abort", raised));
  endtask

  task end_by_mode_off(output bit done);
    bit error;
    env.apb[0].write(ewh_apb_driver::ControlOffset, {
                     28'b0, 1'b0, cfg.spill, cfg.way_masks, cfg.older_wins}, error);
    done = !error;
    if (error) return;
    env.cores[0].predictor_on = 0;
    for (int t = 0; t < 2; t++)
      if (env.cores[0].threads[t].hold_end > env.cycle)
        env.cores[0].threads[t].hold_end = env.cycle;
    env.wait_cycles(4);
    if (thread_of(0).state == ThreadIdle && !thread_of(0).cmd_waiting && thread_of(0).held_last)
      env.error("test", "outer BEGIN still held after the predictor was turned off");
  endtask

  task end_by_reset();
    ewh_script first = script(0);
    ewh_script other = script(1);
    longint released;
    longint unsigned loads;
    env.reset_assert();
    env.wait_cycles(4);
    first.tx_begin();
    first.load(line_address(61, 3500));
    first.tx_commit();
    other.load(line_address(62, 3500));
    submit(first);
    submit(other);
    loads = env.cores[0].loads_accepted;
    env.reset_release();
    released = env.cycle;
    env.wait_cycles(3);
    if (thread_of(0).cmd_waiting || env.cores[0].loads_accepted != loads)
      env.error("core 0 reset", "BEGIN or load taken before the first cycle after reset");
    env.wait_cycles(1);
    if (env.cycle != released + 4) env.error("test", "cycle count lost");
    if (!thread_of(0).cmd_waiting)
      env.error("core 0 reset", "outer BEGIN of thread 0 not taken in the first cycle after reset");
    if (env.cores[0].loads_accepted == loads)
      env.error("core 0 reset", "load of thread 1 not taken in the first cycle after reset");
    run_programs(20000);
    env.wait_quiet(20000);
    check_held_counters(0, 0);
  endtask

  virtual task body();
    bit held = 0;
    bit done = 0;
    set_predictor(1);
    set_predictor_fields(6, 16);
    traffic(line_address(60, 3500));
    for (int attempt = 0; attempt < 20 && !done && !env.stopped; attempt++) begin
      wait_held(0, 12, 4000, held);
      if (!held) break;
      case (ending)
        HoldEndInterrupt: end_by_interrupt(done);
        HoldEndModeOff:   end_by_mode_off(done);
        default: begin
          end_by_reset();
          done = 1;
        end
      endcase
    end
    reached(held && done, $sformatf("hold ended by %s", ending.name()));
    if (ending != HoldEndReset) begin
      run_programs(200000);
      print_thread(0, ending.name());
      check_held_counters(0, 0);
    end
    finish();
  endtask
endclass

// a conflict run cut by a capacity abort starts again from one
class test_predictor_run_capacity extends ewh_predictor_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    ewh_script reader = script(0);
    ewh_script writer = script(2);
    paddr_t line = line_address(70, 3600);
    paddr_t later = line_address(71, 3600);
    bit capacity_after_run = 0, run_again = 0, fall_back = 0;
    int previous_run = 0;
    cfg.max_retries = 3;
    set_predictor(1);
    set_predictor_fields(5, 2);
    reader.tx_begin();
    reader.load(line);
    reader.signal(130);
    reader.delay(300);
    for (int way = 0; way < 10; way++) reader.store_random(line_address(72, 3610 + way));
    reader.tx_commit();
    reader.delay(50);
    reader_transaction(reader, later, 131, 300);
    writer.wait_for(130);
    for (int k = 0; k < 4; k++) begin
      writer.delay(30);
      writer_transaction(writer, line);
      writer.delay(150);
    end
    writer.wait_for(131);
    writer.delay(30);
    writer_transaction(writer, later);
    submit(reader);
    submit(writer);
    run_programs(200000);

    foreach (env.cores[0].abort_log[i]) begin
      ewh_abort_note seen = env.cores[0].abort_log[i];
      if (seen.thread != 0) continue;
      env.note($sformatf(
               "abort of core 0 thread 0 in cycle %0d: %s run %0d hint %s consecutive %0d",
               seen.cycle,
               seen.cause.name(),
               seen.run,
               seen.hint.name(),
               seen.consecutive
               ));
      if (seen.hint == HintFallBack) fall_back = 1;
      if (seen.cause == CauseCapacity && previous_run > 0) capacity_after_run = 1;
      if (capacity_after_run && seen.cause == CauseConflict && seen.run == 1 &&
          seen.consecutive > 1)
        run_again = 1;
      previous_run = seen.run;
    end
    reached(fall_back, "fall-back hint at run 2");
    reached(capacity_after_run, "capacity abort ending a conflict run");
    reached(run_again, "conflict abort after it with run 1 and a longer abort count");
    finish();
  endtask
endclass

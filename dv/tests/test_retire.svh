// Lost words on clean lines, way retirement and lost tags. Errors are planted through the
// backdoor, stuck bits through the by-way backdoor.
virtual class ewh_retire_test extends ewh_lost_word_test;
  localparam logic [11:0] RetiredCountOffset = 12'h0A8;
  localparam logic [11:0] RetiredWayBase = 12'h0C0;
  localparam int RetiredEntries = 8;
  localparam logic [31:0] Fatal = 32'h4;
  localparam logic [31:0] RetireFull = 32'h10;
  localparam line_addr_t RetireLine = BaseLine + 1024;

  function new(ewh_env env, bit older_wins = 0);
    super.new(env, older_wins);
  endfunction

  function bit have_way_backdoor();
    if (way_backdoor != null && env.backdoor != null) return 1;
    env.error("test", "the testbench has no by-way backdoor");
    return 0;
  endfunction

  function logic [11:0] retired_way_offset(int entry);
    return RetiredWayBase + 12'(4 * entry);
  endfunction

  function logic [31:0] retired_value(set_t set, way_t way);
    logic [31:0] value = 32'h8000_0000;
    value[6:0]  = 7'(set);
    value[10:8] = way;
    return value;
  endfunction

  function logic [63:0] home_word(line_addr_t line, int word);
    logic [511:0] data = env.home.line_data(line);
    return data[64*word+:64];
  endfunction

  function bit way_of(int core, line_addr_t line, output way_t way);
    way = '0;
    if (env.backdoor == null) return 0;
    return env.backdoor.find_way(core, line, way);
  endfunction

  // the bit is stuck at the opposite of what the way holds now, so the next read finds it
  function void stick_word(int core, set_t set, way_t way, int word, int code_bit);
    logic [DataCodeWidth-1:0] code = way_backdoor.data_code(core, set, way, word);
    way_backdoor.stick_data(core, set, way, word, code_bit, !code[code_bit]);
  endfunction

  function void stick_tag(int core, tag_copy_e copy, set_t set, way_t way, int code_bit);
    logic [TagCodeWidth-1:0] code = way_backdoor.tag_code(core, copy, set, way);
    way_backdoor.stick_tag(core, copy, set, way, code_bit, !code[code_bit]);
  endfunction

  task read_count(int core, output int count);
    logic [31:0] value;
    env.apb[core].read_value(RetiredCountOffset, value);
    if (value[31:4] != 0)
      env.error("test", $sformatf("RETIRED_COUNT %h sets bits above [3:0]", value));
    count = int'(value[3:0]);
  endtask

  // polls RETIRED_COUNT until it reaches count
  task wait_retired(int core, int count, int limit = 2000);
    int seen = -1;
    longint start = env.cycle;
    while (!env.stopped && env.cycle - start < limit) begin
      read_count(core, seen);
      if (seen >= count) break;
      env.wait_cycles(8);
    end
    if (seen != count) begin
      logic [31:0] data_errors, tag_errors;
      env.apb[core].read_value(ewh_apb_driver::ErrDataCorrectedOffset, data_errors);
      env.apb[core].read_value(ewh_apb_driver::ErrTagCorrectedOffset, tag_errors);
      env.error("test", $sformatf(
                "core %0d RETIRED_COUNT %0d within %0d cycles, expected %0d (ERR_DATA_CORRECTED %0d, ERR_TAG_CORRECTED %0d)",
                core,
                seen,
                limit,
                count,
                data_errors,
                tag_errors
                ));
    end
  endtask

  // the table holds the given ways in order, and the entries past them read zero
  task expect_table(int core, set_t sets[$], way_t ways[$]);
    int count;
    read_count(core, count);
    if (count != sets.size())
      env.error("test", $sformatf(
                "core %0d RETIRED_COUNT %0d, expected %0d", core, count, sets.size()));
    for (int entry = 0; entry < RetiredEntries; entry++)
      env.apb[core].read_expect(retired_way_offset(entry), entry < sets.size() ? retired_value(
                                sets[entry], ways[entry]) : 32'h0);
  endtask

  task read_status(int core, output logic [31:0] status);
    env.apb[core].read_value(ewh_apb_driver::ErrStatusOffset, status);
  endtask

  task expect_status_bit(int core, logic [31:0] field, bit set, string name, string when);
    logic [31:0] status;
    read_status(core, status);
    if (((status & field) != 0) != set)
      env.error("test", $sformatf(
                "core %0d ERR_STATUS %h %s: %s %s, expected %s",
                core,
                status,
                when,
                name,
                (status & field) != 0 ? "set" : "clear",
                set ? "set" : "clear"
                ));
  endtask

  // WriteBacks of the line from cycle since on, and up to cycle last when it is not negative
  function int write_backs_of(int core, line_addr_t line, longint since, longint last = -1);
    int count = 0;
    foreach (env.home.request_log[core][i])
    if (env.home.request_log[core][i].cycle >= since && env.home.request_log[core][i].line == line &&
        env.home.request_log[core][i].op == ReqWriteBack &&
        (last < 0 || env.home.request_log[core][i].cycle <= last))
      count++;
    return count;
  endfunction

  function int fetches_of(int core, line_addr_t line, longint since);
    int count = 0;
    foreach (env.home.request_log[core][i])
    if (env.home.request_log[core][i].cycle >= since && env.home.request_log[core][i].line == line &&
        env.home.request_log[core][i].op inside {ReqReadShared, ReqReadUnique})
      count++;
    return count;
  endfunction

  // the home node holds the owner's values of the line, the given words poisoned
  function void expect_home_line(line_addr_t line, logic [7:0] lost, string when);
    for (int w = 0; w < WordsPerLine; w++)
    if (!lost[w] && home_word(line, w) != word_value(line, w))
      env.error("test", $sformatf(
                "home node word %0d of line %h %s is %h, expected %h",
                w,
                line,
                when,
                home_word(
                    line, w
                ),
                word_value(
                    line, w
                )
                ));
    expect_home_poison(line, lost, when);
  endfunction

  function void expect_aborts_error(int core, int thread, int count);
    if (env.cores[core].thread_aborts[thread][CauseError] != count)
      env.error("test", $sformatf(
                "core %0d thread %0d took %0d error aborts, expected %0d",
                core,
                thread,
                env.cores[core].thread_aborts[thread][CauseError],
                count
                ));
  endfunction

  task expect_abort_counters(int core, int thread0, int thread1);
    env.apb[core].read_expect(env.apb[core].aborts_offset(0, CauseError), 32'(thread0));
    env.apb[core].read_expect(env.apb[core].aborts_offset(1, CauseError), 32'(thread1));
  endtask

  // waits for error aborts of the threads in the mask and gives the cycle of the last one
  task await_error_aborts(int core, bit [1:0] threads, int limit, output longint seen);
    longint start = env.cycle;
    seen = -1;
    while (!env.stopped && env.cycle - start < limit) begin
      bit all = 1;
      for (int t = 0; t < 2; t++)
      if (threads[t] && env.cores[core].thread_aborts[t][CauseError] == 0) all = 0;
      if (all) begin
        seen = env.cycle;
        break;
      end
      env.wait_cycles(1);
    end
  endtask

  // A stuck bit is found by a load, scrubbed, and found again by the next load, which retires
  // the way. Both loads are on load port 0 of the agent's thread.
  // The loads end with a flag of their own, so that another thread may still wait.
  int next_flag = 100;

  task recur_loads(int agent, line_addr_t line, int word, bit lost, int gap = 100);
    ewh_script steps = script(agent);
    if (lost) steps.load_error(word_addr(line, word), SizeDouble, 0);
    else steps.load_on(0, word_addr(line, word));
    steps.delay(gap);
    if (lost) steps.load_error(word_addr(line, word), SizeDouble, 0);
    else steps.load_on(0, word_addr(line, word));
    run_beside(steps, next_flag++);
  endtask

  task prepare_retire();
    prepare();
    void'(have_way_backdoor());
  endtask
endclass

// Every cycle, no retired way of the list holds a line.
class ewh_retired_watch;
  ewh_env env;
  int     cores  [$];
  set_t   sets   [$];
  way_t   ways   [$];
  bit     failed [$];
  longint checks;

  function new(ewh_env env);
    this.env = env;
  endfunction

  function void add(int core, set_t set, way_t way);
    cores.push_back(core);
    sets.push_back(set);
    ways.push_back(way);
    failed.push_back(0);
  endfunction

  task run();
    while (!env.stopped) begin
      env.wait_cycles(1);
      foreach (sets[i]) begin
        mesi_e state = way_backdoor.line_state(cores[i], sets[i], ways[i]);
        checks++;
        if (state != MesiI && !failed[i]) begin
          failed[i] = 1;
          env.error("retired way", $sformatf(
                    "core %0d set %0d way %0d, retired, holds a line in %s",
                    cores[i],
                    sets[i],
                    ways[i],
                    state.name()
                    ));
        end
      end
    end
  endtask
endclass

// A clean line held with R by an active transaction. A load of word 2 reports a correctable
// error and queues the scrub of chunk 1, whose word 3 has two flips that no report showed. The
// scrub finds the uncorrectable word, the R holders abort with cause error and the line, the line
// is invalidated, and the next access refetches it from the home node.
class test_lost_scrub_holder extends ewh_retire_test;
  bit [1:0] holders;

  function new(ewh_env env, bit [1:0] holders, bit older_wins);
    super.new(env, older_wins);
    this.holders = holders;
  endfunction

  virtual task body();
    line_addr_t line = RetireLine + line_addr_t'(4 * int'(holders) + older_wins);
    int finder = holders[0] ? (holders[1] ? 0 : 1) : 0;
    longint since, report, aborted, refetch;
    ewh_script scripts[2];
    ewh_script steps;

    prepare();
    if (!have_backdoor()) return;
    steps = script(0);
    steps.load(word_addr(line, 0));
    run_script(steps);

    // the holders read word 6, then the finder reads word 2
    for (int t = 0; t < 2; t++) begin
      scripts[t] = script(t);
      if (holders[t]) begin
        scripts[t].tx_begin();
        scripts[t].load(word_addr(line, 6));
        scripts[t].fence();
        scripts[t].signal(1 + t);
      end
      if (t == finder) begin
        scripts[t].wait_for(3);
        scripts[t].load_on(0, word_addr(line, 2));
        scripts[t].fence();
        scripts[t].signal(4);
      end
      if (holders[t]) begin
        scripts[t].wait_for(5);
        scripts[t].tx_commit(1, 0);
      end
      submit(scripts[t]);
    end
    for (int t = 0; t < 2; t++) if (holders[t]) await_flag(1 + t);
    since = env.cycle;
    flip_word(0, line, 2);
    lose_word(0, line, 3, 0);
    raise(3);
    await_flag(4);
    foreach (scripts[finder].ops[i])
      if (scripts[finder].ops[i].kind == OpLoad)
        report = scripts[finder].ops[i].accepted_at + HitLatency;
    await_error_aborts(0, holders, 600, aborted);
    if (aborted < 0)
      env.error("test", $sformatf(
                "no error abort of the R holders %b within 600 cycles of the report in cycle %0d",
                holders,
                report
                ));
    else
      $display(
          "figure: error abort of the R holders %0d cycles after the report (no target)",
          aborted - report
      );
    env.wait_cycles(100);
    raise(5);
    run_programs(20000);
    env.wait_quiet(20000);

    for (int t = 0; t < 2; t++) begin
      if (holders[t]) begin
        expect_abort(0, t, CauseError, line, 1);
        expect_commits(0, t, 0);
      end else expect_no_aborts(0, t);
    end
    expect_abort_counters(0, holders[0], holders[1]);
    if (line_held(0, line))
      env.error("test", $sformatf(
                "core 0 still holds line %h after the scrub found its lost word", line));
    if (requests_for(0, line, since) != 0)
      env.error("test", $sformatf("core 0 sent a request for line %h before its next access", line
                ));

    // the next access misses and gets the home node's data
    refetch = env.cycle;
    steps   = script(0);
    for (int w = 0; w < WordsPerLine; w++)
      steps.load_expect(word_addr(line, w), SizeDouble, home_word(line, w));
    run_script(steps);
    if (steps.ops[0].latency == HitLatency)
      env.error("test", $sformatf("first load of line %h after the scrub hit", line));
    expect_refetch(0, line, refetch);
    // the scrub raises no report of its own
    expect_counters(0, 0, 0, 1, 0);
    finish();
    expect_home_poison(line, '0, "after the run");
  endtask
endclass

// A snoop of a clean line with an uncorrectable word: SnpUnique of a line in S, or SnpShared of a
// line in E and then SnpUnique. A snoop reads no word of a clean line, so the answers carry no
// data, SnpShared leaves the line in S, and after another core has written the line this core's
// next load misses and gets the new value.
class test_lost_snoop_clean extends ewh_retire_test;
  bit exclusive;

  function new(ewh_env env, bit exclusive);
    super.new(env);
    this.exclusive = exclusive;
  endfunction

  virtual task body();
    line_addr_t line = RetireLine + 16 + line_addr_t'(exclusive);
    int word = 5;
    logic [127:0] written = 128'hFACE_0005_0000_0001_FACE_0004_0000_0002;
    longint unsigned answers_with_data;
    longint since;
    way_t way;
    ewh_script steps;

    if (!have_way_backdoor()) return;
    steps = script(0);
    steps.load(word_addr(line, 0));
    run_script(steps);
    if (!exclusive) begin
      steps = script(4);
      steps.load(word_addr(line, 0));
      run_script(steps);
    end
    lose_word(0, line, word, 0);
    answers_with_data = env.home.snoop_data;

    // SnpShared first for the line in E, then the write
    if (exclusive) begin
      steps = script(2);
      steps.load(word_addr(line, 1));
      run_script(steps);
      if (env.home.snoop_data != answers_with_data)
        env.error("test", "SnpShared of a clean line answered with data");
      if (!way_of(
              0, line, way
          ) || way_backdoor == null || way_backdoor.line_state(
              0, set_of(line), way
          ) != MesiS)
        env.error("test", $sformatf(
                  "core 0 does not hold line %h in S after the SnpShared of its clean copy", line));
    end
    steps = script(2);
    steps.store(line_base(line) + 16 * (word / 2), written);
    steps.fence();
    run_script(steps);
    if (env.home.snoop_data != answers_with_data)
      env.error("test", "SnpUnique of a clean line answered with data");
    if (line_held(0, line))
      env.error("test", $sformatf("core 0 holds line %h after the SnpUnique", line));

    // no stale hit
    since = env.cycle;
    steps = script(0);
    steps.load_expect(word_addr(line, word), SizeDouble, written[127:64]);
    steps.fence();
    steps.load_expect(word_addr(line, word - 1), SizeDouble, written[63:0]);
    run_script(steps);
    if (steps.ops[0].latency == HitLatency)
      env.error("test", $sformatf(
                "load of line %h after the other core's write hit, expected a miss", line));
    expect_refetch(0, line, since);
    expect_no_aborts(0, 0);
    expect_no_aborts(0, 1);
    finish();
    expect_home_poison(line, '0, "after the run");
  endtask
endclass

typedef enum int {
  RetireClean,
  RetireDirty,
  RetireDirtyLost,
  RetireReadSet,
  RetireWriteSet
} retire_kind_e;

// A stuck data bit: the first load reports it and its scrub rewrites the row, the second load
// finds it again and the way is retired. A dirty line leaves by WriteBack under its tag, a
// transaction with R or W on it aborts with cause error and the line, and no later fill of the
// set uses the way.
class test_retire_data extends ewh_retire_test;
  retire_kind_e kind;

  function new(ewh_env env, retire_kind_e kind, bit older_wins);
    super.new(env, older_wins);
    this.kind = kind;
  endfunction

  // Eight new lines of the set with seven usable ways. The first seven take the invalid ways and
  // all hit when read again, and the eighth evicts exactly one of them.
  task fill_set(line_addr_t line, way_t retired);
    line_addr_t lines[8];
    int misses;
    ewh_script steps;
    for (int i = 0; i < 8; i++) lines[i] = line + line_addr_t'((i + 1) * Sets);
    steps = script(0);
    for (int i = 0; i < 7; i++) steps.load(line_base(lines[i]));
    steps.fence();
    for (int i = 0; i < 7; i++) steps.load(line_base(lines[i]) + 8);
    run_script(steps);
    for (int i = 0; i < 7; i++)
      if (steps.ops[8+i].latency != HitLatency)
        env.error(
            "test", $sformatf(
            "line %h missed on its second load, with seven usable ways for seven lines", lines[i]));
    for (int i = 0; i < 7; i++) begin
      way_t way;
      if (way_of(0, lines[i], way) && way == retired)
        env.error("test", $sformatf("line %h filled into retired way %0d", lines[i], retired));
    end
    steps = script(0);
    steps.load(line_base(lines[7]));
    steps.fence();
    for (int i = 0; i < 7; i++) steps.load(line_base(lines[i]) + 16);
    run_script(steps);
    misses = 0;
    for (int i = 2; i < 9; i++) if (steps.ops[i].latency != HitLatency) misses++;
    if (misses == 0)
      env.error("test",
                "an eighth line of the set evicted none of seven, so it took the retired way");
  endtask

  virtual task body();
    line_addr_t line = RetireLine + 32 + line_addr_t'(2 * int'(kind) + older_wins);
    bit dirty = kind inside {RetireDirty, RetireDirtyLost, RetireWriteSet};
    bit lost = kind == RetireDirtyLost;
    int word = 5;
    int code_bit = 21;
    int holder = kind inside {RetireReadSet, RetireWriteSet} ? 1 : -1;
    way_t way;
    set_t set = set_of(line);
    longint since;
    logic [31:0] corrected;
    ewh_retired_watch watch = new(env);
    ewh_script holding, steps;
    set_t sets[$];
    way_t ways[$];

    prepare_retire();
    if (env.stopped || way_backdoor == null) return;
    env.apb[0].read_expect(ewh_apb_driver::VersionOffset, 32'h0000_0102);
    expect_table(0, sets, ways);
    if (dirty) own_line(0, line);
    else begin
      steps = script(0);
      steps.load(word_addr(line, 0));
      run_script(steps);
    end
    if (!way_of(0, line, way)) begin
      env.error("test", $sformatf("core 0 holds no line %h", line));
      return;
    end

    // the holder's R or W bit, set before the bit sticks
    if (holder >= 0) begin
      holding = script(holder);
      holding.tx_begin();
      if (kind == RetireWriteSet) holding.store(word_addr(line, 0), 128'h0BAD_F00D, 16'h00FF);
      else holding.load(word_addr(line, 1));
      holding.delay(100);
      holding.signal(1);
      holding.wait_for(2);
      // the write-set holder is the one thread whose loads of the line use its words
      if (kind == RetireWriteSet) begin
        holding.load_on(0, word_addr(line, word));
        holding.delay(100);
        holding.load_on(0, word_addr(line, word));
        holding.fence();
        holding.signal(3);
      end
      holding.wait_for(4);
      holding.tx_commit(1, 0);
      submit(holding);
      await_flag(1);
    end

    since = env.cycle;
    env.model.mark_lost(line);
    if (lost) begin
      // poison stuck at 0 under a double flip: the scrub writes the word poisoned, the stuck
      // poison bit turns that into a single error, and the next load finds an error again
      way_backdoor.stick_data(0, set, way, word, WordWidth, 1'b0);
      lose_word(0, line, word, 1);
    end else stick_word(0, set, way, word, code_bit);
    if (kind == RetireWriteSet) begin
      raise(2);
      await_flag(3);
    end else begin
      raise(2);
      recur_loads(0, line, word, lost);
    end
    wait_retired(0, 1);
    sets.push_back(set);
    ways.push_back(way);
    expect_table(0, sets, ways);
    watch.add(0, set, way);
    fork
      watch.run();
    join_none
    raise(4);
    run_programs(20000);
    env.wait_quiet(20000);

    // holders abort, a dirty line has gone home under its tag
    if (holder >= 0) begin
      expect_abort(0, holder, CauseError, line, 1);
      expect_commits(0, holder, 0);
      expect_no_aborts(0, 1 - holder);
      expect_abort_counters(0, holder == 0, holder == 1);
    end else begin
      expect_no_aborts(0, 0);
      expect_no_aborts(0, 1);
      expect_abort_counters(0, 0, 0);
    end
    if (line_held(0, line))
      env.error("test", $sformatf("core 0 holds line %h after its way was retired", line));
    if (way_backdoor.line_state(0, set, way) != MesiI)
      env.error("test", $sformatf("retired way %0d of set %0d is valid", way, set));
    if (kind inside {RetireDirty, RetireDirtyLost}) begin
      if (write_backs_of(0, line, since) != 1)
        env.error("test", $sformatf(
                  "%0d WriteBacks of line %h after its way was retired, expected 1",
                  write_backs_of(
                      0, line, since
                  ),
                  line
                  ));
      expect_home_line(line, lost ? 8'(1 << word) : 8'h00, "after the retirement");
    end else if (write_backs_of(0, line, since) != 0)
      env.error("test", $sformatf(
                "clean or speculative line %h written back after the retirement", line));
    env.apb[0].read_value(ewh_apb_driver::ErrDataCorrectedOffset, corrected);
    if (corrected < 1)
      env.error("test", $sformatf(
                "ERR_DATA_CORRECTED %0d after a stuck bit was read twice", corrected));

    // the set fills around the retired way, and the line comes back into another
    fill_set(line, ways[0]);
    steps = script(0);
    for (int w = 0; w < WordsPerLine; w++)
      if (lost && w == word) steps.load_error(word_addr(line, w));
      else steps.load(word_addr(line, w));
    run_script(steps);
    if (way_of(0, line, way) && way == ways[0])
      env.error("test", $sformatf("line %h refetched into its retired way", line));
    if (lost) read_elsewhere(2, line, word);
    finish();
    if (watch.checks == 0) env.error("test", "the retired way was never checked");
  endtask
endclass

// Nine stuck ways against a table of eight, or eight stuck ways of one set, of which the table
// takes seven. The recurring error that the table refuses sets RETIRE_FULL, is counted, logged and
// scrubbed again, and its way keeps the line.
class test_retire_table_full extends ewh_retire_test;
  bit one_set;
  int taken;

  function new(ewh_env env, bit one_set);
    super.new(env);
    this.one_set = one_set;
    taken = one_set ? Ways - 1 : RetiredEntries;
  endfunction

  function line_addr_t nth_line(int index);
    if (one_set) return RetireLine + 72 + line_addr_t'(index * Sets);
    return RetireLine + 64 + line_addr_t'(index);
  endfunction

  virtual task body();
    ewh_retired_watch watch = new(env);
    set_t sets[$];
    way_t ways[$];
    way_t way;
    int code_bit = 33;
    logic [31:0] earlier, later;
    ewh_script steps;
    line_addr_t last = nth_line(taken);
    int last_word = taken % WordsPerLine;

    prepare_retire();
    if (env.stopped || way_backdoor == null) return;
    fork
      watch.run();
    join_none
    for (int i = 0; i < taken && !env.stopped; i++) begin
      line_addr_t line = nth_line(i);
      int word = i % WordsPerLine;
      if (i % 2 == 1) own_line(0, line);
      else begin
        steps = script(0);
        steps.load(word_addr(line, 0));
        run_script(steps);
      end
      if (!way_of(0, line, way)) begin
        env.error("test", $sformatf("core 0 holds no line %h", line));
        return;
      end
      env.model.mark_lost(line);
      stick_word(0, set_of(line), way, word, code_bit);
      recur_loads(0, line, word, 0);
      wait_retired(0, i + 1);
      sets.push_back(set_of(line));
      ways.push_back(way);
      watch.add(0, set_of(line), way);
      if (i % 2 == 1) begin
        env.wait_quiet(20000);
        expect_home_line(line, 8'h00, "after its way was retired");
      end
    end
    expect_table(0, sets, ways);

    // the one the table refuses, with the log re-armed
    steps = script(0);
    steps.load(word_addr(last, 0));
    run_script(steps);
    if (!way_of(0, last, way)) begin
      env.error("test", $sformatf("core 0 holds no line %h", last));
      return;
    end
    env.model.mark_lost(last);
    apb_write(0, ewh_apb_driver::ErrLogOffset, LogValid);
    env.apb[0].read_value(ewh_apb_driver::ErrDataCorrectedOffset, earlier);
    stick_word(0, set_of(last), way, last_word, code_bit);
    steps = script(0);
    steps.load_on(0, word_addr(last, last_word));
    run_script(steps);
    env.wait_cycles(100);
    // released after the first scrub, so the second can leave the row clean
    way_backdoor.release_data(0, set_of(last), way, last_word, code_bit);
    steps = script(0);
    steps.load_on(0, word_addr(last, last_word));
    run_script(steps);
    env.wait_cycles(200);
    expect_table(0, sets, ways);
    expect_status_bit(0, RetireFull, 1, "RETIRE_FULL", "after a recurring error the table refused");
    env.apb[0].read_value(ewh_apb_driver::ErrDataCorrectedOffset, later);
    if (later - earlier != 2)
      env.error("test", $sformatf(
                "ERR_DATA_CORRECTED rose by %0d on two loads of the refused stuck word, expected 2",
                later - earlier
                ));
    expect_log(0, log_value(
               0, CopyLoad0, 0, 1, set_of(last), way, last_word, flip_syndrome(code_bit, 0)),
               DataOpen, last);
    begin
      way_t now;
      if (!way_of(0, last, now) || now != way)
        env.error("test", $sformatf("line %h left way %0d although the table refused it", last, way
                  ));
    end
    if (code_syndrome(way_backdoor.data_code(0, set_of(last), way, last_word)) != 0)
      env.error("test", "refused stuck word not scrubbed again once the bit was released");
    steps = script(0);
    steps.load_on(0, word_addr(last, last_word));
    run_script(steps);
    expect_hit(steps.ops[0], 0);
    env.apb[0].read_expect(ewh_apb_driver::ErrDataCorrectedOffset, later);

    // the retired sets fill around their ways
    steps = script(0);
    foreach (sets[i])
      for (int k = 1; k <= 8; k++)
        steps.load(line_base(nth_line(i) + line_addr_t'((k + 8) * Sets)));
    run_script(steps, 50000);
    for (int i = 0; i < taken; i++) begin
      steps = script(0);
      for (int w = 0; w < WordsPerLine; w++) steps.load(word_addr(nth_line(i), w));
      run_script(steps);
    end
    expect_table(0, sets, ways);
    finish();
  endtask
endclass

// Way masks of capacity mode exclude a retired way. Thread 0's mask holds ways {0, 1}, and once
// one of them is retired every fill of thread 0 in the set takes the other, a transaction that
// reads two lines of the set aborts with cause capacity, and thread 1's fills keep to its own.
class test_retire_way_masks extends ewh_retire_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    line_addr_t line = RetireLine + 80;
    set_t set = set_of(line);
    way_t retired, way;
    ewh_retired_watch watch = new(env);
    ewh_script steps;
    set_t sets[$];
    way_t ways[$];

    if (!have_way_backdoor()) return;
    set_modes(0, 1, 0);
    set_way_masks(0, 8'h03, 8'hFC);
    steps = script(0);
    steps.load(word_addr(line, 0));
    run_script(steps);
    if (!way_of(0, line, retired) || retired > 1) begin
      env.error("test", $sformatf("line %h of thread 0 not in way 0 or 1", line));
      return;
    end
    env.model.mark_lost(line);
    stick_word(0, set, retired, 2, 9);
    recur_loads(0, line, 2, 0);
    wait_retired(0, 1);
    sets.push_back(set);
    ways.push_back(retired);
    expect_table(0, sets, ways);
    watch.add(0, set, retired);
    fork
      watch.run();
    join_none

    // plain fills of thread 0 take the one way left
    for (int k = 1; k <= 3; k++) begin
      line_addr_t other = line + line_addr_t'(k * Sets);
      steps = script(0);
      steps.load(line_base(other));
      run_script(steps);
      if (!way_of(0, other, way) || way != 1 - retired)
        env.error("test", $sformatf(
                  "line %h of thread 0 in way %0d, expected way %0d", other, way, 1 - retired));
      if (k > 1 && line_held(0, other - line_addr_t'(Sets)))
        env.error("test", $sformatf(
                  "line %h kept beside %h with one usable way in the mask",
                  other - line_addr_t'(Sets),
                  other
                  ));
    end

    // thread 1 fills its six ways, never thread 0's
    steps = script(1);
    for (int k = 4; k < 10; k++) steps.load(line_base(line + line_addr_t'(k * Sets)));
    run_script(steps);
    for (int k = 4; k < 10; k++)
      if (way_of(0, line + line_addr_t'(k * Sets), way) && way < 2)
        env.error(
            "test", $sformatf(
            "line %h of thread 1 in way %0d of thread 0's mask", line + line_addr_t'(k * Sets), way
            ));

    // two read-set lines of the set do not fit in one way
    steps = script(0);
    steps.tx_begin();
    steps.load(line_base(line + line_addr_t'(11 * Sets)));
    steps.fence();
    steps.load(line_base(line + line_addr_t'(12 * Sets)));
    steps.tx_commit(1, 0);
    run_script(steps);
    expect_abort(0, 0, CauseCapacity, line + line_addr_t'(11 * Sets), 1);
    expect_commits(0, 0, 0);
    expect_no_aborts(0, 1);
    finish();
  endtask
endclass

// The isolation workload with a retired way in thread 0's mask. Thread 0 keeps three write-set
// lines in every set, in its four ways, and in the set of the retired way it has exactly three.
// The interface promises that thread 1's fills never take thread 0's ways and that no fill takes
// the retired way, so a capacity abort of thread 0 can only name a line of that set, the retired
// way stays invalid and its stuck bit is never counted. Which valid way the PLRU evicts is not
// part of the interface, so capacity aborts in that set are allowed and given as a figure.
class test_retire_isolation extends test_isolation;
  localparam int RetiredSet = 5;

  function new(ewh_env env);
    super.new(env, 1);
    transactions = 4;
    stream_lines = 4096;
  endfunction

  virtual function void configure();
    super.configure();
    env.errors_planned = 1;
  endfunction

  task run_script(ewh_script steps);
    submit(steps);
    run_programs(20000);
    env.wait_quiet(20000);
  endtask

  virtual task body();
    ewh_script writer = script(0);
    ewh_script streamer = script(1);
    ewh_script steps;
    ewh_retired_watch watch = new(env);
    line_addr_t line = line_of(line_address(RetiredSet, 2000));
    way_t retired;
    logic [31:0] count, entry, corrected_before, corrected_after;
    int capacity_aborts = 0, commits, other = 0;
    bit found;

    if (way_backdoor == null || env.backdoor == null) begin
      env.error("test", "the testbench has no by-way backdoor");
      return;
    end
    set_modes(0, 1, 0);
    set_way_masks(0, 8'h0F, 8'hF0);

    // a stuck bit retires a way of thread 0 in the set
    steps = script(0);
    steps.load(line_base(line));
    run_script(steps);
    found = env.backdoor.find_way(0, line, retired);
    if (!found || retired > 3) begin
      env.error("test", $sformatf("line %h of thread 0 not in ways 0 to 3", line));
      return;
    end
    env.model.mark_lost(line);
    begin
      logic [DataCodeWidth-1:0] code = way_backdoor.data_code(0, set_t'(RetiredSet), retired, 0);
      way_backdoor.stick_data(0, set_t'(RetiredSet), retired, 0, 7, !code[7]);
    end
    steps = script(0);
    steps.load_on(0, line_base(line));
    steps.delay(100);
    steps.load_on(0, line_base(line));
    run_script(steps);
    for (int i = 0; i < 100; i++) begin
      env.apb[0].read_value(12'h0A8, count);
      if (count == 1) break;
      env.wait_cycles(8);
    end
    env.apb[0].read_value(12'h0C0, entry);
    if (count != 1 || entry != {1'b1, 20'b0, retired, 1'b0, 7'(RetiredSet)})
      env.error("test", $sformatf(
                "RETIRED_COUNT %0d RETIRED_WAY 0 %h, expected 1 and set %0d way %0d",
                count,
                entry,
                RetiredSet,
                retired
                ));
    watch.add(0, set_t'(RetiredSet), retired);
    fork
      watch.run();
    join_none
    env.apb[0].read_value(ewh_apb_driver::ErrDataCorrectedOffset, corrected_before);

    for (int round = 0; round < transactions; round++) begin
      writer.tx_begin();
      for (int i = 0; i < 384; i++) writer.load(tx_line(round, i) + 8 * (i % 8));
      writer.delay(200);
      for (int i = 0; i < 384; i++)
      writer.store_random(tx_line(round, i) + 16 * (i % 4), 16'($urandom()) | 16'h0001);
      writer.tx_commit(1, 0);
    end
    for (int i = 0; i < stream_lines; i++) begin
      paddr_t address = 40'h00_4000_0000 + 64 * paddr_t'(i);
      streamer.load(address + 8 * (i % 4));
      if (i % 2 == 0) streamer.store_random(address + 32);
    end
    submit(writer);
    submit(streamer);
    run_programs(2000000);
    env.apb[0].read_value(ewh_apb_driver::ErrDataCorrectedOffset, corrected_after);
    if (corrected_after != corrected_before)
      env.error("test", $sformatf(
                "ERR_DATA_CORRECTED went from %0d to %0d with the stuck bit in a retired way",
                corrected_before,
                corrected_after
                ));
    env.apb[0].read_value(12'h0A8, count);
    if (count != 1) env.error("test", $sformatf("RETIRED_COUNT %0d after the workload", count));
    finish();

    foreach (env.cores[0].abort_log[i]) begin
      ewh_abort_note note = env.cores[0].abort_log[i];
      if (note.thread != 0 || note.cause != CauseCapacity || set_of(note.line) != RetiredSet)
        other++;
      else capacity_aborts++;
    end
    commits = int'(env.cores[0].thread_commits[0]);
    if (other != 0)
      env.error("test", $sformatf(
                "%0d aborts on core 0 other than capacity aborts of thread 0 in set %0d",
                other,
                RetiredSet
                ));
    if (commits + capacity_aborts != transactions)
      env.error("test", $sformatf(
                "thread 0 committed %0d and took %0d capacity aborts of %0d transactions",
                commits,
                capacity_aborts,
                transactions
                ));
    measured("thread 0 capacity aborts in the set of the retired way", real'(capacity_aborts));
    measured("bytes thread 1 loaded and stored", real'(env.cores[0].thread_bytes[1]));
  endtask
endclass

typedef enum int {
  TagStuckClean,
  TagStuckDirty,
  TagStuckReadSet,
  TagLostClean,
  TagLostDirty,
  TagLostReadSet,
  TagLostWriteSet
} tag_kind_e;

// A stuck tag bit in load port 0's copy is found by a lookup of that port, scrubbed, found again
// and the way retired. Two flips in every copy lose the tag: its scrub invalidates the way,
// aborts the transactions with R or W on it, and sets FATAL for a line in M.
class test_retire_tag extends ewh_retire_test;
  tag_kind_e kind;

  function new(ewh_env env, tag_kind_e kind);
    super.new(env);
    this.kind = kind;
  endfunction

  virtual task body();
    line_addr_t line = RetireLine + 96 + line_addr_t'(int'(kind));
    bit stuck = kind inside {TagStuckClean, TagStuckDirty, TagStuckReadSet};
    bit dirty = kind inside {TagStuckDirty, TagLostDirty};
    int holder = kind inside {TagStuckReadSet, TagLostReadSet, TagLostWriteSet} ? 1 : -1;
    set_t set = set_of(line);
    way_t way;
    longint since;
    logic [31:0] tag_errors;
    logic [511:0] home_data;
    ewh_retired_watch watch = new(env);
    ewh_script holding, steps;
    set_t sets[$];
    way_t ways[$];

    prepare_retire();
    if (env.stopped || way_backdoor == null) return;
    if (kind == TagLostDirty) begin
      // the owner's values are those of the home node, so the lost line costs no data check
      home_data = env.home.line_data(line);
      steps = script(0);
      for (int chunk = 0; chunk < ChunksPerLine; chunk++)
      steps.store(line_base(line) + paddr_t'(16 * chunk), home_data[128*chunk+:128]);
      steps.fence();
      run_script(steps);
    end else if (dirty) own_line(0, line);
    else begin
      steps = script(0);
      steps.load(word_addr(line, 0));
      run_script(steps);
    end
    if (!way_of(0, line, way)) begin
      env.error("test", $sformatf("core 0 holds no line %h", line));
      return;
    end

    if (holder >= 0) begin
      holding = script(holder);
      holding.tx_begin();
      if (kind == TagLostWriteSet) holding.store(word_addr(line, 0), 128'h0BAD_F00D, 16'h00FF);
      else holding.load(word_addr(line, 1));
      holding.delay(100);
      holding.signal(1);
      holding.wait_for(2);
      holding.tx_commit(1, 0);
      submit(holding);
      await_flag(1);
    end

    since = env.cycle;
    env.model.mark_lost(line);
    if (stuck) stick_tag(0, CopyLoad0, set, way, 5);
    else
      for (int copy = 0; copy < 3; copy++) begin
        void'(env.backdoor.flip_tag(0, tag_copy_e'(copy), set, way, 3));
        void'(env.backdoor.flip_tag(0, tag_copy_e'(copy), set, way, 20));
      end

    // a load on port 0 finds the error and is replayed until the way is scrubbed or retired
    steps = script(0);
    steps.load_on(0, word_addr(line, 2));
    run_beside(steps, next_flag++);
    if (steps.ops[0].replays == 0)
      env.error("test", $sformatf("load of line %h with a tag error answered without a replay", line
                ));
    env.wait_cycles(100);
    raise(2);
    run_programs(20000);
    env.wait_quiet(20000);

    if (stuck) begin
      sets.push_back(set);
      ways.push_back(way);
      wait_retired(0, 1);
      watch.add(0, set, way);
      fork
        watch.run();
      join_none
    end
    expect_table(0, sets, ways);
    if (way_backdoor.line_state(0, set, way) != MesiI)
      env.error("test", $sformatf(
                "way %0d of set %0d still valid after its tag was %s",
                way,
                set,
                stuck ? "retired" : "lost"
                ));
    if (holder >= 0) begin
      expect_abort(0, holder, CauseError, line, 1);
      expect_commits(0, holder, 0);
      expect_abort_counters(0, holder == 0, holder == 1);
    end else begin
      expect_no_aborts(0, 0);
      expect_no_aborts(0, 1);
      expect_abort_counters(0, 0, 0);
    end
    expect_status_bit(0, Fatal, kind == TagLostDirty, "FATAL", "after the tag error");
    expect_status_bit(0, RetireFull, 0, "RETIRE_FULL", "after the tag error");
    env.apb[0].read_value(
        stuck ? ewh_apb_driver::ErrTagCorrectedOffset : ewh_apb_driver::ErrTagUncorrectedOffset,
        tag_errors);
    if (tag_errors < (stuck ? 2 : 1))
      env.error("test", $sformatf(
                "%0d tag errors counted, expected at least %0d", tag_errors, stuck ? 2 : 1));
    if (kind == TagStuckDirty) begin
      if (write_backs_of(0, line, since) != 1)
        env.error("test", $sformatf(
                  "%0d WriteBacks of line %h after its tag way was retired",
                  write_backs_of(
                      0, line, since
                  ),
                  line
                  ));
      expect_home_line(line, 8'h00, "after the retirement");
    end else if (write_backs_of(0, line, since) != 0)
      env.error("test", $sformatf(
                "line %h written back after its tag was %s", line, stuck ? "retired" : "lost"));
    if (fetches_of(0, line, since) == 0)
      env.error("test", $sformatf("line %h not fetched again after its tag error", line));

    // the line is back in another way with the right values
    steps = script(0);
    for (int w = 0; w < WordsPerLine; w++) steps.load_on(w % 2, word_addr(line, w));
    run_script(steps);
    if (stuck && way_of(0, line, way) && way == ways[0])
      env.error("test", $sformatf("line %h refetched into its retired way", line));
    finish();
  endtask
endclass

// Random transactions with stuck bits in data words, and in tag copies unless only data bits are
// asked for, of ways that the hot lines use. The scoreboard passes, and every way that was
// retired is one with a stuck bit and holds no line afterwards.
class test_retire_random extends ewh_retire_test;
  localparam int DataPlaces = 5;
  int tag_places;

  function new(ewh_env env, int tag_places);
    super.new(env);
    this.tag_places = tag_places;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.make_pools(12, 64, 32);
  endfunction

  int place_core[$];
  int place_set [$];
  int place_way [$];

  function void add_place(int core, set_t set, way_t way);
    place_core.push_back(core);
    place_set.push_back(int'(set));
    place_way.push_back(int'(way));
  endfunction

  function bit is_place(int core, set_t set, way_t way);
    foreach (place_core[i])
    if (place_core[i] == core && place_set[i] == int'(set) && place_way[i] == int'(way)) return 1;
    return 0;
  endfunction

  virtual task body();
    ewh_traffic traffic = new();
    ewh_retired_watch watch = new(env);
    int counts[Cores];
    int total = 0;
    bit stuck_sets[set_t];

    if (!have_way_backdoor()) return;
    // data bits stuck in ways 0 and 1 of the sets of hot lines, at both values
    for (int i = 0; i < DataPlaces; i++)
      for (int way = 0; way < 2; way++) begin
        int   core = i % Cores;
        set_t set = set_of(cfg.hot_lines[i]);
        way_backdoor.stick_data(core, set, way_t'(way), (3 * i + way) % WordsPerLine, 11 + 9 * i,
                                1'((i + way) % 2));
        add_place(core, set, way_t'(way));
        stuck_sets[set] = 1;
      end
    // A tag bit of the hot line's own tag stuck at its opposite in a load port's copy of way 0.
    // The control copy is left alone, because a snoop that meets a tag error is retried, which
    // the refusal monitor cannot yet tell from a refusal.
    for (int i = 0; i < tag_places; i++) begin
      int core = (i + 1) % Cores;
      line_addr_t hot = cfg.hot_lines[DataPlaces+i];
      tag_t tag = tag_of(hot);
      way_backdoor.stick_tag(core, i == 0 ? CopyLoad0 : CopyLoad1, set_of(hot), 0, 4 + i,
                             !tag[4+i]);
      add_place(core, set_of(hot), 0);
      stuck_sets[set_of(hot)] = 1;
    end
    // a retirement aborts the transactions on the line with cause error
    foreach (cfg.hot_lines[i])
      if (stuck_sets.exists(set_of(cfg.hot_lines[i]))) env.model.mark_lost(cfg.hot_lines[i]);
    foreach (cfg.shared_lines[i])
      if (stuck_sets.exists(set_of(cfg.shared_lines[i]))) env.model.mark_lost(cfg.shared_lines[i]);
    for (int agent = 0; agent < Agents; agent++)
      foreach (cfg.private_lines[agent][i])
        if (stuck_sets.exists(set_of(cfg.private_lines[agent][i])))
          env.model.mark_lost(cfg.private_lines[agent][i]);

    traffic.tx_percent = 50;
    traffic.hot_percent = 50;
    traffic.shared_percent = 25;
    traffic.nest_percent = 20;
    traffic.explicit_abort_percent = 5;
    traffic.interrupt_percent = 4;
    traffic.store_percent = 40;
    traffic.blocks_min = 6;
    traffic.blocks_max = 12;
    random_traffic(traffic, 16, '1);
    fork
      watch.run();
    join_none
    // new table entries join the watch as they appear
    while (!env.all_finished() && !env.stopped) begin
      env.wait_cycles(500);
      for (int c = 0; c < Cores; c++) begin
        int count;
        read_count(c, count);
        for (int entry = counts[c]; entry < count; entry++) begin
          logic [31:0] value;
          env.apb[c].read_value(retired_way_offset(entry), value);
          if (!value[31] || !is_place(c, set_t'(value[6:0]), way_t'(value[10:8])))
            env.error("test", $sformatf(
                      "core %0d RETIRED_WAY %0d %h names no way with a stuck bit", c, entry, value
                      ));
          else watch.add(c, set_t'(value[6:0]), way_t'(value[10:8]));
        end
        if (count > counts[c]) counts[c] = count;
      end
    end
    run_programs(400000);
    finish();
    for (int c = 0; c < Cores; c++) begin
      int count;
      logic [31:0] tag_errors, data_errors;
      read_count(c, count);
      env.apb[c].read_value(ewh_apb_driver::ErrTagCorrectedOffset, tag_errors);
      env.apb[c].read_value(ewh_apb_driver::ErrDataCorrectedOffset, data_errors);
      total += count;
      $display(
          "figure: core %0d retired ways = %0d, corrected tag errors = %0d, corrected data errors = %0d (no target)",
          c, count, tag_errors, data_errors);
    end
    if (total == 0) env.error("test", "no way was retired, so the run checked no retirement");
  endtask
endclass

// RETIRED_COUNT and RETIRED_WAY after reset: zero, read-only, and the gaps around them refused
class test_retire_registers extends ewh_retire_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.errors_planned = 0;
  endfunction

  virtual task body();
    for (int c = 0; c < Cores; c++) begin
      ewh_apb_driver apb = env.apb[c];
      apb.read_expect(ewh_apb_driver::VersionOffset, 32'h0000_0102);
      apb.read_expect(RetiredCountOffset, 32'h0);
      for (int entry = 0; entry < RetiredEntries; entry++)
      apb.read_expect(retired_way_offset(entry), 32'h0);
      apb_write(c, RetiredCountOffset, 32'h5, 1);
      apb_write(c, retired_way_offset(3), 32'h8000_0123, 1);
      apb.read_expect(RetiredCountOffset, 32'h0);
      apb.read_expect(retired_way_offset(3), 32'h0);
      for (logic [11:0] offset = 12'h0AC; offset <= 12'h0BC; offset += 4)
      apb.read_expect(offset, 32'h0, 1);
      for (logic [11:0] offset = 12'h0E0; offset <= 12'h0FC; offset += 4)
      apb.read_expect(offset, 32'h0, 1);
      apb.read_expect(12'h0C2, 32'h0, 1);
      apb.read_expect(ewh_apb_driver::ErrStatusOffset, 32'h0);
      apb_write(c, ewh_apb_driver::ErrStatusOffset, Fatal | RetireFull);
      apb.read_expect(ewh_apb_driver::ErrStatusOffset, 32'h0);
    end
    finish();
  endtask
endclass

function automatic ewh_test make_retire_test(string name, ewh_env env);
  case (name)
    "lost_scrub_holder_t0": begin
      test_lost_scrub_holder test = new(env, 2'b01, 0);
      return test;
    end
    "lost_scrub_holder_t0_older": begin
      test_lost_scrub_holder test = new(env, 2'b01, 1);
      return test;
    end
    "lost_scrub_holder_t1": begin
      test_lost_scrub_holder test = new(env, 2'b10, 0);
      return test;
    end
    "lost_scrub_holder_t1_older": begin
      test_lost_scrub_holder test = new(env, 2'b10, 1);
      return test;
    end
    "lost_scrub_holder_both": begin
      test_lost_scrub_holder test = new(env, 2'b11, 0);
      return test;
    end
    "lost_scrub_holder_both_older": begin
      test_lost_scrub_holder test = new(env, 2'b11, 1);
      return test;
    end
    "lost_snoop_clean_shared": begin
      test_lost_snoop_clean test = new(env, 0);
      return test;
    end
    "lost_snoop_clean_exclusive": begin
      test_lost_snoop_clean test = new(env, 1);
      return test;
    end
    "retire_registers": begin
      test_retire_registers test = new(env);
      return test;
    end
    "retire_data_clean": begin
      test_retire_data test = new(env, RetireClean, 0);
      return test;
    end
    "retire_data_dirty": begin
      test_retire_data test = new(env, RetireDirty, 0);
      return test;
    end
    "retire_data_dirty_lost": begin
      test_retire_data test = new(env, RetireDirtyLost, 0);
      return test;
    end
    "retire_data_read_set": begin
      test_retire_data test = new(env, RetireReadSet, 0);
      return test;
    end
    "retire_data_read_set_older": begin
      test_retire_data test = new(env, RetireReadSet, 1);
      return test;
    end
    "retire_data_write_set": begin
      test_retire_data test = new(env, RetireWriteSet, 0);
      return test;
    end
    "retire_data_write_set_older": begin
      test_retire_data test = new(env, RetireWriteSet, 1);
      return test;
    end
    "retire_table_full": begin
      test_retire_table_full test = new(env, 0);
      return test;
    end
    "retire_last_way": begin
      test_retire_table_full test = new(env, 1);
      return test;
    end
    "retire_way_masks": begin
      test_retire_way_masks test = new(env);
      return test;
    end
    "retire_isolation": begin
      test_retire_isolation test = new(env);
      return test;
    end
    "retire_tag_stuck_clean": begin
      test_retire_tag test = new(env, TagStuckClean);
      return test;
    end
    "retire_tag_stuck_dirty": begin
      test_retire_tag test = new(env, TagStuckDirty);
      return test;
    end
    "retire_tag_stuck_read_set": begin
      test_retire_tag test = new(env, TagStuckReadSet);
      return test;
    end
    "tag_lost_clean": begin
      test_retire_tag test = new(env, TagLostClean);
      return test;
    end
    "tag_lost_dirty": begin
      test_retire_tag test = new(env, TagLostDirty);
      return test;
    end
    "tag_lost_read_set": begin
      test_retire_tag test = new(env, TagLostReadSet);
      return test;
    end
    "tag_lost_write_set": begin
      test_retire_tag test = new(env, TagLostWriteSet);
      return test;
    end
    "retire_random": begin
      test_retire_random test = new(env, 2);
      return test;
    end
    "retire_random_data": begin
      test_retire_random test = new(env, 0);
      return test;
    end
    default: return null;
  endcase
endfunction

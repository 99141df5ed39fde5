// Lost words and scrubs. Errors are planted through the backdoor in a line that a core already
// holds, after the transactions that should meet them have read or written the line.
virtual class ewh_lost_word_test extends ewh_ecc_test;
  // codeword bits of every planted double flip
  localparam int FirstBit = 3;
  localparam int SecondBit = 40;
  localparam int SingleBit = 21;

  bit older_wins;

  function new(ewh_env env, bit older_wins = 0);
    super.new(env);
    this.older_wins = older_wins;
  endfunction

  function bit have_backdoor();
    if (env.backdoor != null) return 1;
    env.error("test", "the testbench has no array backdoor");
    return 0;
  endfunction

  // A double flip. The word of a dirty line is lost from here on, while a clean line's home copy
  // stays intact and the line may only cost an error abort.
  task lose_word(int core, line_addr_t line, int word, bit dirty);
    if (!have_backdoor()) return;
    if (!env.backdoor.flip_data(core, line, word, FirstBit) ||
        !env.backdoor.flip_data(core, line, word, SecondBit)) begin
      env.error("test", $sformatf("core %0d holds no line %h to flip", core, line));
      return;
    end
    if (dirty) env.model.poison_word(word_addr(line, word), env.cycle, env.cycle);
    else env.model.mark_lost(line);
  endtask

  task flip_word(int core, line_addr_t line, int word, int code_bit = SingleBit);
    if (!have_backdoor()) return;
    if (!env.backdoor.flip_data(core, line, word, code_bit))
      env.error("test", $sformatf("core %0d holds no line %h to flip", core, line));
  endtask

  function int requests_for(int core, line_addr_t line, longint since);
    int count = 0;
    foreach (env.home.request_log[core][i])
    if (env.home.request_log[core][i].cycle >= since && env.home.request_log[core][i].line == line)
      count++;
    return count;
  endfunction

  function int requests_since(int core, longint since);
    int count = 0;
    foreach (env.home.request_log[core][i]) if (env.home.request_log[core][i].cycle >= since) count++;
    return count;
  endfunction

  function bit line_held(int core, line_addr_t line);
    way_t way;
    return env.backdoor != null && env.backdoor.find_way(core, line, way);
  endfunction

  // the stored codeword of a word of a held line: clean code, and the poison bit as given
  function void expect_stored(int core, line_addr_t line, int word, bit poisoned, string when);
    way_t way;
    logic [DataCodeWidth-1:0] code;
    if (!have_backdoor()) return;
    if (!env.backdoor.find_way(core, line, way)) begin
      env.error("test", $sformatf("core %0d no longer holds line %h %s", core, line, when));
      return;
    end
    code = env.backdoor.data_code(core, set_of(line), way, word);
    if (code_syndrome(code) != 0 || code[WordWidth] != poisoned)
      env.error("test", $sformatf(
                "core %0d word %0d of line %h %s: syndrome %h poison %b, expected a clean code with poison %b",
                core,
                word,
                line,
                when,
                code_syndrome(
                    code
                ),
                code[WordWidth],
                poisoned
                ));
  endfunction

  function void expect_no_aborts(int core, int thread);
    for (int cause = 0; cause < 8; cause++) begin
      abort_cause_e named = abort_cause_e'(cause);
      if (env.cores[core].thread_aborts[thread][cause] != 0)
        env.error("test", $sformatf(
                  "core %0d thread %0d took %0d aborts of cause %s, expected none",
                  core,
                  thread,
                  env.cores[core].thread_aborts[thread][cause],
                  named.name()
                  ));
    end
  endfunction

  function void expect_commits(int core, int thread, int count);
    if (env.cores[core].thread_commits[thread] != count)
      env.error("test", $sformatf(
                "core %0d thread %0d committed %0d transactions, expected %0d",
                core,
                thread,
                env.cores[core].thread_commits[thread],
                count
                ));
  endfunction

  function void expect_refetch(int core, line_addr_t line, longint since);
    int fills = 0;
    foreach (env.home.request_log[core][i])
    if (env.home.request_log[core][i].cycle >= since && env.home.request_log[core][i].line == line &&
        env.home.request_log[core][i].op inside {ReqReadShared, ReqReadUnique})
      fills++;
    if (fills == 0)
      env.error("test", $sformatf(
                "core %0d fetched line %h no more after cycle %0d, expected a refetch",
                core,
                line,
                since
                ));
  endfunction

  function void expect_home_poison(line_addr_t line, logic [7:0] words, string when);
    if (env.home.line_poison(line) != words)
      env.error("test", $sformatf(
                "home node poison %b for line %h %s, expected %b",
                env.home.line_poison(
                    line
                ),
                line,
                when,
                words
                ));
  endfunction

  task read_register(int core, logic [11:0] offset, output logic [31:0] value);
    env.apb[core].read_value(offset, value);
  endtask

  // the other core reads the whole line: the lost word with LoadError, the others their values
  task read_elsewhere(int agent, line_addr_t line, int lost_word, int flag = -1);
    ewh_script steps = script(agent);
    for (int w = 0; w < WordsPerLine; w++)
    if (w == lost_word) steps.load_error(word_addr(line, w));
    else steps.load_expect(word_addr(line, w), SizeDouble, word_value(line, w));
    if (flag < 0) run_script(steps);
    else run_beside(steps, flag);
  endtask

  // runs one script while another thread still waits for a flag of the test
  task run_beside(ewh_script steps, int flag);
    steps.fence();
    steps.signal(flag);
    submit(steps);
    await_flag(flag);
  endtask

  task raise(int flag);
    env.flags[flag] = 1;
  endtask

  // a test that stops waiting for a flag that never comes is caught by the cycle limit
  task await_flag(int flag, longint limit = 20000);
    longint start = env.cycle;
    while (!env.flags.exists(flag) && !env.stopped) begin
      env.wait_cycles(1);
      if (env.cycle - start > limit) begin
        env.error("test", $sformatf("flag %0d not raised within %0d cycles", flag, limit));
        env.dump_state();
        env.stopped = 1;
      end
    end
  endtask

  task prepare();
    if (older_wins) set_modes(1, 0, 0);
  endtask
endclass

// DR-35: a dirty line outside every write set with a transaction's R bit keeps its place when
// one of its words is lost. The transaction aborts, the word stays poisoned with a clean code,
// and another core reads seven good words and the lost one.
class test_ecc_dr35 extends ewh_lost_word_test;
  bit other_thread;

  function new(ewh_env env, bit other_thread, bit older_wins);
    super.new(env, older_wins);
    this.other_thread = other_thread;
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + 96 + 2 * other_thread + older_wins;
    int word = 6;
    longint flipped;
    logic [31:0] uncorrected, again;
    ewh_script owner, finder, steps;

    prepare();
    own_line(0, line);

    // thread 0 reads the line in a transaction, then the word is lost
    owner = script(0);
    owner.tx_begin();
    owner.load(word_addr(line, 0));
    owner.fence();
    owner.signal(1);
    owner.wait_for(2);
    if (!other_thread) owner.load(word_addr(line, word));
    owner.wait_for(3);
    owner.tx_commit(1, 0);
    submit(owner);
    if (other_thread) begin
      finder = script(1);
      finder.wait_for(2);
      finder.load_error(word_addr(line, word));
      finder.fence();
      finder.signal(3);
      submit(finder);
    end
    await_flag(1);
    flipped = env.cycle;
    lose_word(0, line, word, 1);
    raise(2);
    if (!other_thread) begin
      env.wait_cycles(200);
      raise(3);
    end
    run_programs(20000);
    env.wait_quiet(20000);

    expect_abort(0, 0, CauseError, line, 1);
    expect_commits(0, 0, 0);
    expect_no_aborts(0, 1);
    env.apb[0].read_expect(env.apb[0].aborts_offset(0, CauseError), 32'd1);
    env.apb[0].read_expect(env.apb[0].aborts_offset(1, CauseError), 32'd0);
    if (requests_for(0, line, flipped) != 0)
      env.error("test", $sformatf("core 0 sent a request for line %h after its word was lost", line
                ));

    // the scrub has written the word back poisoned, so reading it again reports nothing
    env.wait_cycles(200);
    expect_stored(0, line, word, 1, "after the lost word was found");
    read_register(0, ewh_apb_driver::ErrDataUncorrectedOffset, uncorrected);
    if (uncorrected == 0) env.error("test", "ERR_DATA_UNCORRECTED 0 after a lost word was read");
    steps = script(0);
    steps.load_error(word_addr(line, word), SizeDouble, 0);
    steps.load_error(word_addr(line, word) + 4, SizeWord, 1);
    steps.load_on(0, word_addr(line, 1));
    steps.ops[$].expect_data = 1;
    steps.ops[$].expected = word_value(line, 1);
    steps.load_on(1, word_addr(line, 7));
    steps.ops[$].expect_data = 1;
    steps.ops[$].expected = word_value(line, 7);
    run_script(steps);
    for (int i = 0; i < 4; i++) expect_hit(steps.ops[i], i % 2);
    read_register(0, ewh_apb_driver::ErrDataUncorrectedOffset, again);
    if (again != uncorrected)
      env.error("test", $sformatf(
                "ERR_DATA_UNCORRECTED went from %0d to %0d on loads of a poisoned word",
                uncorrected,
                again
                ));

    read_elsewhere(2, line, word);
    expect_home_poison(line, 8'(1 << word), "after the snoop");
    finish();
  endtask
endclass

// An uncorrectable word in a clean line loses nothing: a plain load replays and gets the
// refetched value, a transactional load aborts its thread and its retry commits.
class test_ecc_clean_line extends ewh_lost_word_test;
  bit shared;

  function new(ewh_env env, bit shared);
    super.new(env);
    this.shared = shared;
  endfunction

  virtual task body();
    line_addr_t plain_line = BaseLine + 112 + 2 * shared;
    line_addr_t tx_line = plain_line + 1;
    int word = 3;
    longint since;
    logic [31:0] value;
    ewh_script steps;

    steps = script(0);
    steps.load(word_addr(plain_line, 0));
    steps.load(word_addr(tx_line, 0));
    run_script(steps);
    if (shared) begin
      steps = script(2);
      steps.load(word_addr(plain_line, 0));
      steps.load(word_addr(tx_line, 0));
      run_script(steps);
    end

    // plain load
    since = env.cycle;
    lose_word(0, plain_line, word, 0);
    steps = script(0);
    steps.load_on(0, word_addr(plain_line, word));
    run_script(steps);
    if (steps.ops[0].replays == 0)
      env.error("test", $sformatf(
                "plain load of an uncorrectable word of a clean line answered without a replay"));
    expect_refetch(0, plain_line, since);
    expect_no_aborts(0, 0);

    // transactional load, retried after its abort
    since = env.cycle;
    lose_word(0, tx_line, word, 0);
    steps = script(0);
    steps.tx_begin();
    steps.load(word_addr(tx_line, word));
    steps.load(word_addr(tx_line, 5));
    steps.tx_commit(1, 1);
    run_script(steps);
    if (env.cores[0].thread_aborts[0][CauseError] == 0)
      env.error("test", "transactional load of an uncorrectable word did not abort its thread");
    else begin
      ewh_abort_note first = null;
      foreach (env.cores[0].abort_log[i])
      if (first == null && env.cores[0].abort_log[i].thread == 0) first = env.cores[0].abort_log[i];
      if (first.cause != CauseError || first.line != tx_line)
        env.error("test", $sformatf(
                  "first abort %s line %h, expected CauseError line %h",
                  first.cause.name(),
                  first.line,
                  tx_line
                  ));
    end
    expect_commits(0, 0, 1);
    expect_refetch(0, tx_line, since);

    // whole lines again, and the other core's copy was never touched
    steps = script(0);
    for (int w = 0; w < WordsPerLine; w++) begin
      steps.load(word_addr(plain_line, w));
      steps.load(word_addr(tx_line, w));
    end
    run_script(steps);
    if (shared) begin
      steps = script(2);
      steps.load(word_addr(plain_line, word));
      steps.load(word_addr(tx_line, word));
      run_script(steps);
    end
    read_register(0, ewh_apb_driver::ErrDataUncorrectedOffset, value);
    if (value < 2)
      env.error("test", $sformatf("ERR_DATA_UNCORRECTED %0d after two lost words were read", value
                ));
    env.apb[0].read_expect(ewh_apb_driver::ErrDataCorrectedOffset, 32'd0);
    expect_counters(1, 0, 0, 0, 0);
    finish();
    expect_home_poison(plain_line, '0, "after the run");
    expect_home_poison(tx_line, '0, "after the run");
  endtask
endclass

typedef enum int {
  FinderPlainLoad,
  FinderTxLoad,
  FinderSnoop,
  FinderCleanSnoop,
  FinderEviction,
  FinderWriteClean,
  FinderWriteSetLoad
} lost_finder_e;

// Thread 1 holds the line when one of its words is lost, and another operation meets the word.
// A load hit, a snoop answered with data, the eviction of a dirty line and a WriteClean copy use
// the word, so every transaction with R or W on the line aborts with cause error and the line.
// A snoop of a clean line reads no word and aborts nothing. A load of the other thread that
// meets a W bit is a local conflict and uses no word.
class test_ecc_two_threads extends ewh_lost_word_test;
  lost_finder_e finder;

  function new(ewh_env env, lost_finder_e finder, bit older_wins);
    super.new(env, older_wins);
    this.finder = finder;
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + 128 + 2 * int'(finder) + older_wins;
    bit dirty = finder inside {FinderSnoop, FinderEviction, FinderWriteClean};
    int word = 5;
    longint since;
    ewh_script holder, steps;

    if (finder == FinderEviction) begin
      // thread 0's fills take way 0 only, and evicted read-set lines go to the signature
      set_modes(older_wins, 1, 1);
      set_way_masks(0, 8'h01, 8'hFE);
    end else prepare();

    if (dirty) own_line(0, line);
    else begin
      steps = script(0);
      steps.load(word_addr(line, 0));
      run_script(steps);
    end

    holder = script(1);
    holder.tx_begin();
    // the ownership lookup of the store sets W well before the word is lost
    if (finder == FinderWriteSetLoad) begin
      holder.store(word_addr(line, 0), 128'h1234_5678);
      holder.delay(100);
    end else begin
      holder.load(word_addr(line, 1));
      holder.fence();
    end
    holder.signal(1);
    holder.wait_for(2);
    if (finder == FinderWriteClean) holder.store(word_addr(line, 2), 128'h1234_5678, 16'h000F);
    holder.wait_for(3);
    holder.tx_commit(1, 0);
    submit(holder);
    await_flag(1);
    since = env.cycle;
    lose_word(0, line, word, dirty);
    raise(2);

    // the holder waits for flag 3, so the finder runs beside it
    case (finder)
      FinderPlainLoad, FinderTxLoad, FinderWriteSetLoad: begin
        steps = script(0);
        if (finder == FinderTxLoad) steps.tx_begin();
        steps.load(word_addr(line, word));
        if (finder == FinderTxLoad) steps.tx_commit(1, 0);
        run_beside(steps, 4);
      end
      FinderSnoop: read_elsewhere(2, line, word, 4);
      FinderCleanSnoop: begin
        steps = script(2);
        for (int w = 0; w < WordsPerLine; w++) steps.load(word_addr(line, w));
        run_beside(steps, 4);
      end
      FinderEviction: begin
        steps = script(0);
        steps.load(line_base(line + line_addr_t'(Sets)));
        run_beside(steps, 4);
      end
      default: env.wait_cycles(300);
    endcase
    env.wait_cycles(100);
    raise(3);
    run_programs(20000);
    env.wait_quiet(20000);

    case (finder)
      FinderCleanSnoop: begin
        expect_no_aborts(0, 1);
        expect_commits(0, 1, 1);
      end
      FinderWriteSetLoad: begin
        expect_abort(0, 1, CauseConflict, line, 1);
        expect_commits(0, 1, 0);
        env.apb[0].read_expect(env.apb[0].aborts_offset(1, CauseError), 32'd0);
      end
      default: begin
        expect_abort(0, 1, CauseError, line, 1);
        expect_commits(0, 1, 0);
        env.apb[0].read_expect(env.apb[0].aborts_offset(1, CauseError), 32'd1);
      end
    endcase
    if (finder == FinderTxLoad) begin
      expect_abort(0, 0, CauseError, line, 1);
      env.apb[0].read_expect(env.apb[0].aborts_offset(0, CauseError), 32'd1);
    end else begin
      expect_no_aborts(0, 0);
      env.apb[0].read_expect(env.apb[0].aborts_offset(0, CauseError), 32'd0);
    end

    if (dirty) begin
      if (finder != FinderSnoop) read_elsewhere(2, line, word);
      finish();
      expect_home_poison(line, 8'(1 << word), "after the run");
      return;
    end
    // the snoop left the lost word in place, so the next load of it replays and refetches
    if (finder == FinderCleanSnoop) begin
      since = env.cycle;
      steps = script(0);
      steps.load(word_addr(line, word));
      run_script(steps);
      if (steps.ops[0].replays == 0)
        env.error("test", "load of the lost word of a clean line answered without a replay");
    end
    // the aborted transaction's load need not be sent again, so a plain load of the word must
    // find the line gone or replay until the scrub drops it, and then refetch
    if (finder == FinderTxLoad) begin
      steps = script(0);
      steps.load(word_addr(line, word));
      run_script(steps);
    end
    expect_refetch(0, line, since);
    finish();
    expect_home_poison(line, '0, "after the run");
  endtask
endclass

// Polls the stored codeword of rows through the backdoor and keeps the first cycle in which each
// one reads clean.
class ewh_row_watch;
  ewh_env     env;
  int         core;
  line_addr_t lines[$];
  int         words[$];
  longint     clean_at[$];

  function new(ewh_env env, int core);
    this.env  = env;
    this.core = core;
  endfunction

  function void add(line_addr_t line, int word);
    lines.push_back(line);
    words.push_back(word);
    clean_at.push_back(-1);
  endfunction

  function bit clean(int row);
    way_t way;
    if (!env.backdoor.find_way(core, lines[row], way)) return 0;
    return code_syndrome(env.backdoor.data_code(core, set_of(lines[row]), way, words[row])) == 0;
  endfunction

  task run(int cycles);
    repeat (cycles) begin
      env.wait_cycles(1);
      foreach (lines[row]) if (clean_at[row] < 0 && clean(row)) clean_at[row] = env.cycle;
    end
  endtask
endclass

// DR-40: a corrected word of a shared line that both threads have read is scrubbed with no
// conflict check, so neither transaction aborts and no request leaves the core. A lone scrub
// rewrites its row within 5 + ReserveWait cycles of the report.
class test_ecc_dr40_read_sets extends ewh_lost_word_test;
  localparam int ReserveWait = 4;

  function new(ewh_env env, bit older_wins);
    super.new(env, older_wins);
  endfunction

  virtual task body();
    line_addr_t line = BaseLine + 144 + older_wins;
    int word = 5;
    longint since, committed, report;
    logic [31:0] corrected;
    ewh_row_watch watch = new(env, 0);
    ewh_script first, second, steps;

    if (!have_backdoor()) return;
    prepare();
    steps = script(0);
    steps.load(word_addr(line, 0));
    run_script(steps);
    steps = script(2);
    steps.load(word_addr(line, 0));
    run_script(steps);

    first = script(0);
    first.tx_begin();
    first.load(word_addr(line, 0));
    first.fence();
    first.signal(1);
    first.wait_for(3);
    first.load(word_addr(line, word));
    first.fence();
    first.signal(4);
    first.wait_for(5);
    first.tx_commit(1, 0);
    second = script(1);
    second.tx_begin();
    second.load(word_addr(line, 1));
    second.fence();
    second.signal(2);
    second.wait_for(5);
    second.tx_commit(1, 0);
    submit(first);
    submit(second);
    await_flag(1);
    await_flag(2);
    since = env.cycle;
    flip_word(0, line, word);
    watch.add(line, word);
    fork
      watch.run(300);
    join_none
    raise(3);
    await_flag(4);
    // time for the scrub while both transactions are open
    env.wait_cycles(300);
    committed = env.cycle;
    raise(5);
    run_programs(20000);
    env.wait_quiet(20000);

    for (int t = 0; t < 2; t++) begin
      expect_no_aborts(0, t);
      expect_commits(0, t, 1);
    end
    foreach (env.home.request_log[0][i])
    if (env.home.request_log[0][i].cycle >= since && env.home.request_log[0][i].cycle < committed)
      env.error("test", $sformatf(
                "core 0 sent %s of line %h in cycle %0d while the scrub ran",
                env.home.request_log[0][i].op.name(),
                env.home.request_log[0][i].line,
                env.home.request_log[0][i].cycle
                ));
    expect_counters(0, 0, 0, 1, 0);

    report = first.ops[5].accepted_at + HitLatency;
    if (watch.clean_at[0] < 0)
      env.error("test", $sformatf("word %0d of line %h never rewritten by a scrub", word, line));
    else if (watch.clean_at[0] > report + 5 + ReserveWait)
      env.error("test", $sformatf(
                "scrub of a report in cycle %0d rewrote its row in cycle %0d, bound %0d",
                report,
                watch.clean_at[0],
                report + 5 + ReserveWait
                ));
    else $display("figure: scrub row rewritten %0d cycles after its report (bound %0d)",
                  watch.clean_at[0] - report, 5 + ReserveWait);

    // the word is clean in the array and is not reported again
    expect_stored(0, line, word, 0, "after the scrub");
    steps = script(0);
    steps.load_on(0, word_addr(line, word));
    steps.load_on(1, word_addr(line, word));
    run_script(steps);
    read_register(0, ewh_apb_driver::ErrDataCorrectedOffset, corrected);
    if (corrected != 1)
      env.error("test", $sformatf(
                "ERR_DATA_CORRECTED %0d after reading the scrubbed word again, expected 1", corrected
                ));
    finish();
  endtask
endclass

// DR-37: five corrected rows reported within three cycles, two a cycle. The queue takes one new
// row a cycle, port 0 first, so the rows of port 1 are counted but not queued, and the three
// others are scrubbed within the bound. The next read of each row left finds its error again
// and has it scrubbed, and a third read finds nothing.
class test_ecc_scrub_queue_full extends ewh_lost_word_test;
  localparam int Rows = 5;
  localparam int ReserveWait = 4;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.load_idle_percent = 0;
  endfunction

  function line_addr_t row_line(int row);
    return BaseLine + 160 + line_addr_t'(row);
  endfunction

  // consecutive sets and chunks, so that the two loads of a cycle use different macros
  function int row_word(int row);
    return 2 * (row % ChunksPerLine);
  endfunction

  task spaced_reads(output int reported);
    logic [31:0] earlier, later;
    ewh_script steps = script(0);
    read_register(0, ewh_apb_driver::ErrDataCorrectedOffset, earlier);
    for (int row = 0; row < Rows; row++) begin
      steps.load_expect(word_addr(row_line(row), row_word(row)), SizeDouble,
                        word_value(row_line(row), row_word(row)));
      steps.delay(40);
    end
    run_script(steps);
    env.wait_cycles(100);
    read_register(0, ewh_apb_driver::ErrDataCorrectedOffset, later);
    reported = int'(later - earlier);
  endtask

  virtual task body();
    ewh_script steps;
    ewh_row_watch watch = new(env, 0);
    int reported;
    longint first, bound;

    if (!have_backdoor()) return;
    for (int row = 0; row < Rows; row++) own_line(0, row_line(row));
    for (int row = 0; row < Rows; row++) begin
      flip_word(0, row_line(row), row_word(row));
      watch.add(row_line(row), row_word(row));
    end
    fork
      watch.run(400);
    join_none

    // two loads a cycle on the two ports
    steps = script(0);
    for (int row = 0; row < Rows; row++) begin
      steps.load_on(row % 2, word_addr(row_line(row), row_word(row)));
      steps.ops[$].expect_data = 1;
      steps.ops[$].expected = word_value(row_line(row), row_word(row));
    end
    run_script(steps);
    first = steps.ops[0].accepted_at;
    for (int row = 0; row < Rows; row++) begin
      expect_hit(steps.ops[row], row % 2);
      if (steps.ops[row].accepted_at != first + row / 2)
        env.error("test", $sformatf(
                  "load of row %0d accepted in cycle %0d, the burst needs cycle %0d",
                  row,
                  steps.ops[row].accepted_at,
                  first + row / 2
                  ));
    end
    env.wait_cycles(400);
    expect_counters(0, 0, 0, Rows, 0);
    for (int row = 0; row < Rows; row++) begin
      bit queued = row % 2 == 0;
      bound = steps.ops[row].accepted_at + HitLatency + 15 + 3 * ReserveWait;
      if (queued && watch.clean_at[row] < 0)
        env.error("test", $sformatf("row %0d, taken by the queue, was never scrubbed", row));
      else if (queued && watch.clean_at[row] > bound)
        env.error("test", $sformatf(
                  "row %0d scrubbed in cycle %0d, bound %0d", row, watch.clean_at[row], bound));
      else if (!queued && watch.clean_at[row] >= 0)
        env.error("test", $sformatf(
                  "row %0d, reported beside a row of port 0, was scrubbed in cycle %0d",
                  row,
                  watch.clean_at[row]
                  ));
    end

    // each row alone: the two rows left are found again and then scrubbed
    spaced_reads(reported);
    if (reported != Rows / 2)
      env.error("test", $sformatf(
                "%0d errors reported on the second reads, expected %0d", reported, Rows / 2));
    for (int row = 0; row < Rows; row++)
    if (!watch.clean(row)) env.error("test", $sformatf("row %0d still flipped after its second read", row));
    spaced_reads(reported);
    if (reported != 0)
      env.error("test", $sformatf("%0d errors reported after every row was scrubbed", reported));
    expect_counters(0, 0, 0, Rows + Rows / 2, 0);
    finish();
  endtask
endclass

typedef enum int {
  InstallCorrected,
  InstallLostClean,
  InstallLostDirty
} install_kind_e;

// DR-38: a data scrub of a row in way 0 and a fill install into way 0 of the same set. Thread 0's
// fills use way 0 only. Thread 1 reads a flipped word of the old line, which queues the scrub,
// while the fill of a new line to the set is released at a range of offsets. Whatever the order,
// the new line's tag and data stand: it hits with its own values, and the old line is fetched
// again with its own.
class test_ecc_scrub_install extends ewh_lost_word_test;
  localparam int Offsets = 16;
  localparam int ReserveWait = 4;
  install_kind_e kind;

  function new(ewh_env env, install_kind_e kind);
    super.new(env);
    this.kind = kind;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.load_idle_percent = 0;
    cfg.fabric_random = 0;
  endfunction

  virtual task body();
    ewh_script steps, reader;
    way_t way;
    int word, close;

    if (!have_backdoor()) return;
    set_modes(0, 1, 0);
    set_way_masks(0, 8'h01, 8'hFE);
    for (int offset = 0; offset < Offsets && !env.stopped; offset++) begin
      line_addr_t old_line = BaseLine + 176 + line_addr_t'(offset);
      line_addr_t new_line = old_line + line_addr_t'(Sets);
      longint installed = -1, report;
      word = offset % WordsPerLine;

      // the old line in way 0
      if (kind == InstallLostDirty) own_line(0, old_line);
      else begin
        steps = script(0);
        steps.load(word_addr(old_line, 0));
        run_script(steps);
      end
      if (!env.backdoor.find_way(0, old_line, way) || way != 0) begin
        env.error("test", $sformatf("line %h not installed in way 0", old_line));
        continue;
      end
      if (kind == InstallCorrected) flip_word(0, old_line, word);
      else lose_word(0, old_line, word, kind == InstallLostDirty);

      // thread 0 misses to the new line with its fill held, thread 1 reads the flipped word
      env.home.hold_fills(new_line);
      steps = script(0);
      steps.load(word_addr(new_line, word));
      submit(steps);
      for (int cycles = 0; cycles < 2000 && env.home.parked_count(new_line) < 2; cycles++)
        env.wait_cycles(1);
      if (env.home.parked_count(new_line) < 2)
        env.error("test", $sformatf("offset %0d: fill of line %h never parked", offset, new_line));
      reader = script(1);
      if (kind == InstallLostDirty) reader.load_error(word_addr(old_line, word), SizeDouble, 1);
      else reader.load_on(1, word_addr(old_line, word));
      submit(reader);
      env.wait_cycles(offset);
      env.home.release_fills(new_line, env.cycle);
      for (int cycles = 0; cycles < 200 && installed < 0; cycles++) begin
        env.wait_cycles(1);
        if (probe_fill_install[0] && probe_fill_line[0] == new_line) installed = env.cycle;
      end
      run_programs(20000);
      env.wait_quiet(20000);
      env.wait_cycles(100);
      report = reader.ops[0].first_accepted_at + HitLatency;
      if (installed >= report && installed <= report + 5 + ReserveWait) close++;
      $display("offset %0d: report of the old line in cycle %0d, install of the new one in cycle %0d",
               offset, report, installed);

      // the new line holds way 0 with its own tag and data, the old one is fetched again
      if (!env.backdoor.find_way(0, new_line, way) || way != 0)
        env.error("test", $sformatf("offset %0d: line %h not in way 0", offset, new_line));
      steps = script(0);
      for (int w = 0; w < WordsPerLine; w++) steps.load(word_addr(new_line, w));
      run_script(steps);
      for (int w = 0; w < WordsPerLine; w++) expect_hit(steps.ops[w], steps.ops[w].answered_port);
      if (kind == InstallLostDirty) read_elsewhere(1, old_line, word);
      else begin
        steps = script(1);
        for (int w = 0; w < WordsPerLine; w++) steps.load(word_addr(old_line, w));
        run_script(steps);
      end
    end
    // the sweep must have put installs inside the window of a pending scrub
    if (close < 3)
      env.error("test", $sformatf(
                "%0d of %0d installs fell within %0d cycles after the report, 3 needed",
                close,
                Offsets,
                5 + ReserveWait
                ));
    else $display("figure: installs within the scrub window = %0d of %0d", close, Offsets);
    finish();
  endtask
endclass

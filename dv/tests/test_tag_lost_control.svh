// The committed drain of test_tag_stuck_drain with a second bit stuck in the same control-copy
// way, so that the control copy is uncorrectable while both load ports' copies still hold the
// tag. The retire pass takes the tag from load port 0's copy and pins the way under it, the
// committed stores drain, and once the drain has ended the way is written back and retired.
// DrainSnooped reads the line on core 1 from the COMMIT on, so that a snoop meets the pinned way.
class test_tag_lost_control_drain extends test_tag_stuck_drain;
  localparam int SecondStuckBit = 14;
  // Interface, section Scrubbing: a tag taken from load port 0's copy is rewritten by
  // l+11+2 x ReserveWait.
  localparam int PortRewriteCycles = 11;

  function new(ewh_env env, drain_case_e kind);
    super.new(env, kind);
  endfunction

  function int port_rewrite_bound();
    return PortRewriteCycles + 2 * reserve_wait();
  endfunction

  // the rewrite from load port 0's copy, the next lookup and the pinning pass
  function int pin_bound();
    return port_rewrite_bound() + 1 + retire_bound();
  endfunction

  function logic [MaxCheckWidth-1:0] stuck_syndrome();
    int bits[$] = '{StuckBit, SecondStuckBit};
    return tag_flip_syndrome(bits);
  endfunction

  virtual task body();
    line_addr_t lines[4];
    line_addr_t line;
    set_t set;
    way_t way, now_way;
    // The snooped case sticks the third line, whose committed stores come after the COMMIT
    // like those of the fourth, so that the pin covers the stores of two lines. With the
    // fourth line alone it lasts about as long as one resend of the snoop.
    int stuck_index = kind == DrainSnooped ? 2 : 3;
    longint previous, commit_at = -1, lookup_at = -1, begin_at = -1, drained_at = -1;
    longint invalid_at = -1, last_report = -1, deadline = Never;
    bit watching = 1, late_reported = 0, ok;
    int commit_flag = next_flag++;
    int read_flag = next_flag++;
    mesi_e state_at_commit = MesiI;
    ewh_script writer, reader;
    virtual ewh_core_if core = env.cores[0].vif;
    set_t retired_sets[$];
    way_t retired_ways[$];

    start_stuck(ok);
    if (!ok) return;
    for (int i = 0; i < 4; i++) lines[i] = DrainBase + line_addr_t'(2 * i + 1);
    line = lines[stuck_index];
    set = set_of(line);
    for (int i = 0; i < 4; i++) own_line(0, lines[i]);
    if (!way_of(0, line, way)) begin
      env.error("test", $sformatf("core 0 holds no line %h", line));
      return;
    end

    // both bits stuck in the cycle of the COMMIT's acceptance
    previous = env.refusal.commit_cycle[0][0];
    fork
      while (watching && !env.stopped) begin
        @(env.cycle_done);
        if (commit_at < 0 && env.refusal.commit_cycle[0][0] != previous) begin
          commit_at = env.refusal.commit_cycle[0][0];
          if (core.store_buffer_empty[0] !== 1'b0)
            env.error("test", "store buffer of thread 0 empty when its COMMIT was accepted");
          state_at_commit = way_backdoor.line_state(0, set, way);
          void'(stick_opposite(0, CopyControl, set, way, StuckBit));
          void'(stick_opposite(0, CopyControl, set, way, SecondStuckBit));
          raise(commit_flag);
        end
        if (commit_at < 0) continue;

        // reports of the way come two cycles after their lookup
        if (env.cycle > commit_at && control_report(set, way)) begin
          if (lookup_at < 0) lookup_at = env.cycle - 2;
          if (drained_at < 0) last_report = env.cycle;
        end
        if (lookup_at >= 0) deadline = lookup_at + pin_bound() + drain_cycles();

        if (drained_at < 0 && env.cycle > commit_at && core.store_buffer_empty[0] === 1'b1)
          drained_at = env.cycle;
        if (begin_at < 0 && core.tx_cmd_valid && core.tx_cmd_ready[0] && core.tx_cmd.thread == 0 &&
            core.tx_cmd.op == TxBegin) begin
          begin_at = env.cycle;
          raise(read_flag);
        end
        if (invalid_at < 0 && way_backdoor.line_state(0, set, way) == MesiI) invalid_at = env.cycle;
        sample_snoops(line);
        if (begin_at < 0 && env.cycle > deadline && !late_reported) begin
          late_reported = 1;
          env.error("test", $sformatf(
                    "outer BEGIN of core 0 thread 0 not accepted by cycle %0d: COMMIT accepted in cycle %0d, first control-copy lookup meeting the two stuck bits in cycle %0d",
                    deadline,
                    commit_at,
                    lookup_at
                    ));
        end
      end
    join_none

    writer = script(0);
    writer.tx_begin();
    for (int i = 0; i < 4; i++)
      for (int chunk = 0; chunk < ChunksPerLine; chunk++)
        writer.store(line_base(lines[i]) + paddr_t'(16 * chunk), committed_value(lines[i], chunk));
    writer.tx_commit(1, 0);
    writer.tx_begin();
    writer.store(line_base(lines[0]), ~committed_value(lines[0], 0));
    writer.tx_commit(1, 0);
    submit(writer);
    reader = script(2);
    reader.wait_for(kind == DrainSnooped ? commit_flag : read_flag);
    for (int i = 2; i < 4; i++)
      for (int chunk = 0; chunk < ChunksPerLine; chunk++) begin
        logic [127:0] value = committed_value(lines[i], chunk);
        reader.load_expect(line_base(lines[i]) + paddr_t'(16 * chunk), SizeDouble, value[63:0]);
      end
    submit(reader);
    run_programs(ProgramCycles);
    env.wait_quiet(ProgramCycles);
    retired_sets.push_back(set);
    retired_ways.push_back(way);
    wait_retired(0, 1, RetireCycles);
    env.wait_cycles(4);
    watching = 0;
    if (env.stopped) return;

    $display(
        "cycle %0d: COMMIT accepted with the way in %s, two stuck bits met by the lookup in cycle %0d, last report before the drain ended in cycle %0d, store buffer empty from cycle %0d, next outer BEGIN accepted in cycle %0d (bound %0d), way invalid from cycle %0d",
        commit_at, state_at_commit.name(), lookup_at, last_report, drained_at, begin_at, deadline,
        invalid_at);
    if (commit_at < 0) begin
      env.error("test", "the COMMIT of thread 0 was never seen");
      return;
    end
    if (!(state_at_commit inside {MesiE, MesiM}))
      env.error("test", $sformatf(
                "line %h in %s at the COMMIT, expected E or M", line, state_at_commit.name()));
    if (lookup_at < 0)
      env.error("test", $sformatf(
                "no control-copy lookup met the stuck bits of set %0d way %0d after the COMMIT",
                set,
                way
                ));
    if (drained_at < 0) env.error("test", "the drain of the committed stores never ended");
    if (begin_at < 0) env.error("test", "the next outer BEGIN of thread 0 was never accepted");
    else if (drained_at >= 0 && begin_at < drained_at)
      env.error("test", $sformatf(
                "outer BEGIN accepted in cycle %0d, before the store buffer was seen empty in cycle %0d",
                begin_at,
                drained_at
                ));
    check_lost_snoops(drained_at, last_report);

    // retired once the drain was over, and written back under the load port's tag
    expect_retired(retired_sets, retired_ways);
    if (way_backdoor.line_state(0, set, way) != MesiI)
      env.error("test", $sformatf("way %0d of set %0d valid after its retirement", way, set));
    if (drained_at >= 0 && invalid_at >= 0 && invalid_at + 1 < drained_at)
      env.error("test", $sformatf(
                "way invalid from cycle %0d, before the drain of its committed stores ended in cycle %0d",
                invalid_at,
                drained_at
                ));
    if (write_backs_of(0, line, commit_at) != 1)
      env.error("test", $sformatf(
                "%0d WriteBacks of line %h after the COMMIT, expected 1",
                write_backs_of(
                    0, line, commit_at
                ),
                line
                ));
    for (int c = 0; c < Cores; c++) for (int t = 0; t < 2; t++) expect_no_aborts(c, t);
    expect_commits(0, 0, 2);
    check_lost_registers(set, way, line);
    stuck.stuck_summary();

    // the committed stores reached the home node, the second transaction's over chunk 0
    finish();
    for (int i = 0; i < 4; i++)
      for (int chunk = 0; chunk < ChunksPerLine; chunk++) begin
        logic [511:0] data = env.home.line_data(lines[i]);
        logic [127:0] expected = committed_value(lines[i], chunk);
        if (i == 0 && chunk == 0) expected = ~expected;
        if (data[128*chunk+:128] != expected)
          env.error("test", $sformatf(
                    "home node chunk %0d of line %h is %h after the drain, expected the committed %h",
                    chunk,
                    lines[i],
                    data[128*chunk+:128],
                    expected
                    ));
      end
    if (way_of(0, line, now_way) && now_way == way)
      env.error("test", $sformatf("line %h back in its retired way", line));
  endtask

  // Every report of the way is uncorrectable and from the control copy. The load ports' copies
  // are clean and the retire pass's own lookups of them report nothing, so no corrected tag
  // error is counted.
  task check_lost_registers(set_t set, way_t way, line_addr_t line);
    logic [31:0] uncorrected, seen;
    logic [31:0] expected = log_value(1, CopyControl, 1, 1, set, way, 0, stuck_syndrome());
    env.apb[0].read_value(ewh_apb_driver::ErrTagUncorrectedOffset, uncorrected);
    if (uncorrected == 0)
      env.error("test", "ERR_TAG_UNCORRECTED 0 after two stuck bits in the control copy");
    expect_counters(0, 0, int'(uncorrected), 0, 0);
    env.apb[0].read_expect(ewh_apb_driver::ErrStatusOffset, uncorrected > 1 ? 32'hA : 32'h2);
    env.apb[0].read_value(ewh_apb_driver::ErrLogOffset, seen);
    if (seen !== expected)
      env.error("core 0 log", $sformatf(
                "ERR_LOG %h, expected %h (tag, control copy, uncorrectable, line known, set %0d, way %0d)",
                seen,
                expected,
                set,
                way
                ));
    env.apb[0].read_expect(ewh_apb_driver::ErrLogLineOffset, line[31:0]);
    env.apb[0].read_expect(ewh_apb_driver::ErrLogLineHighOffset, 32'(line[LineAddrWidth-1:32]));
    for (int c = 1; c < Cores; c++) begin
      expect_counters(c, 0, 0, 0, 0);
      env.apb[c].read_expect(ewh_apb_driver::ErrStatusOffset, 32'h0);
    end
  endtask

  // After the drain the pin ends, the stuck bits are met again, and the way is retired within
  // one more scrub from load port 0's copy and one retire. Each of the two lookups can wait for
  // one resend of the snoop. With DrainSnooped a snoop must also have met the pinned way: its
  // acceptance came after the last report of the way and its answer before the drain ended. A
  // line with the W bit of a draining thread is answered SnpRetry, so that is the answer it
  // must get.
  function void check_lost_snoops(longint drained_at, longint last_report);
    longint done = -1, bound;
    int retries = 0, pinned = 0;
    foreach (snoop_accepts[i]) begin
      if (snoop_retried[i]) retries++;
      else if (done < 0) done = snoop_answers[i];
      if (drained_at >= 0 && snoop_accepts[i] > last_report && snoop_answers[i] < drained_at) begin
        pinned++;
        if (!snoop_retried[i])
          env.error("test", $sformatf(
                    "snoop of the pinned line accepted in cycle %0d answered in cycle %0d other than SnpRetry, while its thread still drained",
                    snoop_accepts[i],
                    snoop_answers[i]
                    ));
      end
    end
    $display(
        "figure: snoops of the line = %0d, SnpRetry %0d, %0d met the pinned way, first accepted in cycle %0d, completed in cycle %0d (no target)",
        snoop_accepts.size(), retries, pinned, snoop_accepts.size() > 0 ? snoop_accepts[0] : -1,
        done);
    if (snoop_accepts.size() == 0) begin
      env.error("test", "core 0 answered no snoop of the line");
      return;
    end
    if (kind == DrainSnooped && pinned == 0)
      env.error("test", $sformatf(
                "no snoop of the line was accepted after the last report of the way in cycle %0d and answered before the drain ended in cycle %0d",
                last_report,
                drained_at
                ));
    if (done < 0) begin
      env.error("test", $sformatf("no snoop of the line completed, %0d answered SnpRetry", retries
                ));
      return;
    end
    if (drained_at < 0) return;
    bound = (snoop_accepts[0] > drained_at ? snoop_accepts[0] : drained_at) +
        port_rewrite_bound() + retire_bound() +
        2 * (int'(cfg.retry_delay_max) + 2 * int'(cfg.latency_max));
    if (done > bound)
      env.error("test", $sformatf(
                "first snoop of the line accepted in cycle %0d completed in cycle %0d, after cycle %0d (drain ended in cycle %0d)",
                snoop_accepts[0],
                done,
                bound,
                drained_at
                ));
  endfunction
endclass

// A line in M with no transaction, whose way has two tag bits stuck in the control copy. A store
// of core 0's other thread to another line of the set meets the error first, and the tag scrub
// takes the tag from load port 0's copy. The stuck bits bring the error back, and the retire
// writes the line back under that tag and retires the way. Core 1 then reads the line and gets
// the stored data. The store comes first because a snoop whose lookup falls in the cycle of the
// scrub's write takes the rewritten tag and is answered with the data, which would leave the
// line clean and the error unseen until the next lookup. The fence holds core 1's read back
// until the store is written, and the read snoops core 0 only when the line is still there.
class test_tag_lost_control_dirty extends test_tag_stuck_bound;
  localparam line_addr_t DirtyLine = line_addr_t'(40'h00_0D00_0000 >> 6) + 5;
  localparam int FirstBit = 9;
  localparam int SecondBit = 14;
  localparam int PortRewriteCycles = 11;

  longint report_lookups[$];

  function new(ewh_env env);
    super.new(env, CopyControl);
  endfunction

  function int port_rewrite_bound();
    return PortRewriteCycles + 2 * reserve_wait();
  endfunction

  virtual task body();
    line_addr_t line = DirtyLine;
    line_addr_t beside = DirtyLine + line_addr_t'(Sets);
    set_t set = set_of(line);
    way_t way, beside_way, now_way;
    longint since, invalid_at = -1;
    ewh_script steps;
    set_t sets[$];
    way_t ways[$];
    int bits[$] = '{FirstBit, SecondBit};
    bit watching = 1;
    bit ok;

    start_stuck(ok);
    if (!ok) return;
    own_line(0, line);
    own_line(1, beside);
    if (!way_of(0, line, way) || !way_of(0, beside, beside_way)) begin
      env.error("test", $sformatf("core 0 holds no line %h or %h", line, beside));
      return;
    end
    if (way_backdoor.line_state(0, set, way) != MesiM)
      env.error("test", $sformatf(
                "line %h in %s before the stuck bits, expected M",
                line,
                way_backdoor.line_state(
                    0, set, way
                ).name()
                ));
    since = env.cycle;
    void'(stick_opposite(0, CopyControl, set, way, FirstBit));
    void'(stick_opposite(0, CopyControl, set, way, SecondBit));
    fork
      while (watching && !env.stopped) begin
        @(env.cycle_done);
        if (invalid_at < 0 && way_backdoor.line_state(0, set, way) == MesiI) invalid_at = env.cycle;
        for (int i = 0; i < control_reports(set, way); i++) report_lookups.push_back(env.cycle - 2);
      end
    join_none

    watch_snoops(0, line);
    steps = script(1);
    steps.store(line_base(beside), ~chunk_value(beside, 0));
    steps.fence();
    run_script(steps, 5000);
    steps = script(2);
    steps.load_expect(word_addr(line, 3), SizeDouble, word_value(line, 3));
    run_script(steps, 5000);
    snoop_watch = 0;
    watching = 0;
    check_retire_bound(invalid_at);

    // retired, written back once under the load port's tag
    wait_retired(0, 1, 1000);
    sets.push_back(set);
    ways.push_back(way);
    expect_table(0, sets, ways);
    if (way_backdoor.line_state(0, set, way) != MesiI)
      env.error("test", $sformatf("way %0d of set %0d valid after its retirement", way, set));
    if (write_backs_of(0, line, since) != 1)
      env.error("test", $sformatf(
                "%0d WriteBacks of line %h after its control copy was lost, expected 1",
                write_backs_of(
                    0, line, since
                ),
                line
                ));
    if (!way_of(0, beside, now_way) || now_way != beside_way)
      env.error("test", $sformatf(
                "line %h left way %0d of the set with the lost control copy", beside, beside_way));
    env.wait_quiet(20000);
    expect_home_line(line, 8'h00, "after the retirement");
    for (int c = 0; c < Cores; c++) for (int t = 0; t < 2; t++) expect_no_aborts(c, t);
    expect_status_bit(0, Fatal, 0, "FATAL", "after two stuck control-copy tag bits");
    expect_status_bit(0, RetireFull, 0, "RETIRE_FULL", "after one retirement");
    // the store's lookup of the other line made the first report
    env.apb[0].read_expect(ewh_apb_driver::ErrLogOffset,
                           log_value(1, CopyControl, 1, 1, set, way, 0, tag_flip_syndrome(bits)));
    env.apb[0].read_expect(ewh_apb_driver::ErrLogLineOffset, beside[31:0]);
    env.apb[0].read_expect(ewh_apb_driver::ErrLogLineHighOffset, 32'(beside[LineAddrWidth-1:32]));
    stuck.stuck_summary();

    steps = script(0);
    for (int w = 0; w < WordsPerLine; w++)
      steps.load_expect(word_addr(line, w), SizeDouble, word_value(line, w));
    run_script(steps);
    if (way_of(0, line, now_way) && now_way == way)
      env.error("test", $sformatf("line %h refetched into its retired way", line));
    finish();
  endtask

  // reports of the way's control copy in this cycle, from every reporter
  function int control_reports(set_t set, way_t way);
    int count = 0;
    for (int source = 0; source < EccReporters; source++) begin
      ecc_report_t report = probe_ecc_reports[0][source];
      if (report.valid && report.tag && report.copy == CopyControl && report.set == set &&
          report.way == way)
        count++;
    end
    return count;
  endfunction

  // The first report gives l. The way is rewritten from load port 0's copy by l+11+2 x
  // ReserveWait, and l' is the first report's lookup after that. Without one, the lookups of
  // the retried store went on every cycle, so l' came no later than the cycle after the
  // rewrite. The way is invalidated by l'+6+ReserveWait, and a snoop accepted from then on
  // completes.
  task check_retire_bound(longint invalid_at);
    longint first = -1, again = -1, bound, late = -1, done = -1;
    int retries = 0;
    logic [31:0] uncorrected;
    if (report_lookups.size() == 0) begin
      env.error("test", "no control-copy lookup reported the two stuck bits");
      return;
    end
    first = report_lookups[0];
    foreach (report_lookups[i])
      if (again < 0 && report_lookups[i] > first + port_rewrite_bound()) again = report_lookups[i];
    bound = (again < 0 ? first + port_rewrite_bound() + 1 : again) + retire_bound();
    foreach (snoop_accepts[i]) begin
      if (snoop_retried[i]) begin
        retries++;
        if (snoop_accepts[i] >= bound) late = snoop_accepts[i];
      end else if (done < 0) done = snoop_answers[i];
    end
    $display(
        "figure: first lookup meeting the stuck bits in cycle %0d, first after the rewrite bound in cycle %0d, way invalid in cycle %0d (bound %0d), snoops of the line %0d with %0d SnpRetry, completed in cycle %0d (no target)",
        first, again, invalid_at, bound, snoop_accepts.size(), retries, done);
    if (invalid_at < 0 || invalid_at > bound)
      env.error("test", $sformatf(
                "way invalid from cycle %0d, expected by cycle %0d; first lookup meeting the stuck bits in cycle %0d, first after the rewrite bound in cycle %0d",
                invalid_at,
                bound,
                first,
                again
                ));
    if (snoop_accepts.size() > 0 && done < 0) env.error("test", "no snoop of the line completed");
    if (late >= 0)
      env.error("test", $sformatf(
                "snoop accepted in cycle %0d answered SnpRetry, at or after cycle %0d from which every snoop completes",
                late,
                bound
                ));
    // every report of the control copy is counted, and the stolen lookups of the load ports'
    // copies report nothing
    env.apb[0].read_value(ewh_apb_driver::ErrTagUncorrectedOffset, uncorrected);
    if (int'(uncorrected) != report_lookups.size())
      env.error("test", $sformatf(
                "ERR_TAG_UNCORRECTED %0d after %0d reports of the control copy",
                uncorrected,
                report_lookups.size()
                ));
    env.apb[0].read_expect(ewh_apb_driver::ErrTagCorrectedOffset, 32'h0);
    env.apb[0].read_expect(ewh_apb_driver::ErrStatusOffset, uncorrected > 1 ? 32'hA : 32'h2);
  endtask
endclass

// A line in M with no transaction, with two tag bits stuck in each of its way's three copies.
// Core 1 reads the line. The tag scrub finds every copy uncorrectable, so the way is invalidated
// without a WriteBack or a table entry and FATAL is set. The snoop is then answered for an
// invalid line, and core 1 reads the home node's copy from before the stores. The stuck bits
// stay in the way, which is not retired, so core 0 is not made to fetch the line again.
class test_tag_lost_all_copies extends ewh_tag_lost_test;
  ewh_tag_stuck stuck;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fabric_random = 0;
  endfunction

  virtual task body();
    line_addr_t line = lost_line(0) + line_addr_t'(7 * Sets);
    set_t set = set_of(line);
    way_t way;
    longint since, invalid_at = -1;
    logic [511:0] home_before;
    logic [31:0] uncorrected;
    ewh_script steps;
    bit watching = 1;
    int count;

    if (!have_way_backdoor()) return;
    stuck = new(env);
    env.tag_flips = stuck;
    stuck.start();
    own_line(0, line);
    if (!way_of(0, line, way)) begin
      env.error("test", $sformatf("core 0 holds no line %h", line));
      return;
    end
    if (way_backdoor.line_state(0, set, way) != MesiM)
      env.error("test", $sformatf(
                "line %h in %s before the stuck bits, expected M",
                line,
                way_backdoor.line_state(
                    0, set, way
                ).name()
                ));
    home_before = env.home.line_data(line);
    for (int w = 0; w < WordsPerLine; w++)
      if (home_before[64*w+:64] == word_value(line, w))
        env.error("test", $sformatf(
                  "home node word %0d of line %h already holds the cache's value", w, line));
    forget_line(line);

    // the same two bits stuck in every copy
    since = env.cycle;
    for (int copy = 0; copy < 3; copy++)
      for (int i = 0; i < 2; i++) begin
        logic [TagCodeWidth-1:0] code = way_backdoor.tag_code(0, tag_copy_e'(copy), set, way);
        void'(stuck.stick(0, tag_copy_e'(copy), set, way, lost_bits(i), !code[lost_bits(i)]));
      end
    fork
      while (watching && !env.stopped) begin
        @(env.cycle_done);
        if (invalid_at < 0 && way_backdoor.line_state(0, set, way) == MesiI) invalid_at = env.cycle;
      end
    join_none

    steps = script(2);
    steps.load_expect(word_addr(line, 3), SizeDouble, home_before[64*3+:64]);
    run_script(steps, 5000);
    watching = 0;
    $display("cycle %0d: stuck bits placed, way invalid from cycle %0d", since, invalid_at);

    if (invalid_at < 0)
      env.error("test", $sformatf(
                "way %0d of set %0d never invalidated after all three tag copies were lost", way, set
                ));
    if (write_backs_of(0, line, since) != 0)
      env.error("test", $sformatf(
                "line %h written back after all three copies of its tag were lost", line));
    if (env.home.line_data(line) != home_before)
      env.error("test", $sformatf("home node copy of line %h changed after the loss", line));
    read_count(0, count);
    if (count != 0)
      env.error("test", $sformatf("RETIRED_COUNT %0d after a lost tag, expected 0", count));
    for (int c = 0; c < Cores; c++) for (int t = 0; t < 2; t++) expect_no_aborts(c, t);

    // The snoops met the error on the control copy. The scrub's reads of the two load port
    // copies and the retire operation's own lookup may each report once more.
    expect_lost_registers(0, 1, int'(stuck.stuck_excused) + 3, 1, "after the loss", uncorrected);
    expect_lost_log(0, CopyControl, set, way, line);
    others_quiet();
    stuck.stuck_summary();
    finish();
  endtask
endclass

function automatic ewh_test make_tag_lost_control_test(string name, ewh_env env);
  case (name)
    "tag_lost_control_drain": begin
      test_tag_lost_control_drain test = new(env, DrainAlone);
      return test;
    end
    "tag_lost_control_snoop": begin
      test_tag_lost_control_drain test = new(env, DrainSnooped);
      return test;
    end
    "tag_lost_control_dirty": begin
      test_tag_lost_control_dirty test = new(env);
      return test;
    end
    "tag_lost_all_copies": begin
      test_tag_lost_all_copies test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

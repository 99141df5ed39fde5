ecc_report_t [EccReporters-1:0] probe_ecc_reports[Cores];

typedef enum int {
  DrainAlone,
  DrainSnooped,
  DrainTableFull,
  DrainSecondWay,
  DrainTwoStuck
} drain_case_e;

// A committed transaction whose last stores still have to drain to a way whose control-copy tag
// has a stuck bit. Thread 0 of core 0 writes sixteen chunks, the whole store buffer, of four lines
// it holds in M, and commits. In the cycle in which the COMMIT is accepted a tag bit of the last
// line's way is stuck in the control copy, so the drain's store write meets the tag error, the
// tag scrub rewrites the way, the error comes back and the retire of the way meets the W bit of
// the draining thread. The thread then presents its next outer BEGIN, which must be accepted
// once the drain has ended, and a read of the line on core 1 afterwards gets the committed data
// and leaves the way retired.
//
// DrainSnooped starts that read at the COMMIT, so its snoop reaches core 0 while the store
// waits. DrainTableFull fills the retired-way table first with eight ways of stuck data bits, so
// the retire is refused for want of room. DrainSecondWay sticks the bit in the third line and
// flips one control-copy tag bit of the fourth line's way, so the drain meets a second tag error
// after the stuck way, which its own tag scrub must clear while the stuck way waits for the
// drain. DrainTwoStuck sticks a bit in the control copy of both of those ways, and both are
// retired after the drain.
class test_tag_stuck_drain extends ewh_tag_stuck_test;
  localparam line_addr_t DrainBase = line_addr_t'(40'h00_0A00_0000 >> 6);
  localparam line_addr_t FillBase = line_addr_t'(40'h00_0B00_0000 >> 6);
  localparam int StuckBit = 9;
  localparam int FlipBit = 14;
  localparam int FillBit = 33;
  localparam int ProgramCycles = 5000;
  localparam int RetireCycles = 4000;
  // Interface, sections Scrubbing and Way retirement: the drain looks the control copy up from l
  // on, so the retire pass that meets the stuck bit again comes by l+15+3 x ReserveWait. Each
  // committed store then takes at most two data-macro slots (section Requests that meet), the
  // buffer reads empty a cycle after the last write, and the BEGIN is taken a cycle later.
  localparam int BeginCycles = 2;

  drain_case_e kind;

  longint snoop_accepted[int];
  longint snoop_accepts[$];
  longint snoop_answers[$];
  bit snoop_retried[$];

  function new(ewh_env env, drain_case_e kind);
    super.new(env);
    this.kind = kind;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.store_idle_percent = 0;
    cfg.fabric_random = 0;
  endfunction

  function logic [127:0] committed_value(line_addr_t line, int chunk);
    return ~chunk_value(line, chunk) ^ 128'h3C3C;
  endfunction

  function int drain_cycles();
    return 2 * int'(SbEntries) + BeginCycles;
  endfunction

  // After the drain a lookup that meets the error again is followed by one scrub and one retire,
  // and each of the two lookups they need can wait for one resend of the snoop.
  function int snoop_cycles();
    return rewrite_bound() + retire_bound() +
        2 * (int'(cfg.retry_delay_max) + 2 * int'(cfg.latency_max));
  endfunction

  // a report of the control copy for the way, in the cycle after its C2
  function bit control_report(set_t set, way_t way);
    for (int source = 0; source < EccReporters; source++) begin
      ecc_report_t report = probe_ecc_reports[0][source];
      if (report.valid && report.tag && report.copy == CopyControl && report.set == set &&
          report.way == way)
        return 1;
    end
    return 0;
  endfunction

  function void sample_snoops(line_addr_t line);
    virtual ewh_fabric_if fabric = env.home.vif[0];
    if (fabric.snp_valid && fabric.snp_ready && fabric.snp.line == line)
      snoop_accepted[int'(fabric.snp.id)] = env.cycle;
    if (fabric.rsp_out_valid && fabric.rsp_out_ready && fabric.rsp_out.op != RspCompAck &&
        snoop_accepted.exists(
            int'(fabric.rsp_out.id)
        )) begin
      snoop_accepts.push_back(snoop_accepted[int'(fabric.rsp_out.id)]);
      snoop_answers.push_back(env.cycle);
      snoop_retried.push_back(fabric.rsp_out.op == RspSnpRetry);
      snoop_accepted.delete(int'(fabric.rsp_out.id));
    end
  endfunction

  // clean lines of other sets, each retired by a stuck data bit that two loads meet
  task fill_table(output set_t sets[$], output way_t ways[$]);
    for (int i = 0; i < RetiredEntries && !env.stopped; i++) begin
      line_addr_t filler = FillBase + line_addr_t'(16 + i);
      int word = i % WordsPerLine;
      way_t way;
      ewh_script steps = script(0);
      steps.load(word_addr(filler, 0));
      run_script(steps);
      if (!way_of(0, filler, way)) begin
        env.error("test", $sformatf("core 0 holds no line %h", filler));
        return;
      end
      stick_word(0, set_of(filler), way, word, FillBit);
      recur_loads(0, filler, word, 0);
      wait_retired(0, i + 1);
      sets.push_back(set_of(filler));
      ways.push_back(way);
    end
  endtask

  virtual task body();
    line_addr_t lines[4];
    line_addr_t line, second;
    set_t set, second_set;
    way_t way, second_way, now_way;
    longint previous, commit_at = -1, lookup_at = -1, second_at = -1, begin_at = -1;
    longint drained_at = -1, invalid_at = -1, deadline = Never;
    bit watching = 1, late_reported = 0, ok;
    bit table_full = kind == DrainTableFull;
    bit two_ways = kind inside {DrainSecondWay, DrainTwoStuck};
    // a flip needs one scrub, a second stuck bit a scrub and a retire
    int second_bound = (kind == DrainTwoStuck ? every_cycle_bound() : rewrite_bound()) +
        drain_cycles();
    int commit_flag = next_flag++;
    int read_flag = next_flag++;
    mesi_e state_at_commit = MesiI;
    ewh_script writer, reader;
    virtual ewh_core_if core = env.cores[0].vif;
    set_t retired_sets[$];
    way_t retired_ways[$];

    start_stuck(ok);
    if (!ok) return;
    if (table_full) begin
      fill_table(retired_sets, retired_ways);
      if (env.stopped) return;
    end
    for (int i = 0; i < 4; i++) lines[i] = DrainBase + line_addr_t'(2 * i + 1);
    line = lines[two_ways?2 : 3];
    second = lines[3];
    set = set_of(line);
    second_set = set_of(second);
    for (int i = 0; i < 4; i++) own_line(0, lines[i]);
    if (!way_of(0, line, way) || !way_of(0, second, second_way)) begin
      env.error("test", $sformatf("core 0 holds no line %h or %h", line, second));
      return;
    end

    // the stuck bit in the cycle of the COMMIT's acceptance, then the drain and the way watched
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
          if (kind == DrainSecondWay)
            way_backdoor.flip_tag(0, CopyControl, second_set, second_way, FlipBit);
          if (kind == DrainTwoStuck)
            void'(stick_opposite(0, CopyControl, second_set, second_way, StuckBit));
          raise(commit_flag);
        end
        if (commit_at < 0) continue;

        // the first lookup of each error, two cycles before its report
        if (lookup_at < 0 && env.cycle > commit_at && control_report(set, way))
          lookup_at = env.cycle - 2;
        if (two_ways && second_at < 0 && env.cycle > commit_at && control_report(
                second_set, second_way
            ))
          second_at = env.cycle - 2;
        if (lookup_at >= 0) deadline = lookup_at + every_cycle_bound() + drain_cycles();
        if (lookup_at >= 0 && second_at >= 0 && second_at + second_bound > deadline)
          deadline = second_at + second_bound;

        if (drained_at < 0 && env.cycle > commit_at && core.store_buffer_empty[0] === 1'b1)
          drained_at = env.cycle;
        if (begin_at < 0 && core.tx_cmd_valid && core.tx_cmd_ready[0] && core.tx_cmd.thread == 0 &&
            core.tx_cmd.op == TxBegin) begin
          begin_at = env.cycle;
          // the full table keeps the way, so the bit is released before the line is read again
          if (table_full) way_backdoor.release_tag(0, CopyControl, set, way, StuckBit);
          raise(read_flag);
        end
        if (invalid_at < 0 && way_backdoor.line_state(0, set, way) == MesiI) invalid_at = env.cycle;
        sample_snoops(line);
        if (begin_at < 0 && env.cycle > deadline && !late_reported) begin
          late_reported = 1;
          env.error("test", $sformatf(
                    "outer BEGIN of core 0 thread 0 not accepted by cycle %0d: COMMIT accepted in cycle %0d, first control-copy lookup meeting the stuck bit in cycle %0d%s",
                    deadline,
                    commit_at,
                    lookup_at,
                    second_at < 0 ? "" : $sformatf(
                        ", meeting the error of set %0d way %0d in cycle %0d",
                        second_set,
                        second_way,
                        second_at
                    )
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
    if (!table_full) begin
      retired_sets.push_back(set);
      retired_ways.push_back(way);
    end
    if (kind == DrainTwoStuck) begin
      retired_sets.push_back(second_set);
      retired_ways.push_back(second_way);
    end
    wait_retired(0, retired_sets.size(), RetireCycles);
    env.wait_cycles(4);
    watching = 0;
    if (env.stopped) return;

    $display(
        "cycle %0d: COMMIT accepted with the way in %s, stuck bit met by the lookup in cycle %0d, store buffer empty from cycle %0d, next outer BEGIN accepted in cycle %0d (bound %0d), way invalid from cycle %0d",
        commit_at, state_at_commit.name(), lookup_at, drained_at, begin_at, deadline, invalid_at);
    if (commit_at < 0) begin
      env.error("test", "the COMMIT of thread 0 was never seen");
      return;
    end
    if (!(state_at_commit inside {MesiE, MesiM}))
      env.error("test", $sformatf(
                "line %h in %s at the COMMIT, expected E or M", line, state_at_commit.name()));
    if (lookup_at < 0)
      env.error(
          "test", $sformatf(
          "no control-copy lookup met the stuck bit of set %0d way %0d after the COMMIT", set, way
          ));
    if (two_ways && second_at < 0)
      env.error("test", $sformatf(
                "no control-copy lookup met the error of set %0d way %0d after the COMMIT",
                second_set,
                second_way
                ));
    if (drained_at < 0) env.error("test", "the drain of the committed stores never ended");
    if (begin_at < 0) env.error("test", "the next outer BEGIN of thread 0 was never accepted");
    else if (drained_at >= 0 && begin_at < drained_at)
      env.error("test", $sformatf(
                "outer BEGIN accepted in cycle %0d, before the store buffer was seen empty in cycle %0d",
                begin_at,
                drained_at
                ));
    check_snoops(drained_at, deadline);

    // the way retired after the drain, or with the table full kept with its line
    expect_retired(retired_sets, retired_ways);
    foreach (retired_sets[i])
      if (way_backdoor.line_state(0, retired_sets[i], retired_ways[i]) != MesiI)
        env.error("test", $sformatf(
                  "way %0d of set %0d valid after its retirement", retired_ways[i], retired_sets[i]
                  ));
    if (drained_at >= 0 && invalid_at >= 0 && invalid_at + 1 < drained_at)
      env.error("test", $sformatf(
                "way invalid from cycle %0d, before the drain of its committed stores ended in cycle %0d",
                invalid_at,
                drained_at
                ));
    for (int c = 0; c < Cores; c++) for (int t = 0; t < 2; t++) expect_no_aborts(c, t);
    expect_commits(0, 0, 2);
    expect_status_bit(0, Fatal, 0, "FATAL", "after a stuck control-copy tag bit");
    expect_status_bit(
        0, RetireFull, table_full, "RETIRE_FULL",
        table_full ? "after a retire that the full table refused" : "after one retirement");
    env.apb[0].read_expect(ewh_apb_driver::ErrTagUncorrectedOffset, 32'h0);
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
    if (!table_full && way_of(0, line, now_way) && now_way == way)
      env.error("test", $sformatf("line %h back in its retired way", line));
  endtask

  // the table holds the given ways in any order, and the entries past them read zero
  task expect_retired(set_t sets[$], way_t ways[$]);
    int count;
    bit matched[$];
    read_count(0, count);
    if (count != sets.size())
      env.error("test", $sformatf("core 0 RETIRED_COUNT %0d, expected %0d", count, sets.size()));
    foreach (sets[i]) matched.push_back(0);
    for (int entry = 0; entry < RetiredEntries; entry++) begin
      logic [31:0] value;
      bit found = 0;
      env.apb[0].read_value(retired_way_offset(entry), value);
      if (entry >= sets.size()) begin
        if (value != 0)
          env.error("test", $sformatf("core 0 RETIRED_WAY %0d %h, expected 0", entry, value));
        continue;
      end
      foreach (sets[i])
      if (!found && !matched[i] && value == retired_value(sets[i], ways[i])) begin
        matched[i] = 1;
        found = 1;
      end
      if (!found)
        env.error("test", $sformatf(
                  "core 0 RETIRED_WAY %0d %h names no way retired by the test", entry, value));
    end
  endtask

  // Every snoop of the stuck line ends in an answer that is not SnpRetry, no later than the
  // drain bound and one more scrub and retire. With DrainSnooped the first snoop met the
  // waiting store.
  function void check_snoops(longint drained_at, longint deadline);
    longint done = -1, bound;
    int retries = 0;
    foreach (snoop_accepts[i]) begin
      if (snoop_retried[i]) retries++;
      else if (done < 0) done = snoop_answers[i];
    end
    $display(
        "figure: snoops of the stuck line = %0d, SnpRetry %0d, first accepted in cycle %0d, completed in cycle %0d (no target)",
        snoop_accepts.size(), retries, snoop_accepts.size() > 0 ? snoop_accepts[0] : -1, done);
    if (snoop_accepts.size() == 0) begin
      if (kind == DrainSnooped) env.error("test", "core 0 answered no snoop of the stuck line");
      return;
    end
    if (kind == DrainSnooped && (!snoop_retried[0] || drained_at < 0 ||
                                 snoop_accepts[0] > drained_at))
      env.error("test", $sformatf(
                "first snoop of the stuck line accepted in cycle %0d %s, so none met the waiting store",
                snoop_accepts[0],
                snoop_retried[0] ? "after the drain" : "and completed at once"
                ));
    if (done < 0) begin
      env.error("test", $sformatf(
                "no snoop of the stuck line completed, %0d answered SnpRetry", retries));
      return;
    end
    if (deadline == Never) return;
    bound = (snoop_accepts[0] > deadline ? snoop_accepts[0] : deadline) + snoop_cycles();
    if (done > bound)
      env.error("test", $sformatf(
                "first snoop of the stuck line accepted in cycle %0d completed in cycle %0d, after cycle %0d",
                snoop_accepts[0],
                done,
                bound
                ));
  endfunction
endclass

function automatic ewh_test make_tag_stuck_drain_test(string name, ewh_env env);
  case (name)
    "tag_stuck_control_drain": begin
      test_tag_stuck_drain test = new(env, DrainAlone);
      return test;
    end
    "tag_stuck_control_drain_snoop": begin
      test_tag_stuck_drain test = new(env, DrainSnooped);
      return test;
    end
    "tag_stuck_control_drain_table_full": begin
      test_tag_stuck_drain test = new(env, DrainTableFull);
      return test;
    end
    "tag_stuck_control_drain_second_way": begin
      test_tag_stuck_drain test = new(env, DrainSecondWay);
      return test;
    end
    "tag_stuck_control_drain_two_stuck": begin
      test_tag_stuck_drain test = new(env, DrainTwoStuck);
      return test;
    end
    default: return null;
  endcase
endfunction

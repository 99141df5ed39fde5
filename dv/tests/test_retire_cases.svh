// copies of the nets between the scrub queue, the tag scrub and the fill path
scrub_op_t     probe_tag_entry  [Cores];
bit            probe_tag_take   [Cores];
bit            probe_tag_done   [Cores];
state_update_t probe_scrub_install[Cores];

// A row of a line that a committed transaction wrote recurs while the thread still drains its
// stores. The retire waits for the drain, so the way keeps the line in M until the last
// committed store is written, and only then is the line written back and the way retired.
class test_retire_draining extends ewh_retire_test;
  localparam int StuckWord = 5;
  localparam int StuckBit = 17;
  localparam int OtherLines = 4;

  function new(ewh_env env, bit older_wins);
    super.new(env, older_wins);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.load_idle_percent  = 0;
    cfg.store_idle_percent = 0;
  endfunction

  virtual task body();
    line_addr_t line = RetireLine + 200 + line_addr_t'(older_wins);
    line_addr_t others[OtherLines];
    set_t set = set_of(line);
    way_t way;
    longint since, committed = -1, drained = -1, report, left_line = -1;
    int corrected_before;
    logic [31:0] corrected;
    ewh_retired_watch watch = new(env);
    ewh_script writer, steps;
    set_t sets[$];
    way_t ways[$];

    prepare_retire();
    if (env.stopped || way_backdoor == null) return;

    // The line is clean before BEGIN, because the WriteClean copy of a dirty line would read
    // the stuck word and retire the way while the transaction is active.
    steps = script(0);
    steps.load(word_addr(line, 0));
    run_script(steps);
    for (int i = 0; i < OtherLines; i++) begin
      others[i] = line + line_addr_t'(4 * (i + 1));
      own_line(0, others[i]);
    end
    if (!way_of(0, line, way)) begin
      env.error("test", $sformatf("core 0 holds no line %h", line));
      return;
    end

    // the stuck bit is found and its row scrubbed before the transaction
    env.model.mark_lost(line);
    stick_word(0, set, way, StuckWord, StuckBit);
    steps = script(0);
    steps.load_on(0, word_addr(line, StuckWord));
    run_script(steps);
    env.wait_cycles(100);

    // Fifteen partial stores to other lines, each a read-merge-write, keep the drain busy after
    // the commit. The store to the line gives thread 0 its W bit there.
    writer = script(0);
    writer.tx_begin();
    writer.store(word_addr(line, 0), 128'h0000_0000_0000_0000_D1A1_0000_0000_0001, 16'h00FF);
    for (int i = 0; i < 15; i++)
      writer.store(line_base(others[i/4]) + paddr_t'(16 * (i % 4)),
                   {64'h0, 32'hD1A1_0000 | 32'(i), 32'(i + 2)}, 16'h00FF);
    writer.tx_commit(1, 0);
    writer.load_on(0, word_addr(line, StuckWord));
    writer.fence();
    writer.signal(1);
    since = env.cycle;
    submit(writer);

    // the way holds the line in M until the drain has ended
    while (!env.flags.exists(1) && !env.stopped) begin
      env.wait_cycles(1);
      if (committed < 0 && probe_commit[0][0]) committed = env.cycle;
      if (committed >= 0 && drained < 0 && env.cores[0].vif.store_buffer_empty[0]) drained = env.cycle;
      if (committed >= 0 && drained < 0 && left_line < 0 &&
          way_backdoor.line_state(0, set, way) != MesiM)
        left_line = env.cycle;
    end
    if (committed < 0) begin
      env.error("test", "thread 0 never reached its commit point");
      return;
    end
    if (drained < 0) begin
      for (int i = 0; i < 200 && drained < 0; i++) begin
        env.wait_cycles(1);
        if (env.cores[0].vif.store_buffer_empty[0]) drained = env.cycle;
      end
    end
    report = writer.ops[$-2].accepted_at + HitLatency;
    $display("commit point in cycle %0d, recurring report in cycle %0d, drain ended in cycle %0d",
             committed, report, drained);
    if (left_line >= 0)
      env.error("test", $sformatf(
                "way %0d of set %0d left M in cycle %0d while thread 0 drained (commit %0d, drain end %0d)",
                way,
                set,
                left_line,
                committed,
                drained
                ));

    // Data errors, section Data errors: with no other scrub queued the row's operation comes by
    // r+5+ReserveWait, so a drain that ends later surely met it.
    if (drained < 0 || drained <= report + 5 + int'(DefaultCfg.ReserveWait))
      env.error("test", $sformatf(
                "the drain ended in cycle %0d, before the retire of the report in cycle %0d surely ran, so the case was not reached",
                drained,
                report
                ));

    wait_retired(0, 1);
    sets.push_back(set);
    ways.push_back(way);
    expect_table(0, sets, ways);
    watch.add(0, set, way);
    fork
      watch.run();
    join_none
    run_programs(20000);
    env.wait_quiet(20000);

    expect_commits(0, 0, 1);
    expect_no_aborts(0, 0);
    expect_no_aborts(0, 1);
    expect_abort_counters(0, 0, 0);
    expect_status_bit(0, RetireFull, 0, "RETIRE_FULL", "after the deferred retire");
    if (line_held(0, line))
      env.error("test", $sformatf("core 0 holds line %h after its way was retired", line));
    if (write_backs_of(0, line, since) != 1)
      env.error("test", $sformatf(
                "%0d WriteBacks of line %h after the deferred retire, expected 1",
                write_backs_of(
                    0, line, since
                ),
                line
                ));
    env.apb[0].read_value(ewh_apb_driver::ErrDataCorrectedOffset, corrected);
    if (corrected != 2)
      env.error("test", $sformatf(
                "ERR_DATA_CORRECTED %0d after two loads of the stuck word, expected 2", corrected));

    // the line comes back from the home node with the committed values
    steps = script(0);
    for (int w = 0; w < WordsPerLine; w++) steps.load(word_addr(line, w));
    run_script(steps);
    if (way_of(0, line, way) && way == ways[0])
      env.error("test", $sformatf("line %h refetched into its retired way", line));
    expect_table(0, sets, ways);
    finish();
    if (watch.checks == 0) env.error("test", "the retired way was never checked");
  endtask
endclass

// Stuck bits in two rows of one way, each found and scrubbed, then both found again within two
// cycles. The first recurrence retires the way, and the retire of the second finds the way in
// the table and does nothing: one entry, no RETIRE_FULL, no WriteBack of the clean line.
class test_retire_twice extends ewh_retire_test;
  localparam int FirstWord = 1;
  localparam int SecondWord = 6;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.load_idle_percent = 0;
  endfunction

  // both loads on port 0, so that they go in consecutive cycles and report one a cycle
  task read_both(line_addr_t line, output ewh_script steps);
    steps = script(0);
    steps.load_on(0, word_addr(line, FirstWord));
    steps.load_on(0, word_addr(line, SecondWord));
    run_script(steps);
  endtask

  virtual task body();
    line_addr_t line = RetireLine + 240;
    set_t set = set_of(line);
    way_t way;
    longint since;
    logic [31:0] corrected;
    ewh_retired_watch watch = new(env);
    ewh_script steps;
    set_t sets[$];
    way_t ways[$];

    prepare_retire();
    if (env.stopped || way_backdoor == null) return;
    steps = script(0);
    steps.load(word_addr(line, 0));
    run_script(steps);
    if (!way_of(0, line, way)) begin
      env.error("test", $sformatf("core 0 holds no line %h", line));
      return;
    end
    since = env.cycle;
    env.model.mark_lost(line);
    stick_word(0, set, way, FirstWord, 12);
    stick_word(0, set, way, SecondWord, 44);

    read_both(line, steps);
    env.wait_cycles(100);
    expect_table(0, sets, ways);
    read_both(line, steps);
    $display("recurring loads accepted in cycles %0d and %0d", steps.ops[0].accepted_at,
             steps.ops[1].accepted_at);
    env.wait_cycles(200);

    // four reports mean that both rows recurred, so two retires of the way were queued
    env.apb[0].read_value(ewh_apb_driver::ErrDataCorrectedOffset, corrected);
    if (corrected != 4)
      env.error("test", $sformatf(
                "ERR_DATA_CORRECTED %0d after two loads of each stuck row, expected 4, so the case was not reached",
                corrected
                ));
    sets.push_back(set);
    ways.push_back(way);
    expect_table(0, sets, ways);
    expect_status_bit(0, RetireFull, 0, "RETIRE_FULL", "after the second retire of one way");
    watch.add(0, set, way);
    fork
      watch.run();
    join_none
    if (way_backdoor.line_state(0, set, way) != MesiI)
      env.error("test", $sformatf("retired way %0d of set %0d is valid", way, set));
    if (write_backs_of(0, line, since) != 0)
      env.error("test", $sformatf("clean line %h written back after its way was retired", line));
    expect_no_aborts(0, 0);
    expect_no_aborts(0, 1);

    // the line comes back into another way, and the table keeps its one entry
    steps = script(0);
    for (int w = 0; w < WordsPerLine; w++) steps.load(word_addr(line, w));
    run_script(steps);
    if (way_of(0, line, way) && way == ways[0])
      env.error("test", $sformatf("line %h refetched into its retired way", line));
    env.apb[0].read_expect(ewh_apb_driver::ErrDataCorrectedOffset, 32'd4);
    expect_table(0, sets, ways);
    finish();
    if (watch.checks == 0) env.error("test", "the retired way was never checked");
  endtask
endclass

// A dirty line whose control tag copy is uncorrectable when a stuck row recurs. The retire
// takes the tag from load port 0's copy, writes the line back under it with every word corrected
// and retires the way at the first recurrence.
class test_retire_lost_tag extends ewh_retire_test;
  localparam int StuckWord = 3;
  localparam int RowWord = 2;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    line_addr_t line = RetireLine + 280;
    line_addr_t neighbour = line + line_addr_t'(Sets);
    set_t set = set_of(line);
    way_t way;
    longint since;
    logic [31:0] corrected;
    ewh_retired_watch watch = new(env);
    ewh_script steps;
    set_t sets[$];
    way_t ways[$];

    prepare_retire();
    if (env.stopped || way_backdoor == null) return;
    own_line(0, line);
    if (!way_of(0, line, way)) begin
      env.error("test", $sformatf("core 0 holds no line %h", line));
      return;
    end
    since = env.cycle;
    env.model.mark_lost(line);
    stick_word(0, set, way, StuckWord, 21);
    steps = script(0);
    steps.load_on(0, word_addr(line, StuckWord));
    run_script(steps);
    env.wait_cycles(100);
    expect_table(0, sets, ways);

    // two flips leave the control copy uncorrectable, one flip in the row's other word
    void'(env.backdoor.flip_tag(0, CopyControl, set, way, 3));
    void'(env.backdoor.flip_tag(0, CopyControl, set, way, 20));
    env.backdoor.flip_data_at(0, set, way, RowWord, 30);

    // the recurrence retires the way under load port 0's tag
    steps = script(0);
    steps.load_on(0, word_addr(line, StuckWord));
    run_script(steps);
    wait_retired(0, 1);
    sets.push_back(set);
    ways.push_back(way);
    expect_table(0, sets, ways);
    watch.add(0, set, way);
    fork
      watch.run();
    join_none
    env.wait_quiet(20000);
    expect_status_bit(0, RetireFull, 0, "RETIRE_FULL", "after the retire");
    if (write_backs_of(0, line, since) != 1)
      env.error("test", $sformatf(
                "%0d WriteBacks of line %h after its way was retired, expected 1",
                write_backs_of(
                    0, line, since
                ),
                line
                ));
    expect_home_line(line, 8'h00, "after the retirement");
    env.apb[0].read_value(ewh_apb_driver::ErrDataCorrectedOffset, corrected);
    if (corrected != 2)
      env.error("test", $sformatf(
                "ERR_DATA_CORRECTED %0d after two loads of the stuck word, expected 2", corrected));
    expect_no_aborts(0, 0);
    expect_no_aborts(0, 1);

    // the set still serves a fill and the line comes back into another way
    steps = script(1);
    steps.load(word_addr(neighbour, 0));
    run_script(steps);
    steps = script(0);
    for (int w = 0; w < WordsPerLine; w++) steps.load(word_addr(line, w));
    run_script(steps);
    if (way_of(0, line, way) && way == ways[0])
      env.error("test", $sformatf("line %h refetched into its retired way", line));
    expect_table(0, sets, ways);
    finish();
    if (watch.checks == 0) env.error("test", "the retired way was never checked");
  endtask
endclass

// A tag flip in load port 0's copy of way 0 is met while a fill of a new line into that way
// waits. Thread 1's loads keep the set's macros busy, so the fill and a store of the drain both
// wait and reserve, and the tag scrub that the flip queues can be held behind them when the fill
// installs. In every case the new line is seen under its tag in all three copies and the old
// line misses. The sweep prints how many offsets put an install on the queued scrub, and
// whether any did is left to the cover bin of a tag scrub dropped by an install.
class test_tag_scrub_queued_install extends ewh_tag_test;
  localparam int Offsets = 48;
  localparam line_addr_t CaseLine = TagLine + 512;

  // per offset: the queued scrub was dropped, the scrub was taken first
  int dropped;
  int taken;
  int waited;
  longint installed;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fabric_random = 0;
  endfunction

  // The kept entry is queued from its first cycle on tag_o until its take. An install of its way
  // in a cycle in which it is queued and not taken drops it.
  task watch_entry(set_t set, longint limit);
    bit busy = 0;
    for (longint cycle = 0; cycle < limit && !env.stopped; cycle++) begin
      scrub_op_t entry = probe_tag_entry[0];
      state_update_t install = probe_scrub_install[0];
      bit on_way = install.valid && install.tag_write && install.set == set && install.way == 0;
      if (on_way && installed < 0) installed = env.cycle;
      if (busy && probe_tag_done[0]) busy = 0;
      if (!busy && entry.valid && entry.set == set && entry.way == 0) begin
        if (probe_tag_take[0]) begin
          taken++;
          busy = 1;
        end else begin
          waited++;
          if (on_way) dropped++;
        end
      end
      env.wait_cycles(1);
    end
  endtask

  virtual task body();
    int dropped_total = 0, taken_total = 0, reached = 0, reports = 0;
    bit ok;
    way_t way;

    start_flips(ok);
    if (!ok) return;
    set_modes(0, 1, 0);
    set_way_masks(0, 8'h01, 8'hFE);
    for (int offset = 0; offset < Offsets && !env.stopped; offset++) begin
      line_addr_t old_line = CaseLine + line_addr_t'(offset);
      line_addr_t new_line = old_line + line_addr_t'(Sets);
      line_addr_t first_stream = old_line + line_addr_t'(20 * Sets + 4);
      line_addr_t second_stream = old_line + line_addr_t'(21 * Sets + 8);
      line_addr_t stored[4];
      set_t set = set_of(old_line);
      int start_flag = 200 + offset;
      longint since;
      int bits[$];
      ewh_tag_flip flip;
      ewh_script steps, finder, streamer;
      ewh_op read;

      steps = script(0);
      steps.load(word_addr(old_line, 0));
      run_script(steps);
      if (!locate(0, old_line, way) || way != 0) begin
        env.error("test", $sformatf("line %h not installed in way 0", old_line));
        continue;
      end
      steps = script(1);
      steps.load(word_addr(first_stream, 0));
      steps.load(word_addr(second_stream, 2));
      run_script(steps);
      for (int k = 0; k < 4; k++) begin
        stored[k] = old_line + line_addr_t'((22 + k) * Sets + 12);
        own_line(1, stored[k]);
      end

      bits.push_back((offset * 7) % TagWidth);
      flip = env.tag_flips.make(0, CopyLoad0, set, 0, old_line, bits);

      // Thread 0 misses to the new line with its fill held, then stores to chunk 0 of lines of
      // the set's macros. Thread 1's loads keep macros 0 and 1 of the set busy and meet the flip
      // on the way.
      env.home.hold_fills(new_line);
      finder = script(0);
      finder.load_on(1, word_addr(new_line, 1));
      finder.wait_for(start_flag);
      for (int i = 0; i < 16; i++)
        finder.store(line_base(stored[i%4]), {4{32'(i) ^ 32'h5CA1_AB1E}}, 16'hFFFF);
      submit(finder);
      streamer = script(1);
      streamer.wait_for(start_flag);
      for (int i = 0; i < 64; i++) begin
        if (i == 2) streamer.load_on(0, word_addr(old_line, 2));
        streamer.load_on(0, word_addr(first_stream, 0));
        streamer.load_on(1, word_addr(second_stream, 2));
      end
      submit(streamer);
      for (int cycles = 0; cycles < 2000 && env.home.parked_count(new_line) < 2; cycles++)
        env.wait_cycles(1);
      if (env.home.parked_count(new_line) < 2)
        env.error("test", $sformatf("offset %0d: fill of line %h never parked", offset, new_line));
      // The fill is released from two cycles before the stream starts to three after it, which
      // puts the install from about two to eight cycles after the flip is met.
      if (offset % 6 < 2) begin
        env.home.release_fills(new_line, env.cycle);
        env.wait_cycles(2 - offset % 6);
        since = env.cycle;
        env.flags[start_flag] = 1;
      end else begin
        since = env.cycle;
        env.flags[start_flag] = 1;
        env.wait_cycles(offset % 6 - 2);
        env.home.release_fills(new_line, env.cycle);
      end
      dropped = 0;
      taken = 0;
      waited = 0;
      installed = -1;
      watch_entry(set, 300);
      run_programs(20000);
      env.wait_quiet(20000);
      env.wait_cycles(50);
      foreach (streamer.ops[i])
        if (streamer.ops[i].kind == OpLoad && line_of(streamer.ops[i].addr) == old_line)
          read = streamer.ops[i];
      reports += read.replays;
      if (dropped > 0) reached++;
      dropped_total += dropped;
      taken_total += taken;
      $display(
          "offset %0d: start in cycle %0d, tag load first accepted in cycle %0d, install in cycle %0d, queued scrub waited %0d cycles, dropped %0d, taken %0d, flip %s in cycle %0d",
          offset, since, read.first_accepted_at, installed, waited, dropped, taken,
          flip.repaired ? "scrubbed" : "overwritten", flip.ended);
      if (read.replays < 1 && (installed < 0 || read.first_accepted_at + 2 < installed))
        env.error("test", $sformatf(
                  "offset %0d: the load on port 0 accepted in cycle %0d before the install was not replayed",
                  offset,
                  read.first_accepted_at
                  ));
      if (!flip.repaired &&
          (flip.ended == Never || flip.final_code != clean_tag_code(tag_of(new_line))))
        env.error("test", $sformatf(
                  "offset %0d: port 0's copy of way 0 ended as %h in cycle %0d",
                  offset,
                  flip.final_code,
                  flip.ended
                  ));

      // new line under its tag in all three copies, the old one misses and nothing leaves
      if (installed >= 0 && installed + 2 < read.accepted_at && read.latency == HitLatency)
        env.error("test", $sformatf(
                  "offset %0d: load of the old line accepted in cycle %0d hit after the install in cycle %0d",
                  offset,
                  read.accepted_at,
                  installed
                  ));
      foreach (env.home.request_log[0][i])
        if (env.home.request_log[0][i].cycle >= since && env.home.request_log[0][i].line == old_line &&
            env.home.request_log[0][i].op == ReqWriteBack)
          env.error("test", $sformatf(
                    "offset %0d: WriteBack of the clean old line %h in cycle %0d",
                    offset,
                    old_line,
                    env.home.request_log[0][i].cycle
                    ));
      if (!locate(0, new_line, way) || way != 0)
        env.error("test", $sformatf("offset %0d: line %h not in way 0", offset, new_line));
      expect_clean(0, set, 0, new_line, $sformatf("at offset %0d", offset));
      steps = script(0);
      for (int w = 0; w < WordsPerLine; w++) steps.load(word_addr(new_line, w));
      run_script(steps);
      for (int w = 0; w < WordsPerLine; w++) expect_hit(steps.ops[w], steps.ops[w].answered_port);
      steps = script(1);
      for (int w = 0; w < WordsPerLine; w++) steps.load(word_addr(old_line, w));
      run_script(steps);
      expect_clean(0, set, 0, new_line, $sformatf("at offset %0d after the old line's refetch",
                                                  offset));
    end
    $display(
        "figure: offsets whose install dropped a queued tag scrub = %0d of %0d (no target), scrubs dropped %0d, taken %0d",
        reached, Offsets, dropped_total, taken_total);
    expect_counters(0, reports, 0, 0, 0);
    finish();
  endtask
endclass

function automatic ewh_test make_retire_case_test(string name, ewh_env env);
  case (name)
    "retire_data_draining": begin
      test_retire_draining test = new(env, 0);
      return test;
    end
    "retire_data_draining_older": begin
      test_retire_draining test = new(env, 1);
      return test;
    end
    "retire_way_twice": begin
      test_retire_twice test = new(env);
      return test;
    end
    "retire_lost_control_tag": begin
      test_retire_lost_tag test = new(env);
      return test;
    end
    "tag_scrub_queued_install": begin
      test_tag_scrub_queued_install test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

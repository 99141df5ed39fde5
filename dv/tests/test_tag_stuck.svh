// Stuck tag bits: the bound on a retry, one scrub and one retire, and random traffic with stuck
// bits in the control copy.
virtual class ewh_tag_stuck_test extends ewh_retire_test;
  localparam line_addr_t StuckBase = line_addr_t'(40'h00_0700_0000 >> 6);
  // Interface, section Scrubbing: the way is rewritten by l+8+2 x ReserveWait when the scrub
  // takes the tag from the control copy, and a way whose stuck bit is met again by the lookup
  // l' after the rewrite is invalidated by l'+7+ReserveWait. With a lookup of the copy in every
  // cycle that is l+16+3 x ReserveWait.
  localparam int RewriteCycles = 8;
  localparam int RetireCycles = 7;
  localparam int EveryCycleRetire = 16;

  ewh_tag_stuck stuck;

  function new(ewh_env env);
    super.new(env);
  endfunction

  function int reserve_wait();
    return int'(DefaultCfg.ReserveWait);
  endfunction

  function int rewrite_bound();
    return RewriteCycles + 2 * reserve_wait();
  endfunction

  function int retire_bound();
    return RetireCycles + reserve_wait();
  endfunction

  function int every_cycle_bound();
    return EveryCycleRetire + 3 * reserve_wait();
  endfunction

  task start_stuck(output bit ok);
    ok = have_way_backdoor();
    if (!ok) return;
    stuck = new(env);
    env.tag_flips = stuck;
    stuck.start();
  endtask

  // the bit stuck at the opposite of what the copy holds now
  function ewh_stuck_tag stick_opposite(int core, tag_copy_e copy, set_t set, way_t way,
                                        int code_bit);
    logic [TagCodeWidth-1:0] code = way_backdoor.tag_code(core, copy, set, way);
    return stuck.stick(core, copy, set, way, code_bit, !code[code_bit]);
  endfunction
endclass

// A tag bit stuck in one copy of the way of a line in M. For a load port's copy, a stream of
// loads on that port to three other lines of the set looks the copy up about every cycle. Each
// lookup before the retirement finds the error and replays; the tag scrub rewrites the way from
// the control copy, the next lookup finds the bit again, and the way is retired, written back and
// invalidated. For the control copy, another core's read of the line is snooped and answered
// SnpRetry until the retirement, and then from the write-back buffer. The cycles from the first
// lookup that met the error to the first lookup of the set that completed are printed and
// checked against the bound of the Interface, section Scrubbing.
class test_tag_stuck_bound extends ewh_tag_stuck_test;
  localparam int StreamLoads = 48;
  tag_copy_e copy;

  longint    snoop_accepted[int];
  longint    snoop_accepts       [$];
  longint    snoop_answers       [$];
  bit        snoop_retried       [$];
  bit        snoop_watch;

  function new(ewh_env env, tag_copy_e copy);
    super.new(env);
    this.copy = copy;
  endfunction

  virtual function void configure();
    super.configure();
    cfg.load_idle_percent  = 0;
    cfg.store_idle_percent = 0;
    if (copy == CopyControl) cfg.fabric_random = 0;
  endfunction

  task watch_snoops(int core, line_addr_t line);
    snoop_watch = 1;
    fork
      while (snoop_watch) begin
        virtual ewh_fabric_if fabric = env.home.vif[core];
        @(env.cycle_done);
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
      end
    join_none
  endtask

  virtual task body();
    line_addr_t line = StuckBase + line_addr_t'(int'(copy));
    set_t set = set_of(line);
    int code_bit = 6 + 5 * int'(copy);
    way_t way;
    longint since, invalid_at = -1;
    line_addr_t others[3];
    ewh_stuck_tag place;
    ewh_script steps;
    set_t sets[$];
    way_t ways[$];
    bit watching = 1;
    bit ok;

    start_stuck(ok);
    if (!ok) return;
    own_line(0, line);
    for (int i = 0; i < 3; i++) begin
      others[i] = line + line_addr_t'((i + 1) * Sets);
      steps = script(1);
      steps.load(word_addr(others[i], 0));
      run_script(steps);
    end
    if (!way_of(0, line, way)) begin
      env.error("test", $sformatf("core 0 holds no line %h", line));
      return;
    end
    since = env.cycle;
    env.model.mark_lost(line);
    place = stick_opposite(0, copy, set, way, code_bit);
    stuck.watch_loads(0, set);
    fork
      while (watching && !env.stopped) begin
        @(env.cycle_done);
        if (invalid_at < 0 && way_backdoor.line_state(0, set, way) == MesiI) invalid_at = env.cycle;
      end
    join_none

    if (copy == CopyControl) begin
      watch_snoops(0, line);
      steps = script(4);
      steps.load_expect(word_addr(line, 3), SizeDouble, word_value(line, 3));
      run_script(steps, 5000);
      snoop_watch = 0;
      check_snoops(invalid_at);
      expect_stuck_log(set, way, code_bit, '{line});
    end else begin
      ewh_script streams[2];
      for (int t = 0; t < 2; t++) begin
        streams[t] = script(t);
        for (int i = 0; i < StreamLoads; i++) begin
          int other = (i + t) % 3;
          int word = (3 * i + t) % WordsPerLine;
          streams[t].load_on(int'(copy), word_addr(others[other], word));
        end
        submit(streams[t]);
      end
      run_programs(5000);
      env.wait_quiet(5000);
      check_loads(int'(copy), set, invalid_at);
      expect_stuck_log(set, way, code_bit, '{others[0], others[1], others[2]});
    end
    watching = 0;

    // retired, written back once under its tag, and out of every later fill
    wait_retired(0, 1, 1000);
    sets.push_back(set);
    ways.push_back(way);
    expect_table(0, sets, ways);
    if (way_backdoor.line_state(0, set, way) != MesiI)
      env.error("test", $sformatf("way %0d of set %0d valid after its retirement", way, set));
    if (write_backs_of(0, line, since) != 1)
      env.error("test", $sformatf(
                "%0d WriteBacks of line %h after its way was retired, expected 1",
                write_backs_of(
                    0, line, since
                ),
                line
                ));
    env.wait_quiet(20000);
    expect_home_line(line, 8'h00, "after the retirement");
    expect_no_aborts(0, 0);
    expect_no_aborts(0, 1);
    expect_status_bit(0, Fatal, 0, "FATAL", "after a stuck tag bit");
    expect_status_bit(0, RetireFull, 0, "RETIRE_FULL", "after one retirement");
    stuck.stuck_summary();
    steps = script(0);
    for (int w = 0; w < WordsPerLine; w++) steps.load(word_addr(line, w));
    run_script(steps);
    if (way_of(0, line, way) && way == ways[0])
      env.error("test", $sformatf("line %h refetched into its retired way", line));
    finish();
  endtask

  // Each acceptance on the port to the set was one lookup a cycle later. The bound of the
  // Interface, section Scrubbing: the way is rewritten by l+8+2 x ReserveWait, l' is the first
  // lookup after that, and every load accepted from l'+7+ReserveWait on completes. A lookup in
  // the cycle of the scrub's write may take the rewritten codeword and complete before the
  // retirement, so the lookup after the last replay is the one from which every lookup
  // completes, and both are given.
  task check_loads(int port, set_t set, longint invalid_at);
    longint cycles[$] = stuck.load_cycles[0][port];
    longint first = -1, done = -1, settled = -1, again = -1, bound, last_replay = -1;
    int replays = 0, gaps = 0;
    load_status_e status;
    bit answered[$];
    load_status_e statuses[$];
    string what = $sformatf("load on port %0d", port);

    foreach (cycles[i]) begin
      answered.push_back(stuck.answer_of(0, port, cycles[i], status));
      statuses.push_back(status);
      if (!answered[i]) begin
        env.error("test", $sformatf("%s accepted in cycle %0d has no answer", what, cycles[i]));
        continue;
      end
      if (status == LoadReplay) begin
        replays++;
        last_replay = cycles[i];
        if (first < 0) first = cycles[i];
      end else if (done < 0 && first >= 0) done = cycles[i];
    end
    if (first < 0) begin
      env.error("test", $sformatf("no %s to the set met the stuck bit", what));
      return;
    end
    foreach (cycles[i]) begin
      if (cycles[i] > first && cycles[i] <= last_replay && cycles[i] != cycles[i-1] + 1) gaps++;
      if (settled < 0 && cycles[i] > last_replay && answered[i]) settled = cycles[i];
      if (again < 0 && cycles[i] + 1 >= first + 1 + rewrite_bound() + 1) again = cycles[i] + 1;
    end
    if (settled < 0) begin
      env.error("test", $sformatf(
                "no %s to the set completed after the last replay in cycle %0d; %0d replays from cycle %0d",
                what,
                last_replay,
                replays,
                first
                ));
      return;
    end
    bound = again < 0 ? first + 1 : again + retire_bound();
    $display(
        "figure: %s, first lookup meeting the stuck bit to the first lookup that completed = %0d cycles, to the first lookup from which every lookup completed = %0d cycles (bound %0d with a lookup every cycle, %0d cycles without a lookup between), %0d replays, way invalid in cycle %0d",
        what, done - first, settled - first, every_cycle_bound() + 1, gaps, replays, invalid_at);
    if (again >= 0 && last_replay >= bound)
      env.error("test", $sformatf(
                "%s accepted in cycle %0d replayed; first lookup with the stuck bit in cycle %0d, the first after the rewrite bound in cycle %0d, so every load accepted from cycle %0d on completes",
                what,
                last_replay,
                first + 1,
                again,
                bound
                ));
    if (gaps == 0 && last_replay >= first + 1 + every_cycle_bound())
      env.error("test", $sformatf(
                "%s: with a lookup every cycle from cycle %0d, a load accepted in cycle %0d replayed, at or after the bound l+%0d",
                what,
                first + 1,
                last_replay,
                every_cycle_bound()
                ));
    if (invalid_at < 0 || invalid_at > bound + 1)
      env.error("test", $sformatf(
                "way invalid from cycle %0d, expected by cycle %0d", invalid_at, bound + 1));
    expect_counters(0, replays, 0, 0, 0);
    env.apb[0].read_expect(ewh_apb_driver::ErrStatusOffset, replays > 1 ? 32'h9 : 32'h1);
  endtask

  // the first report, with the line of the lookup that made it
  task expect_stuck_log(set_t set, way_t way, int code_bit, line_addr_t lines[$]);
    logic [31:0] seen, low, high;
    logic [31:0] expected = log_value(1, copy, 0, 1, set, way, 0, flip_syndrome(code_bit, 1));
    bit known = 0;
    env.apb[0].read_value(ewh_apb_driver::ErrLogOffset, seen);
    if (seen !== expected)
      env.error("core 0 log", $sformatf("ERR_LOG %h, expected %h", seen, expected));
    env.apb[0].read_value(ewh_apb_driver::ErrLogLineOffset, low);
    env.apb[0].read_value(ewh_apb_driver::ErrLogLineHighOffset, high);
    foreach (lines[i])
      if (low == lines[i][31:0] && high == 32'(lines[i][LineAddrWidth-1:32])) known = 1;
    if (!known)
      env.error("core 0 log", $sformatf(
                "ERR_LOG_LINE %h_%h is no line of the lookups that met the stuck bit", high, low));
  endtask

  // A snoop's lookup falls between its acceptance and its answer, so the first SnpRetry stands
  // in for l, and the answer of the first snoop accepted after the rewrite bound for l'.
  task check_snoops(longint invalid_at);
    longint first_retry = -1, first_accept = -1, done = -1, again = -1, bound, late = -1;
    int retries = 0;
    logic [31:0] corrected;
    foreach (snoop_accepts[i]) begin
      if (first_accept < 0) first_accept = snoop_accepts[i];
      if (snoop_retried[i]) begin
        retries++;
        if (first_retry < 0) first_retry = snoop_answers[i];
      end else if (done < 0) done = snoop_accepts[i];
    end
    if (first_retry < 0) begin
      env.error("test", "no SnpRetry for a snoop of a set with a stuck control-copy tag bit");
      return;
    end
    foreach (snoop_accepts[i])
      if (again < 0 && snoop_accepts[i] >= first_retry + rewrite_bound() + 1)
        again = snoop_answers[i];
    bound = again < 0 ? first_retry : again + retire_bound() + 1;
    foreach (snoop_accepts[i])
      if (snoop_retried[i] && snoop_accepts[i] >= bound) late = snoop_accepts[i];
    $display(
        "figure: snoop, first snoop accepted to the first snoop completed = %0d cycles, first SnpRetry in cycle %0d, %0d retries, way invalid in cycle %0d (no target)",
        done < 0 ? -1 : done - first_accept, first_retry, retries, invalid_at);
    if (done < 0) env.error("test", "no snoop of the line completed");
    if (again >= 0 && late >= 0)
      env.error("test", $sformatf(
                "snoop accepted in cycle %0d answered SnpRetry; the first SnpRetry came in cycle %0d and the first snoop after the rewrite bound was answered in cycle %0d, so every snoop accepted from cycle %0d on completes",
                late,
                first_retry,
                again,
                bound
                ));
    if (again >= 0 && (invalid_at < 0 || invalid_at > again + retire_bound() + 1))
      env.error("test", $sformatf(
                "way invalid from cycle %0d, expected by cycle %0d",
                invalid_at,
                again + retire_bound() + 1
                ));
    // each retried snoop met the bit once; the retire operation's read of the control copy may
    // report once more
    env.apb[0].read_value(ewh_apb_driver::ErrTagCorrectedOffset, corrected);
    if (int'(corrected) < retries || int'(corrected) > retries + 1)
      env.error("test", $sformatf(
                "ERR_TAG_CORRECTED %0d after %0d retried snoops, expected %0d or %0d",
                corrected,
                retries,
                retries,
                retries + 1
                ));
    env.apb[0].read_expect(ewh_apb_driver::ErrTagUncorrectedOffset, 32'h0);
    env.apb[0].read_expect(ewh_apb_driver::ErrStatusOffset, corrected > 1 ? 32'h9 : 32'h1);
  endtask
endclass

// retire_random with the tag bits stuck in the control copy as well, so that snoops of the hot
// lines meet them and are answered SnpRetry, which the refusal monitor excuses only while the
// control copy of a valid way of the snoop's set holds the error (ewh_tag_stuck)
class test_retire_random_control extends test_retire_random;
  ewh_tag_stuck stuck;

  function new(ewh_env env);
    super.new(env, 6);
  endfunction

  virtual task body();
    ewh_traffic traffic = new();
    ewh_retired_watch watch = new(env);
    int counts[Cores];
    int total = 0;
    bit stuck_sets[set_t];

    if (!have_way_backdoor()) return;
    stuck = new(env);
    env.tag_flips = stuck;
    stuck.start();
    for (int i = 0; i < DataPlaces; i++)
      for (int way = 0; way < 2; way++) begin
        int   core = i % Cores;
        set_t set = set_of(cfg.hot_lines[i]);
        way_backdoor.stick_data(core, set, way_t'(way), (3 * i + way) % WordsPerLine, 11 + 9 * i,
                                1'((i + way) % 2));
        add_place(core, set, way_t'(way));
        stuck_sets[set] = 1;
      end
    // a tag bit of the hot line stuck at its opposite in way 0: five in the control copy, one in
    // load port 1's copy
    for (int i = 0; i < tag_places; i++) begin
      int core = (i + 1) % Cores;
      line_addr_t hot = cfg.hot_lines[DataPlaces+i];
      tag_t tag = tag_of(hot);
      void'(stuck.stick(core, i == 2 ? CopyLoad1 : CopyControl, set_of(hot), 0, 4 + i, !tag[4+i]));
      add_place(core, set_of(hot), 0);
      stuck_sets[set_of(hot)] = 1;
    end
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
    stuck.stuck_summary();
    $display("figure: SnpRetry excused by a stuck control-copy tag bit = %0d (no target)",
             stuck.stuck_excused);
    if (total == 0) env.error("test", "no way was retired, so the run checked no retirement");
    if (stuck.stuck_excused == 0)
      env.error("test",
                "no snoop met a stuck control-copy tag bit, so the excuse was not exercised");
  endtask
endclass

function automatic ewh_test make_tag_lost_test(string name, ewh_env env);
  case (name)
    "tag_fatal_dirty_irq": begin
      test_tag_fatal test = new(env, FatalDirtyIrq);
      return test;
    end
    "tag_fatal_dirty_quiet": begin
      test_tag_fatal test = new(env, FatalDirtyQuiet);
      return test;
    end
    "tag_fatal_clean": begin
      test_tag_fatal test = new(env, FatalClean);
      return test;
    end
    "tag_lost_drain": begin
      test_tag_lost_drain test = new(env);
      return test;
    end
    "tag_stuck_bound_load_port0": begin
      test_tag_stuck_bound test = new(env, CopyLoad0);
      return test;
    end
    "tag_stuck_bound_load_port1": begin
      test_tag_stuck_bound test = new(env, CopyLoad1);
      return test;
    end
    "tag_stuck_bound_snoop": begin
      test_tag_stuck_bound test = new(env, CopyControl);
      return test;
    end
    "retire_random_control", "retire_random_control_drain": begin
      test_retire_random_control test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

// Tag errors are planted by the backdoor in one copy of a way that holds a known line and watched
// by ewh_tag_flips. Syndromes and clean codewords come from the reference columns.
virtual class ewh_tag_test extends ewh_ecc_test;
  // Interface, section Scrubbing: cycles from the first lookup that finds a tag error to the
  // rewrite of the way, for a tag taken from the control copy, load port 0's or load port 1's,
  // before the two reservation waits
  localparam logic [2:0][7:0] TagRewriteCycles = {8'd14, 8'd11, 8'd8};
  localparam line_addr_t TagLine = line_addr_t'(40'h00_0500_0000 >> 6);

  // first snoop of a line taken by a core, the first answer to it that is no retry, the first
  // SnpRetry and the acceptance of the last snoop answered SnpRetry
  longint snoop_first;
  longint snoop_answer;
  longint snoop_first_retry;
  longint snoop_last_retried;
  longint snoop_accepted[int];
  bit     snoop_watch;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.load_idle_percent  = 0;
    cfg.store_idle_percent = 0;
  endfunction

  task start_flips(output bit ok);
    ok = env.backdoor != null;
    if (!ok) begin
      env.error("test", "the testbench has no array backdoor");
      return;
    end
    if (env.tag_flips == null) env.tag_flips = new(env);
    env.tag_flips.start();
  endtask

  task watch_snoops(int core, line_addr_t line);
    snoop_first = Never;
    snoop_answer = Never;
    snoop_first_retry = Never;
    snoop_last_retried = -1;
    snoop_accepted.delete();
    snoop_watch = 1;
    fork
      while (snoop_watch) begin
        virtual ewh_fabric_if fabric = env.home.vif[core];
        @(env.cycle_done);
        if (fabric.snp_valid && fabric.snp_ready && fabric.snp.line == line) begin
          snoop_accepted[int'(fabric.snp.id)] = env.cycle;
          if (snoop_first == Never) snoop_first = env.cycle;
        end
        if (fabric.rsp_out_valid && fabric.rsp_out_ready &&
            snoop_accepted.exists(int'(fabric.rsp_out.id))) begin
          if (fabric.rsp_out.op == RspSnpRetry) begin
            if (snoop_first_retry == Never) snoop_first_retry = env.cycle;
            snoop_last_retried = snoop_accepted[int'(fabric.rsp_out.id)];
          end else if (fabric.rsp_out.op != RspCompAck && snoop_answer == Never)
            snoop_answer = env.cycle;
        end
      end
    join_none
  endtask

  function bit locate(int core, line_addr_t line, output way_t way);
    if (env.backdoor.find_way(core, line, way)) return 1;
    env.error("test", $sformatf("backdoor finds no way of line %h in core %0d", line, core));
    return 0;
  endfunction

  // flips bits of one copy of the way that holds the line
  function ewh_tag_flip flip_tag(int core, tag_copy_e copy, line_addr_t line, int bits[$]);
    way_t way;
    if (!locate(core, line, way)) return null;
    return env.tag_flips.make(core, copy, set_of(line), way, line, bits);
  endfunction

  function void expect_clean(int core, set_t set, way_t way, line_addr_t line, string when);
    logic [TagCodeWidth-1:0] expected = clean_tag_code(tag_of(line));
    for (int copy = 0; copy < 3; copy++) begin
      logic [TagCodeWidth-1:0] seen = env.backdoor.tag_code(core, tag_copy_e'(copy), set, way);
      if (seen !== expected)
        env.error("test", $sformatf(
                  "core %0d set %0d way %0d copy %0d holds %h %s, expected %h of line %h",
                  core,
                  set,
                  way,
                  copy,
                  seen,
                  when,
                  expected,
                  line
                  ));
    end
  endfunction

  function logic [31:0] tag_log(tag_copy_e copy, bit uncorrectable, set_t set, way_t way,
                                int bits[$]);
    return log_value(1, copy, uncorrectable, 1, set, way, 0, tag_flip_syndrome(bits));
  endfunction

  // every field, the line-known bit and the line of the lookup included
  task expect_tag_log(int core, logic [31:0] expected, line_addr_t line);
    logic [31:0] seen;
    env.apb[core].read_value(ewh_apb_driver::ErrLogOffset, seen);
    if (seen !== expected)
      env.error($sformatf("core %0d log", core), $sformatf(
                "ERR_LOG %h, expected %h", seen, expected));
    env.apb[core].read_expect(ewh_apb_driver::ErrLogLineOffset, line[31:0]);
    env.apb[core].read_expect(ewh_apb_driver::ErrLogLineHighOffset,
                              32'(line[LineAddrWidth-1:32]));
  endtask

  task read_register(int core, logic [11:0] offset, output logic [31:0] value);
    env.apb[core].read_value(offset, value);
  endtask

  task expect_range(int core, logic [11:0] offset, string name, longint low, longint high,
                    string why, output logic [31:0] value);
    env.apb[core].read_value(offset, value);
    if (longint'(value) < low || longint'(value) > high)
      env.error("test", $sformatf(
                "core %0d %s %0d %s, expected %0d to %0d", core, name, value, why, low, high));
  endtask

  // CORRECTED or UNCORRECTED, and LOG_OVERFLOW once a second report has met the log full
  task expect_status(int core, longint reports, bit uncorrectable);
    logic [31:0] expected = uncorrectable ? 32'h2 : 32'h1;
    if (reports > 1) expected |= 32'h8;
    env.apb[core].read_expect(ewh_apb_driver::ErrStatusOffset, expected);
  endtask

  task clear_errors(int core);
    apb_write(core, ewh_apb_driver::ErrLogOffset, LogValid);
    apb_write(core, ewh_apb_driver::ErrStatusOffset, 32'h1F);
  endtask

  function void expect_repaired(ewh_tag_flip flip, string when);
    if (flip == null) return;
    if (flip.ended == Never || !flip.repaired)
      env.error("test", $sformatf(
                "tag flip of core %0d copy %0d set %0d way %0d %s: %s",
                flip.core,
                flip.copy,
                flip.set,
                flip.way,
                when,
                flip.ended == Never ? "still stands" : flip.invalidated ? "the way was invalidated" :
                    $sformatf("rewritten in cycle %0d as %h", flip.ended, flip.final_code)
                ));
    expect_clean(flip.core, flip.set, flip.way, flip.line, when);
  endfunction

  function int rewrite_bound(tag_copy_e source);
    return int'(TagRewriteCycles[source]) + 2 * int'(DefaultCfg.ReserveWait);
  endfunction

  // The way is rewritten by the stated cycle after the first lookup that found the error, at
  // latest. A snoop's lookup comes before its SnpRetry, so the first SnpRetry stands in for it.
  function void check_rewrite(ewh_tag_flip flip, longint lookup, tag_copy_e source, string what);
    longint bound = lookup + rewrite_bound(source);
    if (flip == null) return;
    measured($sformatf("%s, way rewritten after the first lookup", what),
             real'(flip.ended - lookup), " cycles");
    if (flip.ended == Never || flip.ended > bound)
      env.error("test", $sformatf(
                "%s: way rewritten in cycle %0d, the first lookup in cycle %0d bounds it by cycle %0d",
                what,
                flip.ended,
                lookup,
                bound
                ));
  endfunction

  // A load accepted in the cycle before the rewrite or later completes.
  function void check_load_retries(ewh_tag_flip flip, int port, string what);
    longint replayed = env.tag_flips.last_replay[flip.core][port];
    if (flip.ended != Never && replayed > flip.ended - 2)
      env.error("test", $sformatf(
                "%s: a load accepted in cycle %0d was replayed, but the way was rewritten in cycle %0d",
                what,
                replayed,
                flip.ended
                ));
  endfunction

  // A snoop whose lookup comes in the cycle of the rewrite or later completes, and its lookup
  // comes after its acceptance.
  function void check_snoop_retries(ewh_tag_flip flip, string what);
    if (flip.ended != Never && snoop_last_retried >= flip.ended)
      env.error("test", $sformatf(
                "%s: a snoop accepted in cycle %0d was answered SnpRetry, but the way was rewritten in cycle %0d",
                what,
                snoop_last_retried,
                flip.ended
                ));
  endfunction

  function longint answered_at(ewh_op op);
    return op.accepted_at + op.latency;
  endfunction

  function void expect_no_error_aborts(int core);
    for (int thread = 0; thread < 2; thread++)
    if (env.cores[core].thread_aborts[thread][CauseError] != 0)
      env.error("test", $sformatf(
                "core %0d thread %0d took %0d error aborts",
                core,
                thread,
                env.cores[core].thread_aborts[thread][CauseError]
                ));
  endfunction

  task expect_no_other_counts(int core);
    env.apb[core].read_expect(ewh_apb_driver::ErrTagUncorrectedOffset, 32'h0);
    env.apb[core].read_expect(ewh_apb_driver::ErrDataCorrectedOffset, 32'h0);
    env.apb[core].read_expect(ewh_apb_driver::ErrDataUncorrectedOffset, 32'h0);
  endtask

  task others_clean();
    for (int c = 1; c < Cores; c++) begin
      expect_counters(c, 0, 0, 0, 0);
      env.apb[c].read_expect(ewh_apb_driver::ErrStatusOffset, 32'h0);
    end
  endtask
endclass

// A single flip in a load port's own copy of a line's way: the load replays in t+4 until the way
// is scrubbed, then hits on its port with the line's data. Each attempt before the scrub is one
// report of that copy, and the attempt after it finds none.
class test_tag_load extends ewh_tag_test;
  int port;
  int code_bit;

  function new(ewh_env env, int port, int code_bit);
    super.new(env);
    this.port = port;
    this.code_bit = code_bit;
  endfunction

  virtual task body();
    line_addr_t line = TagLine + line_addr_t'(8 + port);
    tag_copy_e copy = tag_copy_e'(port);
    int bits[$];
    bit ok;
    ewh_tag_flip flip;
    ewh_script steps;
    ewh_op load;

    start_flips(ok);
    if (!ok) return;
    bits.push_back(code_bit);
    own_line(0, line);
    flip = flip_tag(0, copy, line, bits);
    if (flip == null) return;
    expect_counters(0, 0, 0, 0, 0);

    steps = script(0);
    steps.load_on(port, word_addr(line, 3));
    steps.ops[$].expect_data = 1;
    steps.ops[$].expected = word_value(line, 3);
    run_script(steps);
    load = steps.ops[0];
    if (load.replays < 1)
      env.error("test", $sformatf(
                "load on port %0d of a set with a tag flip in that port's copy was not replayed",
                port));
    expect_hit(load, port);
    expect_counters(0, load.replays, 0, 0, 0);
    expect_status(0, load.replays, 0);
    expect_tag_log(0, tag_log(copy, 0, flip.set, flip.way, bits), line);
    expect_repaired(flip, "after the load");
    check_rewrite(flip, load.first_accepted_at + 1, CopyControl,
                  $sformatf("load on port %0d", port));
    check_load_retries(flip, port, $sformatf("load on port %0d", port));
    measured($sformatf("load on port %0d retrying on a tag error, first acceptance to answer",
                       port), real'(answered_at(load) - load.first_accepted_at), " cycles");

    // both ports hit, and nothing is reported again
    steps = script(1);
    steps.load_on(port, word_addr(line, 4));
    steps.load_on(1 - port, word_addr(line, 5));
    run_script(steps);
    expect_hit(steps.ops[0], port);
    expect_hit(steps.ops[1], 1 - port);
    expect_counters(0, load.replays, 0, 0, 0);
    others_clean();
    finish();
  endtask
endclass

// A transactional load that replays on a tag error sets no R bit. Thread 1 stores to the line at a
// range of delays after thread 0's load is accepted. The store's drain decides in a cycle after
// its acceptance and before its buffer is seen empty. A store whose drain falls after the first
// attempt's C2 and before the completing attempt's C2 must not abort thread 0, and one accepted
// after the completing attempt's C2 must, under requester wins. Other stores are not judged.
class test_tag_read_bit extends ewh_tag_test;
  localparam int Probes = 32;
  int     port;
  longint empty_rise[$];
  bit     watching;

  function new(ewh_env env, int port);
    super.new(env);
    this.port = port;
  endfunction

  task watch_drain();
    bit empty = 1;
    while (watching) begin
      @(env.cycle_done);
      if (env.cores[0].vif.store_buffer_empty[1] === 1'b1 && !empty) empty_rise.push_back(env.cycle);
      empty = env.cores[0].vif.store_buffer_empty[1] === 1'b1;
    end
  endtask

  virtual task body();
    int in_window = 0, after_hit = 0, lower = 0, upper = 0;
    logic [31:0] reported;
    bit ok;
    tag_copy_e copy = tag_copy_e'(port);

    start_flips(ok);
    if (!ok) return;
    watching = 1;
    fork
      watch_drain();
    join_none
    for (int probe = 0; probe < Probes && !env.stopped; probe++) begin
      line_addr_t line = TagLine + line_addr_t'(16 + probe);
      int bits[$];
      ewh_tag_flip flip;
      ewh_script reader, writer;
      ewh_op load;
      int aborts_before = env.cores[0].thread_aborts[0][CauseConflict];
      bit aborted;
      int delay;
      longint first, last, stored, drained = Never;

      own_line(0, line);
      bits.push_back((3 * probe + port) % TagCodeWidth);
      flip = flip_tag(0, copy, line, bits);
      if (flip == null) break;
      reader = script(0);
      reader.tx_begin();
      reader.load_on(port, word_addr(line, 0));
      reader.signal(100 + probe);
      reader.delay(300);
      reader.tx_commit(1, 0);
      writer = script(1);
      writer.wait_for(100 + probe);
      // three passes over the short delays, where the drain can fall inside the replays
      delay = probe < 24 ? probe % 8 : 8 + 2 * (probe - 24);
      if (delay > 0) writer.delay(delay);
      writer.store(word_addr(line, 4), chunk_value(line, 2) ^ 128'(probe + 1));
      writer.fence();
      submit(reader);
      submit(writer);
      run_programs(20000);
      env.wait_quiet(20000);

      load = reader.ops[1];
      first = load.first_accepted_at;
      last = load.accepted_at;
      stored = env.cores[0].threads[1].last_store_accepted;
      foreach (empty_rise[i]) if (empty_rise[i] > stored && drained == Never) drained = empty_rise[i];
      aborted = env.cores[0].thread_aborts[0][CauseConflict] > aborts_before;
      $display("debug rises %0d last %0d", empty_rise.size(), empty_rise.size() > 0 ? empty_rise[$] : -1);
      lower++;
      upper += load.replays;
      $display(
          "probe %0d: load accepted first in cycle %0d, last in %0d after %0d replays, store accepted in %0d after a delay of %0d, drained by %0d, thread 0 %s",
          probe, first, last, load.replays, stored, delay, drained, aborted ? "aborted" : "committed");
      if (load.replays < 1)
        env.error("test", $sformatf("probe %0d: the transactional load was not replayed", probe));
      if (stored >= first + 2 && drained <= last + 1) begin
        in_window++;
        if (aborted)
          env.error("test", $sformatf(
                    "probe %0d: thread 0 aborted by a store drained by cycle %0d, before its load's completing attempt in cycle %0d, so a replayed lookup set R",
                    probe,
                    drained,
                    last
                    ));
      end else if (stored >= last + 3) begin
        after_hit++;
        if (!aborted)
          env.error("test", $sformatf(
                    "probe %0d: thread 0 not aborted by a store accepted in cycle %0d after its load hit in cycle %0d",
                    probe,
                    stored,
                    last + 2
                    ));
      end
      expect_repaired(flip, $sformatf("after probe %0d", probe));
    end
    watching = 0;
    if (in_window == 0 || after_hit == 0)
      env.error("test", $sformatf(
                "the sweep put %0d stores inside the replay window and %0d after it, at least one of each needed",
                in_window,
                after_hit
                ));
    else
      $display("figure: stores drained inside the replay window = %0d, after the hit = %0d of %0d",
               in_window, after_hit, Probes);
    // each probe's flip was met at least once, and no report came from outside its replays
    expect_range(0, ewh_apb_driver::ErrTagCorrectedOffset, "ERR_TAG_CORRECTED", lower, upper,
                 "after the probes", reported);
    expect_status(0, reported, 0);
    expect_no_other_counts(0);
    finish();
  endtask
endclass

// A single flip in the control copy of a valid way: the fill install of a miss into the set waits
// until the way is scrubbed, then takes another way. The load ports' copies are clean, so hits on
// the held line go on without a report.
class test_tag_fill extends ewh_tag_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    line_addr_t held = TagLine + 40;
    line_addr_t fresh = held + line_addr_t'(Sets);
    logic [511:0] fresh_data;
    logic [31:0] reported;
    int bits[$];
    bit ok;
    way_t way;
    ewh_tag_flip flip;
    ewh_script steps;
    ewh_op load;

    start_flips(ok);
    if (!ok) return;
    bits.push_back(11);
    own_line(0, held);
    flip = flip_tag(0, CopyControl, held, bits);
    if (flip == null) return;
    steps = script(0);
    steps.load_on(0, word_addr(held, 1));
    steps.ops[$].expect_data = 1;
    steps.ops[$].expected = word_value(held, 1);
    steps.load_on(1, word_addr(held, 2));
    steps.ops[$].expect_data = 1;
    steps.ops[$].expected = word_value(held, 2);
    run_script(steps);
    expect_hit(steps.ops[0], 0);
    expect_hit(steps.ops[1], 1);
    expect_counters(0, 0, 0, 0, 0);

    fresh_data = env.home.line_data(fresh);
    steps = script(0);
    steps.load_on(0, word_addr(fresh, 6));
    steps.ops[$].expect_data = 1;
    steps.ops[$].expected = fresh_data[64*6+:64];
    run_script(steps);
    load = steps.ops[0];
    if (!load.answered || load.latency <= HitLatency)
      env.error("test", $sformatf("load of line %h not answered as a miss", fresh));
    // the control copy's reporter gives at most one report a cycle while the fill waits
    expect_range(0, ewh_apb_driver::ErrTagCorrectedOffset, "ERR_TAG_CORRECTED", 1, load.latency,
                 "after one fill into the set", reported);
    expect_no_other_counts(0);
    expect_status(0, reported, 0);
    expect_tag_log(0, tag_log(CopyControl, 0, flip.set, flip.way, bits), fresh);
    expect_repaired(flip, "after the fill");
    if (locate(0, held, way) && way != flip.way)
      env.error("test", $sformatf("line %h moved from way %0d to %0d", held, flip.way, way));
    if (locate(0, fresh, way) && way == flip.way)
      env.error("test", $sformatf("line %h installed over the held line's way %0d", fresh, way));
    measured("fill install wait for the tag scrub, from the load's acceptance",
             real'(load.latency), " cycles");

    steps = script(1);
    steps.load_on(0, word_addr(fresh, 0));
    steps.load_on(1, word_addr(held, 0));
    run_script(steps);
    expect_hit(steps.ops[0], 0);
    expect_hit(steps.ops[1], 1);
    expect_no_other_counts(0);
    others_clean();
    finish();
  endtask
endclass

// Single flips in the control copy of other ways of a set, met by each kind of drain operation
// on a line of that set: a whole-chunk write and a read-merge-write to a line in M, an
// ownership lookup of a line in S, and the WriteClean copy of a transactional store to a line in
// M. Each is retried until the way is scrubbed and then completes.
class test_tag_drain extends ewh_tag_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    line_addr_t base = TagLine + 48;
    line_addr_t hosts[4];
    line_addr_t target = base + line_addr_t'(4 * Sets);
    line_addr_t shared_line = base + line_addr_t'(5 * Sets);
    string kinds[4] = '{"store write", "read-merge-write", "ownership lookup", "WriteClean copy"};
    bit ok;
    ewh_script steps;

    start_flips(ok);
    if (!ok) return;
    steps = script(0);
    for (int i = 0; i < 4; i++) begin
      hosts[i] = base + line_addr_t'(i * Sets);
      steps.load(line_base(hosts[i]));
    end
    run_script(steps);
    own_line(0, target);
    steps = script(2);
    steps.load(line_base(shared_line));
    run_script(steps);
    steps = script(0);
    steps.load(line_base(shared_line) + 8);
    run_script(steps);

    for (int phase = 0; phase < 4 && !env.stopped; phase++) begin
      int bits[$];
      ewh_tag_flip flip;
      logic [31:0] counted, reported;
      longint start;
      line_addr_t line = phase == 2 ? shared_line : target;

      bits.push_back(5 + 7 * phase);
      flip = flip_tag(0, CopyControl, hosts[phase], bits);
      if (flip == null) break;
      env.apb[0].read_value(ewh_apb_driver::ErrTagCorrectedOffset, counted);
      start = env.cycle;
      steps = script(0);
      case (phase)
        0: steps.store(line_base(target) + 16, ~chunk_value(target, 1));
        1: steps.store(line_base(target) + 32, ~chunk_value(target, 2), 16'h0F00);
        2: steps.store(line_base(shared_line), chunk_value(shared_line, 0));
        default: begin
          steps.tx_begin();
          steps.store(line_base(target) + 48, ~chunk_value(target, 3));
          steps.tx_commit(1, 0);
        end
      endcase
      steps.fence();
      run_script(steps);
      expect_range(0, ewh_apb_driver::ErrTagCorrectedOffset, "ERR_TAG_CORRECTED",
                   longint'(counted) + 1, longint'(counted) + (env.cycle - start),
                   $sformatf("after a %s met a flip", kinds[phase]), reported);
      expect_status(0, longint'(reported) - longint'(counted), 0);
      expect_tag_log(0, tag_log(CopyControl, 0, flip.set, flip.way, bits), line);
      expect_repaired(flip, $sformatf("after the %s", kinds[phase]));
      clear_errors(0);
    end

    // the stored values reach another core, where the scoreboard checks them
    steps = script(2);
    for (int w = 2; w < WordsPerLine; w++) steps.load(word_addr(target, w));
    steps.load(word_addr(shared_line, 0));
    steps.load(word_addr(shared_line, 1));
    run_script(steps);
    for (int cause = 0; cause < 8; cause++)
    if (env.cores[0].thread_aborts[0][cause] != 0)
      env.error("test", $sformatf(
                "thread 0 took %0d aborts of cause %0d", env.cores[0].thread_aborts[0][cause], cause
                ));
    expect_no_other_counts(0);
    others_clean();
    finish();
  endtask
endclass

// A single flip in the control copy of the way of a line in M: another core's read is snooped,
// answered SnpRetry until the way is scrubbed, and then gets the line's data. Every snoop makes
// one control lookup and only the ones before the scrub meet the flip, which are the ones
// answered SnpRetry, so the counter equals the number of retries.
class test_tag_snoop extends ewh_tag_test;
  bit older_wins;

  function new(ewh_env env, bit older_wins);
    super.new(env);
    this.older_wins = older_wins;
  endfunction

  virtual task body();
    line_addr_t line = TagLine + 56 + line_addr_t'(older_wins);
    int bits[$];
    bit ok;
    ewh_tag_flip flip;
    ewh_script steps;
    longint unsigned retries, refusals;

    start_flips(ok);
    if (!ok) return;
    if (older_wins) set_modes(1, 0, 0);
    bits.push_back(17);
    own_line(0, line);
    flip = flip_tag(0, CopyControl, line, bits);
    if (flip == null) return;
    retries = env.home.snoop_retries;
    refusals = env.home.snoop_refusals;
    watch_snoops(0, line);
    steps = script(2);
    steps.load_expect(word_addr(line, 5), SizeDouble, word_value(line, 5));
    run_script(steps);
    snoop_watch = 0;
    retries = env.home.snoop_retries - retries;
    refusals = env.home.snoop_refusals - refusals;
    if (retries < 1) env.error("test", "no SnpRetry for a snoop of a set with a control-copy flip");
    if (refusals != 0) env.error("test", $sformatf("%0d SnpRefuse answers", refusals));
    expect_counters(0, retries, 0, 0, 0);
    expect_status(0, retries, 0);
    expect_tag_log(0, tag_log(CopyControl, 0, flip.set, flip.way, bits), line);
    expect_repaired(flip, "after the snoop");
    check_rewrite(flip, snoop_first_retry, CopyControl, "snoop");
    check_snoop_retries(flip, "snoop");
    measured("snoop retrying on a tag error, first acceptance to answer",
             real'(snoop_answer - snoop_first), " cycles");
    expect_no_error_aborts(0);
    others_clean();
    finish();
  endtask
endclass

// DR-39: a double flip in the control copy of the way of a line in M. The scrub takes the way
// from load port 0's copy, holding that port's ready low for one cycle, and another core's read
// gets the line's own data. With load port 0's copy lost as well, the scrub goes on to load port
// 1's copy, whose ready is low for one cycle too. Nothing aborts and the line is not lost.
class test_tag_uncorrectable extends ewh_tag_test;
  bit port_copy_lost;
  int ready_low[LoadPorts];
  bit ready_watch;

  function new(ewh_env env, bit port_copy_lost);
    super.new(env);
    this.port_copy_lost = port_copy_lost;
  endfunction

  // core 0 has no load to present, so its ready follows only the scrub
  task watch_ready();
    while (ready_watch) begin
      @(env.cycle_done);
      for (int p = 0; p < LoadPorts; p++) if (env.cores[0].vif.load_req_ready[p] !== 1'b1) ready_low[p]++;
    end
  endtask

  virtual task body();
    // set bits [1:0] nonzero, so that no macro of the line is the one of the idle load address
    line_addr_t line = TagLine + (port_copy_lost ? 101 : 97);
    int control_bits[$];
    int port_bits[$];
    bit ok;
    way_t way;
    ewh_tag_flip flip, port_flip;
    ewh_script steps;
    longint unsigned retries;
    logic [31:0] uncorrected;

    start_flips(ok);
    if (!ok) return;
    control_bits.push_back(3);
    control_bits.push_back(TagWidth + 1);
    port_bits.push_back(6);
    port_bits.push_back(15);
    own_line(0, line);
    if (!locate(0, line, way)) return;
    flip = env.tag_flips.make(0, CopyControl, set_of(line), way, line, control_bits);
    if (port_copy_lost)
      port_flip = env.tag_flips.make(0, CopyLoad0, set_of(line), way, line, port_bits);
    env.wait_cycles(4);
    ready_watch = 1;
    fork
      watch_ready();
    join_none
    retries = env.home.snoop_retries;
    watch_snoops(0, line);
    steps = script(2);
    steps.load_expect(word_addr(line, 6), SizeDouble, word_value(line, 6));
    run_script(steps);
    env.wait_cycles(4);
    ready_watch = 0;
    snoop_watch = 0;
    retries = env.home.snoop_retries - retries;
    if (retries < 1) env.error("test", "no SnpRetry for a snoop of a set with a lost control copy");

    // each retried snoop is one uncorrectable report; the scrub may report the lost port copy
    env.apb[0].read_value(ewh_apb_driver::ErrTagUncorrectedOffset, uncorrected);
    if (uncorrected < retries || uncorrected > retries + (port_copy_lost ? 1 : 0))
      env.error("test", $sformatf(
                "ERR_TAG_UNCORRECTED %0d after %0d retried snoops", uncorrected, retries));
    env.apb[0].read_expect(ewh_apb_driver::ErrTagCorrectedOffset, 32'h0);
    env.apb[0].read_expect(ewh_apb_driver::ErrDataCorrectedOffset, 32'h0);
    env.apb[0].read_expect(ewh_apb_driver::ErrDataUncorrectedOffset, 32'h0);
    expect_status(0, uncorrected, 1);
    expect_tag_log(0, tag_log(CopyControl, 1, set_of(line), way, control_bits), line);
    expect_repaired(flip, "after the scrub");
    if (port_copy_lost) expect_repaired(port_flip, "after the scrub");
    check_rewrite(flip, snoop_first_retry, port_copy_lost ? CopyLoad1 : CopyLoad0,
                  "snoop of a line with a lost control copy");
    check_snoop_retries(flip, "snoop of a line with a lost control copy");
    expect_no_error_aborts(0);
    if (ready_low[0] != 1 || ready_low[1] != (port_copy_lost ? 1 : 0))
      env.error("test", $sformatf(
                "load ready low for %0d cycles on port 0 and %0d on port 1, expected 1 and %0d",
                ready_low[0],
                ready_low[1],
                port_copy_lost ? 1 : 0
                ));
    others_clean();
    finish();
  endtask
endclass

// DR-38: a tag scrub of way 0 and a fill install into way 0 of the same set. Thread 0's fills use
// way 0 only. A flip in load port 0's copy of the old line's way is met by thread 1's load on port
// 0, which queues the scrub, while the held fill of a new line to the set is released at a range
// of offsets. Whatever the order, the new line stands in way 0 under its own tag in all three
// copies and hits with its data, and the old line is fetched again.
class test_tag_scrub_install extends ewh_tag_test;
  localparam int Offsets = 20;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    cfg.fabric_random = 0;
  endfunction

  virtual task body();
    int by_scrub = 0, by_install = 0, reports = 0;
    bit ok;
    ewh_script steps, reader;
    way_t way;

    start_flips(ok);
    if (!ok) return;
    set_modes(0, 1, 0);
    set_way_masks(0, 8'h01, 8'hFE);
    for (int offset = 0; offset < Offsets && !env.stopped; offset++) begin
      line_addr_t old_line = TagLine + 64 + line_addr_t'(offset);
      line_addr_t new_line = old_line + line_addr_t'(Sets);
      longint installed = -1, report;
      int bits[$];
      ewh_tag_flip flip;
      ewh_op read;
      string ending;

      steps = script(0);
      steps.load(word_addr(old_line, 0));
      run_script(steps);
      if (!locate(0, old_line, way) || way != 0) begin
        env.error("test", $sformatf("line %h not installed in way 0", old_line));
        continue;
      end
      bits.push_back(offset % TagWidth);
      flip = env.tag_flips.make(0, CopyLoad0, set_of(old_line), 0, old_line, bits);

      // thread 0 misses to the new line on port 1 with its fill held, thread 1 meets the flip
      env.home.hold_fills(new_line);
      steps = script(0);
      steps.load_on(1, word_addr(new_line, 1));
      submit(steps);
      for (int cycles = 0; cycles < 2000 && env.home.parked_count(new_line) < 2; cycles++)
        env.wait_cycles(1);
      if (env.home.parked_count(new_line) < 2)
        env.error("test", $sformatf("offset %0d: fill of line %h never parked", offset, new_line));
      reader = script(1);
      reader.load_on(0, word_addr(old_line, 2));
      submit(reader);
      env.wait_cycles(offset);
      env.home.release_fills(new_line, env.cycle);
      for (int cycles = 0; cycles < 200 && installed < 0; cycles++) begin
        env.wait_cycles(1);
        if (probe_fill_install[0] && probe_fill_line[0] == new_line) installed = env.cycle;
      end
      run_programs(20000);
      env.wait_quiet(20000);
      env.wait_cycles(50);
      read = reader.ops[0];
      report = read.first_accepted_at + 3;
      reports += read.replays;
      if (read.replays < 1)
        env.error("test", $sformatf("offset %0d: the load on port 0 was not replayed", offset));
      if (flip.repaired) begin
        by_scrub++;
        ending = "scrubbed";
      end else if (flip.ended != Never && flip.final_code == clean_tag_code(tag_of(new_line))) begin
        by_install++;
        ending = "overwritten by the install";
      end else begin
        ending = "neither scrubbed nor installed over";
        env.error("test", $sformatf(
                  "offset %0d: port 0's copy of way 0 ended as %h in cycle %0d",
                  offset,
                  flip.final_code,
                  flip.ended
                  ));
      end
      $display(
          "offset %0d: report in cycle %0d, flip %s in cycle %0d, install in cycle %0d, old line answered after %0d cycles",
          offset, report, ending, flip.ended, installed, read.latency);
      if (installed >= 0 && installed + 2 < read.accepted_at && read.latency == HitLatency)
        env.error("test", $sformatf(
                  "offset %0d: load of the old line accepted in cycle %0d hit after the install in cycle %0d",
                  offset,
                  read.accepted_at,
                  installed
                  ));

      // the new line holds way 0 in all three copies, the old one is fetched again
      if (!locate(0, new_line, way) || way != 0)
        env.error("test", $sformatf("offset %0d: line %h not in way 0", offset, new_line));
      expect_clean(0, set_of(new_line), 0, new_line, $sformatf("at offset %0d", offset));
      steps = script(0);
      for (int w = 0; w < WordsPerLine; w++) steps.load(word_addr(new_line, w));
      run_script(steps);
      for (int w = 0; w < WordsPerLine; w++) expect_hit(steps.ops[w], steps.ops[w].answered_port);
      steps = script(1);
      for (int w = 0; w < WordsPerLine; w++) steps.load(word_addr(old_line, w));
      run_script(steps);
    end
    // the sweep must have put installs on both sides of the scrub's write
    if (by_scrub == 0 || by_install == 0)
      env.error("test", $sformatf(
                "%0d flips scrubbed before the install and %0d overwritten by it, one of each needed",
                by_scrub,
                by_install
                ));
    else
      $display("figure: flips scrubbed first = %0d, overwritten by the install = %0d of %0d",
               by_scrub, by_install, Offsets);
    expect_counters(0, reports, 0, 0, 0);
    finish();
  endtask
endclass

// ERR_INJECT with TAG set flips its bits in the next tag write, in all three copies. One bit is
// then met by a load and scrubbed. Two bits leave all three copies lost, which is a case of its
// own, so the test flips them back by the backdoor after reading them.
class test_tag_inject extends ewh_tag_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  // the valid way of the set whose control copy holds the codeword, or -1
  function int way_holding(int core, set_t set, logic [TagCodeWidth-1:0] code);
    for (int way = 0; way < Ways; way++)
    if (env.backdoor.way_state(core, set, way_t'(way)) != MesiI &&
        env.backdoor.tag_code(core, CopyControl, set, way_t'(way)) == code)
      return way;
    return -1;
  endfunction

  task install_injected(line_addr_t line, bit two, int first, int second, output int way);
    logic [TagCodeWidth-1:0] expected = clean_tag_code(tag_of(line));
    ewh_script steps;
    arm(0, 1, two, first, second);
    env.apb[0].read_expect(ewh_apb_driver::ErrInjectOffset, inject_value(1, two, first, second));
    steps = script(0);
    steps.load_on(1, word_addr(line, 0));
    run_script(steps);
    wait_applied(0, $sformatf("the install of line %h", line));
    env.apb[0].read_expect(ewh_apb_driver::ErrInjectOffset,
                           inject_value(1, two, first, second) & ~32'h1);
    expected[first] = ~expected[first];
    if (two) expected[second] = ~expected[second];
    way = way_holding(0, set_of(line), expected);
    if (way < 0) begin
      env.error("test", $sformatf(
                "no way of set %0d holds %h, line %h with the injected bits", set_of(line), expected,
                line));
      return;
    end
    for (int copy = 0; copy < 3; copy++) begin
      logic [TagCodeWidth-1:0] seen = env.backdoor.tag_code(0, tag_copy_e'(copy), set_of(line),
                                                            way_t'(way));
      if (seen !== expected)
        env.error("test", $sformatf(
                  "copy %0d of set %0d way %0d holds %h after the injection, expected %h",
                  copy,
                  set_of(line),
                  way,
                  seen,
                  expected
                  ));
    end
  endtask

  virtual task body();
    line_addr_t single = TagLine + 112;
    line_addr_t double = TagLine + 113;
    int bits[$];
    int way;
    bit ok;
    ewh_tag_flip flip;
    ewh_script steps;
    ewh_op load;

    start_flips(ok);
    if (!ok) return;
    apb_write(0, ewh_apb_driver::ErrIrqEnableOffset, 32'h0);

    // one tag bit, met by a load on port 0
    install_injected(single, 0, 4, 0, way);
    if (way < 0) return;
    // the install's own lookup came before its write, so nothing has met the flip yet
    expect_counters(0, 0, 0, 0, 0);
    bits.push_back(4);
    flip = env.tag_flips.record(0, CopyLoad0, set_of(single), way_t'(way), single, bits);
    steps = script(0);
    steps.load_on(0, word_addr(single, 1));
    run_script(steps);
    load = steps.ops[0];
    if (load.replays < 1) env.error("test", "load of a set with an injected tag flip not replayed");
    expect_hit(load, 0);
    expect_counters(0, load.replays, 0, 0, 0);
    expect_status(0, load.replays, 0);
    expect_tag_log(0, tag_log(CopyLoad0, 0, set_of(single), way_t'(way), bits), single);
    expect_repaired(flip, "after the load");
    clear_errors(0);

    // a tag bit and a check bit
    install_injected(double, 1, 2, TagWidth + 6, way);
    if (way < 0) return;
    expect_counters(0, load.replays, 0, 0, 0);
    for (int copy = 0; copy < 3; copy++) begin
      void'(env.backdoor.flip_tag(0, tag_copy_e'(copy), set_of(double), way_t'(way), 2));
      void'(env.backdoor.flip_tag(0, tag_copy_e'(copy), set_of(double), way_t'(way), TagWidth + 6));
    end
    expect_clean(0, set_of(double), way_t'(way), double, "after the bits were flipped back");
    steps = script(0);
    steps.load_on(0, word_addr(double, 2));
    steps.load_on(1, word_addr(double, 3));
    run_script(steps);
    expect_hit(steps.ops[0], 0);
    expect_hit(steps.ops[1], 1);
    expect_counters(0, load.replays, 0, 0, 0);
    env.apb[0].read_expect(ewh_apb_driver::ErrStatusOffset, 32'h0);
    others_clean();
    finish();
  endtask
endclass

// The bound of the Interface, section Scrubbing, on a load or a snoop that retries on a tag error,
// over several flips with stores to other sets keeping the control port busy. Each way is rewritten
// by the stated cycle after the first lookup, and nothing accepted after the rewrite retries.
class test_tag_retry_bound extends ewh_tag_test;
  localparam int Trials = 8;
  bit snoop;

  function new(ewh_env env, bit snoop);
    super.new(env);
    this.snoop = snoop;
  endfunction

  virtual task body();
    longint worst = -1;
    bit ok;
    string what = snoop ? "snoop" : "load";

    start_flips(ok);
    if (!ok) return;
    for (int trial = 0; trial < Trials && !env.stopped; trial++) begin
      line_addr_t line = TagLine + 24 + line_addr_t'(trial);
      int bits[$];
      int port = trial % 2;
      ewh_tag_flip flip;
      ewh_script steps, busy;
      longint cycles;
      string name = $sformatf("%s of trial %0d", what, trial);

      own_line(0, line);
      bits.push_back((5 * trial + 2) % TagCodeWidth);
      flip = flip_tag(0, snoop ? CopyControl : tag_copy_e'(port), line, bits);
      if (flip == null) break;
      busy = script(1);
      for (int i = 0; i < 2 * trial; i++)
        busy.store(line_base(TagLine + 120 + line_addr_t'(Sets * (trial * Trials + i))),
                   chunk_value(line, i % 4));
      submit(busy);
      if (snoop) begin
        watch_snoops(0, line);
        steps = script(2);
        steps.load_expect(word_addr(line, 1), SizeDouble, word_value(line, 1));
        run_script(steps);
        snoop_watch = 0;
        cycles = snoop_answer - snoop_first;
        if (snoop_first_retry == Never)
          env.error("test", $sformatf("%s: no SnpRetry", name));
        else check_rewrite(flip, snoop_first_retry, CopyControl, name);
        check_snoop_retries(flip, name);
      end else begin
        steps = script(0);
        steps.load_on(port, word_addr(line, 1));
        steps.ops[$].expect_data = 1;
        steps.ops[$].expected = word_value(line, 1);
        run_script(steps);
        cycles = answered_at(steps.ops[0]) - steps.ops[0].first_accepted_at;
        if (steps.ops[0].replays < 1) env.error("test", $sformatf("%s: no replay", name));
        check_rewrite(flip, steps.ops[0].first_accepted_at + 1, CopyControl, name);
        check_load_retries(flip, port, name);
      end
      $display("trial %0d: %s retried on a tag error answered %0d cycles after its first acceptance",
               trial, what, cycles);
      expect_repaired(flip, $sformatf("after trial %0d", trial));
      if (cycles > worst) worst = cycles;
    end
    measured($sformatf("worst %s retrying on a tag error, first acceptance to answer", what),
             real'(worst), " cycles");
    finish();
  endtask
endclass

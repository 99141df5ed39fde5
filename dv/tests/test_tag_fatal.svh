// All three tag copies of a way lost, from the top level: FATAL, the error interrupt, the log and
// counters, and the lines beside the lost one.
virtual class ewh_tag_lost_test extends ewh_retire_test;
  localparam int LostSet = 100;
  localparam line_addr_t LostBase = line_addr_t'(40'h00_0600_0000 >> 6);
  localparam logic [31:0] Corrected = 32'h1;
  localparam logic [31:0] Uncorrected = 32'h2;
  localparam logic [31:0] LogOverflow = 32'h8;
  // two tag bits flipped in every copy, an uncorrectable syndrome
  localparam int LostBitA = 3;
  localparam int LostBitB = 20;

  bit irq_seen[longint];
  bit irq_watch;

  function new(ewh_env env);
    super.new(env);
  endfunction

  // pools of the random traffic keep to sets 0 to 49, clear of the lost set
  virtual function void configure();
    super.configure();
    cfg.make_pools(8, 16, 8);
  endfunction

  function line_addr_t lost_line(int index);
    return LostBase + line_addr_t'(LostSet + index * Sets);
  endfunction

  function int lost_bits(int index);
    return index == 0 ? LostBitA : LostBitB;
  endfunction

  task watch_irq();
    irq_watch = 1;
    fork
      while (irq_watch) begin
        @(env.cycle_done);
        irq_seen[env.cycle] = err_irq[0];
      end
    join_none
  endtask

  // first cycle from first to last with the interrupt at the level, or -1
  function longint irq_first(bit level, longint first, longint last);
    for (longint cycle = first; cycle <= last; cycle++)
    if (irq_seen.exists(cycle) && irq_seen[cycle] == level) return cycle;
    return -1;
  endfunction

  // The model takes the home node's copy as the line's value from here on, as after a reset,
  // because the dirty data of the lost way is gone. Loads of the line read before this point
  // are dropped from the recheck, and every later load and the final memory are compared with
  // the home node's copy.
  function void forget_line(line_addr_t line);
    logic [511:0] data = env.home.line_data(line);
    env.model.image[line] = data;
    env.model.poison_image[line] = env.home.line_poison(line);
    for (int chunk = 0; chunk < ChunksPerLine; chunk++)
    env.model.history.delete(line_base(line) + paddr_t'(16 * chunk));
    for (int i = env.model.loads.size() - 1; i >= 0; i--)
    if (line_of(env.model.loads[i].addr) == line) env.model.loads.delete(i);
    foreach (env.model.committed[i])
    for (int j = env.model.committed[i].reads.size() - 1; j >= 0; j--)
    if (line_of(env.model.committed[i].reads[j].addr) == line)
      env.model.committed[i].reads.delete(j);
  endfunction

  // every copy of the way loses its tag
  function void lose_tag(int core, set_t set, way_t way);
    for (int copy = 0; copy < 3; copy++) begin
      void'(env.backdoor.flip_tag(core, tag_copy_e'(copy), set, way, LostBitA));
      void'(env.backdoor.flip_tag(core, tag_copy_e'(copy), set, way, LostBitB));
    end
  endfunction

  function logic [MaxCheckWidth-1:0] lost_syndrome();
    int bits[$] = '{LostBitA, LostBitB};
    return tag_flip_syndrome(bits);
  endfunction

  // ERR_TAG_UNCORRECTED in bounds, and ERR_STATUS from it: UNCORRECTED, LOG_OVERFLOW once a
  // second report met the log full, and FATAL as given
  task expect_lost_registers(int core, int lower, int upper, bit fatal, string when,
                             output logic [31:0] uncorrected);
    logic [31:0] expected;
    env.apb[core].read_value(ewh_apb_driver::ErrTagUncorrectedOffset, uncorrected);
    if (int'(uncorrected) < lower || int'(uncorrected) > upper)
      env.error("test", $sformatf(
                "core %0d ERR_TAG_UNCORRECTED %0d %s, expected %0d to %0d",
                core,
                uncorrected,
                when,
                lower,
                upper
                ));
    env.apb[core].read_expect(ewh_apb_driver::ErrTagCorrectedOffset, 32'h0);
    env.apb[core].read_expect(ewh_apb_driver::ErrDataCorrectedOffset, 32'h0);
    env.apb[core].read_expect(ewh_apb_driver::ErrDataUncorrectedOffset, 32'h0);
    expected = Uncorrected | (fatal ? Fatal : 32'h0) | (uncorrected > 1 ? LogOverflow : 32'h0);
    env.apb[core].read_expect(ewh_apb_driver::ErrStatusOffset, expected);
  endtask

  task expect_lost_log(int core, tag_copy_e copy, set_t set, way_t way, line_addr_t line);
    logic [31:0] seen;
    logic [31:0] expected = log_value(1, copy, 1, 1, set, way, 0, lost_syndrome());
    env.apb[core].read_value(ewh_apb_driver::ErrLogOffset, seen);
    if (seen !== expected)
      env.error($sformatf("core %0d log", core), $sformatf(
                "ERR_LOG %h, expected %h (tag, copy %0d, uncorrectable, line known, set %0d, way %0d)",
                seen,
                expected,
                copy,
                set,
                way
                ));
    env.apb[core].read_expect(ewh_apb_driver::ErrLogLineOffset, line[31:0]);
    env.apb[core].read_expect(ewh_apb_driver::ErrLogLineHighOffset, 32'(line[LineAddrWidth-1:32]));
  endtask

  // every other core saw nothing
  task others_quiet();
    for (int c = 1; c < Cores; c++) begin
      expect_counters(c, 0, 0, 0, 0);
      env.apb[c].read_expect(ewh_apb_driver::ErrStatusOffset, 32'h0);
    end
  endtask

  task background(int programs, bit [Agents-1:0] agents, int tx_percent);
    ewh_traffic traffic = new();
    traffic.tx_percent = tx_percent;
    traffic.hot_percent = 40;
    traffic.shared_percent = 30;
    traffic.store_percent = 40;
    traffic.blocks_min = 6;
    traffic.blocks_max = 10;
    random_traffic(traffic, programs, agents);
  endtask

  // snoop every held line home, so that the home node holds the final value of every line
  task flush_home();
    env.wait_quiet(50000);
    env.home.start_flush(env.cycle);
    env.wait_quiet(50000);
  endtask
endclass

typedef enum int {
  FatalDirtyIrq,
  FatalDirtyQuiet,
  FatalClean
} fatal_kind_e;

// A way in M, in no write set, whose three tag copies are all uncorrectable. A load of its set
// on port 0 finds the error and replays until the tag scrub has handed the way to the retire
// operation, which invalidates it and sets FATAL. The home node never gets the line back, so the
// next load of it misses and reads the home node's older copy, which the model takes as the
// line's value from the loss on (forget_line). Three other lines of the set stay in their ways
// with their data, and random traffic on the other threads runs in other sets through the loss,
// under the scoreboard. The interrupt is enabled for FATAL alone, before the loss, after it, or
// for a clean way whose loss sets no FATAL.
class test_tag_fatal extends ewh_tag_lost_test;
  fatal_kind_e kind;

  function new(ewh_env env, fatal_kind_e kind);
    super.new(env);
    this.kind = kind;
  endfunction

  virtual task body();
    line_addr_t line = lost_line(0) + line_addr_t'(int'(kind) * 4 * Sets);
    set_t set = set_of(line);
    bit dirty = kind != FatalClean;
    logic [511:0] home_before;
    logic [31:0] uncorrected;
    longint since, first_lookup, rise, fall;
    way_t way, now_way;
    line_addr_t neighbours[3];
    way_t neighbour_ways[3];
    ewh_script steps;
    ewh_op load;

    if (!have_way_backdoor()) return;
    apb_write(0, ewh_apb_driver::ErrIrqEnableOffset, kind == FatalDirtyQuiet ? 32'h0 : Fatal);
    watch_irq();

    // the lost line and three beside it in the set, all in M but the clean case's line
    for (int i = 0; i < 3; i++) begin
      neighbours[i] = line + line_addr_t'((i + 1) * Sets);
      own_line(1, neighbours[i]);
    end
    if (dirty) own_line(1, line);
    else begin
      steps = script(1);
      steps.load(word_addr(line, 0));
      run_script(steps);
    end
    if (!way_of(0, line, way)) begin
      env.error("test", $sformatf("core 0 holds no line %h", line));
      return;
    end
    for (int i = 0; i < 3; i++)
      if (!way_of(0, neighbours[i], neighbour_ways[i])) begin
        env.error("test", $sformatf("core 0 holds no line %h", neighbours[i]));
        return;
      end
    if (way_backdoor.line_state(0, set, way) != (dirty ? MesiM : MesiE))
      env.error("test", $sformatf(
                "line %h in %s before the loss, expected %s",
                line,
                way_backdoor.line_state(
                    0, set, way
                ).name(),
                dirty ? "M" : "E"
                ));

    // random traffic beside it, the loss some way into it
    background(6, 8'b1111_1101, 40);
    env.wait_cycles(400);
    home_before = env.home.line_data(line);
    if (dirty) begin
      for (int w = 0; w < WordsPerLine; w++)
      if (home_before[64*w+:64] == word_value(line, w))
        env.error("test", $sformatf(
                  "home node word %0d of line %h already holds the cache's value", w, line));
      forget_line(line);
    end
    since = env.cycle;
    lose_tag(0, set, way);

    steps = script(1);
    steps.load_on(0, word_addr(line, 2));
    steps.ops[$].expect_data = 1;
    steps.ops[$].expected = home_before[64*2+:64];
    run_beside(steps, next_flag++);
    load = steps.ops[0];
    first_lookup = load.first_accepted_at + 1;
    if (load.replays == 0)
      env.error("test", $sformatf("load of line %h with a lost tag answered without a replay", line
                ));
    if (load.latency == HitLatency)
      env.error("test", $sformatf("load of line %h hit after its tag was lost", line));
    run_programs(200000);
    env.wait_quiet(20000);

    // the way, the line and its neighbours
    if (way_backdoor.line_state(
            0, set, way
        ) != MesiI && (!way_of(
            0, line, now_way
        ) || now_way == way))
      env.error("test", $sformatf(
                "way %0d of set %0d still holds line %h after its tag was lost", way, set, line));
    if (write_backs_of(0, line, since) != 0)
      env.error("test", $sformatf(
                "line %h written back after all three copies of its tag were lost", line));
    if (fetches_of(0, line, since) == 0)
      env.error("test", $sformatf("line %h not fetched again after its tag was lost", line));
    if (env.home.line_data(line) != home_before)
      env.error("test", $sformatf("home node copy of line %h changed after the loss", line));
    for (int i = 0; i < 3; i++)
      if (!way_of(0, neighbours[i], now_way) || now_way != neighbour_ways[i])
        env.error(
            "test", $sformatf(
            "line %h left way %0d of the set with the lost tag", neighbours[i], neighbour_ways[i]));
    expect_no_aborts(0, 1);
    expect_aborts_error(0, 0, 0);
    expect_abort_counters(0, 0, 0);

    // Each attempt of the load met the error on load port 0's copy. The scrub's reads of the two
    // load port copies, and the retire operation's own lookup, may each report once more.
    expect_lost_registers(0, load.replays, load.replays + 3, dirty, "after the loss", uncorrected);
    expect_lost_log(0, CopyLoad0, set, way, line);
    begin
      int count;
      read_count(0, count);
      if (count != 0)
        env.error("test", $sformatf("RETIRED_COUNT %0d after a lost tag, expected 0", count));
    end
    others_quiet();

    // the interrupt: low until the error can have reached FATAL, then as enabled
    if (irq_first(1, since - 100, first_lookup + 5) >= 0)
      env.error("core 0 interrupt", $sformatf(
                "err_irq_o high in cycle %0d, before the loss could have set FATAL",
                irq_first(
                    1, since - 100, first_lookup + 5
                )
                ));
    rise = irq_first(1, first_lookup, env.cycle);
    case (kind)
      FatalDirtyIrq: begin
        if (rise < 0) env.error("core 0 interrupt", "err_irq_o never rose with FATAL enabled");
        else if (irq_first(0, rise, env.cycle) >= 0)
          env.error("core 0 interrupt", $sformatf(
                    "err_irq_o rose in cycle %0d and fell in cycle %0d with FATAL set",
                    rise,
                    irq_first(
                        0, rise, env.cycle
                    )
                    ));
        else
          $display(
              "figure: err_irq_o rose %0d cycles after the first lookup (no target)",
              rise - first_lookup
          );
        // Write 1 to clear, and the level falls two cycles after the access phase. The driver's
        // write returns in the cycle after its access phase, and the watcher sees in cycle n the
        // level of cycle n-1, so the change shows at fall+2.
        apb_write(0, ewh_apb_driver::ErrStatusOffset, Fatal);
        fall = env.apb[0].last_access;
        env.wait_cycles(4);
        if (irq_seen[fall+1] !== 1'b1 || irq_seen[fall+2] !== 1'b0 || irq_seen[fall+3] !== 1'b0)
          env.error("core 0 interrupt", $sformatf(
                    "err_irq_o %b %b %b in the three cycles from the end of the write that cleared FATAL, expected 1 0 0",
                    irq_seen[fall+1],
                    irq_seen[fall+2],
                    irq_seen[fall+3]
                    ));
        expect_status_bit(0, Fatal, 0, "FATAL", "after it was cleared");
        expect_status_bit(0, Uncorrected, 1, "UNCORRECTED", "after FATAL was cleared");
      end
      FatalDirtyQuiet: begin
        if (rise >= 0)
          env.error("core 0 interrupt", $sformatf(
                    "err_irq_o rose in cycle %0d with every enable clear", rise));
        apb_write(0, ewh_apb_driver::ErrIrqEnableOffset, Fatal);
        fall = env.apb[0].last_access;
        env.wait_cycles(4);
        if (irq_seen[fall+1] !== 1'b0 || irq_seen[fall+2] !== 1'b1 || irq_seen[fall+3] !== 1'b1)
          env.error("core 0 interrupt", $sformatf(
                    "err_irq_o %b %b %b in the three cycles from the end of the write that enabled FATAL, expected 0 1 1",
                    irq_seen[fall+1],
                    irq_seen[fall+2],
                    irq_seen[fall+3]
                    ));
        apb_write(0, ewh_apb_driver::ErrIrqEnableOffset, 32'h0);
        fall = env.apb[0].last_access;
        env.wait_cycles(4);
        if (irq_seen[fall+1] !== 1'b1 || irq_seen[fall+2] !== 1'b0)
          env.error("core 0 interrupt", $sformatf(
                    "err_irq_o %b %b in the two cycles from the end of the write that cleared the enable, expected 1 0",
                    irq_seen[fall+1],
                    irq_seen[fall+2]
                    ));
        expect_status_bit(0, Fatal, 1, "FATAL", "after the enable was cleared");
      end
      default: begin
        if (rise >= 0)
          env.error("core 0 interrupt", $sformatf(
                    "err_irq_o rose in cycle %0d with FATAL enabled and a clean way lost", rise));
        // UNCORRECTED is set, so enabling it raises the level
        apb_write(0, ewh_apb_driver::ErrIrqEnableOffset, Fatal | Uncorrected);
        fall = env.apb[0].last_access;
        env.wait_cycles(4);
        if (irq_seen[fall+1] !== 1'b0 || irq_seen[fall+2] !== 1'b1)
          env.error("core 0 interrupt", $sformatf(
                    "err_irq_o %b %b in the two cycles from the end of the write that enabled UNCORRECTED, expected 0 1",
                    irq_seen[fall+1],
                    irq_seen[fall+2]
                    ));
      end
    endcase
    irq_watch = 0;

    // the neighbours still hit with their data, and the lost line reads the home node's copy
    steps = script(1);
    for (int i = 0; i < 3; i++)
      steps.load_expect(word_addr(neighbours[i], 5), SizeDouble, word_value(neighbours[i], 5));
    for (int w = 0; w < WordsPerLine; w++)
      steps.load_expect(word_addr(line, w), SizeDouble, home_before[64*w+:64]);
    run_script(steps);
    for (int i = 0; i < 3; i++) expect_hit(steps.ops[i], steps.ops[i].answered_port);
    finish();
  endtask
endclass

// All three tag copies of a line lost while the committed transaction that wrote it still
// drains. Thread 0 writes sixteen chunks, the whole store buffer, of four lines it holds in M,
// the lost line last, and commits. In the cycle in which the COMMIT is accepted every copy of the
// last line's tag is lost, so the drain of that line comes after the loss. The drain's lookup
// and a load of another line of the set find the error. The way is invalidated and FATAL set,
// the thread has committed and takes no abort, the other three lines hold the committed values,
// and the drain ends. The committed stores of the lost line are dropped without a write and
// without a fetch or write-back, so the home node keeps the line's value from before the
// transaction, which its WriteClean copy gave it. The WriteClean itself may still leave after
// the loss, because it was queued before the COMMIT. The model holds the committed values, so the line is compared
// here and then left out of the model's final comparison (forget_line).
class test_tag_lost_drain extends ewh_tag_lost_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  function logic [127:0] committed_value(line_addr_t line, int chunk);
    return ~chunk_value(line, chunk) ^ 128'h0F0F;
  endfunction

  virtual task body();
    line_addr_t lines[4];
    line_addr_t line, beside;
    set_t set;
    way_t way, beside_way, now_way;
    longint commit_seen = -1, lost_at = -1, invalid_at = -1, drained_at = -1, previous;
    logic [511:0] home_after;
    logic [31:0] uncorrected;
    bit watching = 1;
    mesi_e state_at_loss = MesiI;
    ewh_script writer, steps;

    if (!have_way_backdoor()) return;
    for (int i = 0; i < 4; i++) lines[i] = lost_line(0) + line_addr_t'(2 * i + 1);
    line = lines[3];
    set = set_of(line);
    beside = line + line_addr_t'(Sets);
    for (int i = 0; i < 4; i++) own_line(0, lines[i]);
    own_line(1, beside);
    if (!way_of(0, line, way) || !way_of(0, beside, beside_way)) begin
      env.error("test", $sformatf("core 0 holds no line %h or %h", line, beside));
      return;
    end

    // the loss in the cycle of the COMMIT's acceptance, then the way watched until invalid
    previous = env.refusal.commit_cycle[0][0];
    fork
      while (watching && !env.stopped) begin
        @(env.cycle_done);
        if (commit_seen < 0 && env.refusal.commit_cycle[0][0] != previous) begin
          commit_seen = env.refusal.commit_cycle[0][0];
          if (env.cores[0].vif.store_buffer_empty[0] !== 1'b0)
            env.error("test", "store buffer of thread 0 empty when its COMMIT was accepted");
          state_at_loss = way_backdoor.line_state(0, set, way);
          lose_tag(0, set, way);
          lost_at = env.cycle;
        end
        if (lost_at >= 0 && invalid_at < 0 && way_backdoor.line_state(0, set, way) == MesiI)
          invalid_at = env.cycle;
      end
    join_none

    writer = script(0);
    writer.tx_begin();
    for (int i = 0; i < 4; i++)
      for (int chunk = 0; chunk < ChunksPerLine; chunk++)
        writer.store(line_base(lines[i]) + paddr_t'(16 * chunk), committed_value(lines[i], chunk));
    writer.tx_commit(1, 0);
    writer.fence();
    submit(writer);
    steps = script(1);
    steps.wait_for(next_flag);
    steps.load_on(0, word_addr(beside, 3));
    steps.ops[$].expect_data = 1;
    steps.ops[$].expected = word_value(beside, 3);
    for (int cycles = 0; cycles < 20000 && lost_at < 0 && !env.stopped; cycles++)
      env.wait_cycles(1);
    raise(next_flag);
    run_beside(steps, next_flag + 1);
    next_flag += 2;
    run_programs(20000);
    env.wait_quiet(20000);
    watching = 0;

    if (lost_at < 0) begin
      env.error("test", "the COMMIT of thread 0 was never seen");
      return;
    end
    // the refusal monitor's span of the committed drain, from the commit to the buffer seen empty
    foreach (env.refusal.drains[0][0][i])
      if (env.refusal.drains[0][0][i].first == commit_seen)
        drained_at = env.refusal.drains[0][0][i].last;
    if (drained_at == Never) drained_at = -1;
    $display(
        "cycle %0d: COMMIT accepted and tag lost with the way in %s, way invalid from cycle %0d, store buffer empty from cycle %0d",
        lost_at, state_at_loss.name(), invalid_at, drained_at);
    if (invalid_at < 0)
      env.error(
          "test", $sformatf(
          "way %0d of set %0d never invalidated after its tag was lost during the drain", way, set
          ));
    if (drained_at < 0) env.error("test", "the drain of the committed stores never ended");
    expect_commits(0, 0, 1);
    expect_no_aborts(0, 0);
    expect_no_aborts(0, 1);
    $display("cycle %0d: load of line %h beside the lost way accepted after %0d replays",
             steps.ops[1].accepted_at, beside, steps.ops[1].replays);
    if (!way_of(0, beside, now_way) || now_way != beside_way)
      env.error("test", $sformatf(
                "line %h left way %0d of the set with the lost tag", beside, beside_way));
    expect_status_bit(0, Fatal, 1, "FATAL", "after a line of a committed write set was lost");
    expect_status_bit(0, Uncorrected, 1, "UNCORRECTED", "after the loss");
    env.apb[0].read_value(ewh_apb_driver::ErrTagUncorrectedOffset, uncorrected);
    if (uncorrected < 1 || uncorrected < steps.ops[1].replays)
      env.error("test", $sformatf(
                "ERR_TAG_UNCORRECTED %0d after %0d replays of a load met the lost tag",
                uncorrected,
                steps.ops[1].replays
                ));
    env.apb[0].read_expect(ewh_apb_driver::ErrTagCorrectedOffset, 32'h0);
    env.apb[0].read_expect(ewh_apb_driver::ErrDataUncorrectedOffset, 32'h0);
    // the first report came from the drain's lookup on the control copy, with the lost line's
    // address, or from the load on port 0 with its own
    begin
      logic [31:0] seen;
      env.apb[0].read_value(ewh_apb_driver::ErrLogOffset, seen);
      if (seen[2:1] == CopyLoad0) expect_lost_log(0, CopyLoad0, set, way, beside);
      else expect_lost_log(0, CopyControl, set, way, line);
    end
    others_quiet();

    // the other three lines hold the committed values, read on another core
    steps = script(4);
    for (int i = 0; i < 3; i++)
      for (int chunk = 0; chunk < ChunksPerLine; chunk++) begin
        logic [127:0] value = committed_value(lines[i], chunk);
        steps.load_expect(line_base(lines[i]) + paddr_t'(16 * chunk), SizeDouble, value[63:0]);
      end
    run_script(steps);

    foreach (env.home.request_log[0][i])
      if (env.home.request_log[0][i].cycle >= lost_at && env.home.request_log[0][i].line == line &&
          env.home.request_log[0][i].op inside {ReqReadShared, ReqReadUnique, ReqWriteBack})
        env.error("test", $sformatf(
                  "core 0 sent %s of line %h in cycle %0d after its tag was lost, expected its committed stores dropped",
                  env.home.request_log[0][i].op.name(),
                  line,
                  env.home.request_log[0][i].cycle
                  ));
    flush_home();
    home_after = env.home.line_data(line);
    begin
      int old_chunks = 0, new_chunks = 0;
      for (int chunk = 0; chunk < ChunksPerLine; chunk++) begin
        if (home_after[128*chunk+:128] == chunk_value(line, chunk)) old_chunks++;
        if (home_after[128*chunk+:128] == committed_value(line, chunk)) new_chunks++;
      end
      $display(
          "figure: lost line %h ends with %0d chunks from before the transaction and %0d committed chunks of 4 (no target)",
          line, old_chunks, new_chunks);
      if (old_chunks != ChunksPerLine)
        env.error("test", $sformatf(
                  "home node holds %0d of 4 chunks of lost line %h from before the transaction, expected all, the committed stores dropped",
                  old_chunks,
                  line
                  ));
    end
    forget_line(line);
    finish();
  endtask
endclass

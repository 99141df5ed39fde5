// A way whose control-copy tag has two bits stuck at the opposite of what it held. Load port 1's
// copy is never touched, and load port 0's copy is made uncorrectable as well in some of them.
class ewh_lost_control_way;
  int         core;
  set_t       set;
  way_t       way;
  line_addr_t line;
  mesi_e      state_made;
  bit         at_commit;
  bit         load0_lost;
  longint     made;
  longint     met          = Never;
  longint     last_met     = Never;
  bit         late;
  longint     retired_at   = Never;
  line_addr_t retired_line;
  bit         write_back_due;
  bit         provoked;
  longint     retire_after = -1;
  longint     span_first   [$];
  longint     span_last    [$];

  function bit open();
    return span_last.size() > 0 && span_last[$] == Never;
  endfunction
endclass

// The refusal monitor takes a SnpRetry of a set as no refusal while the control copy of a lost
// way of that set holds an error and the way is valid, with the margins of a flip, and only when
// a control-copy report of the way came between the snoop's acceptance and its answer. Unlike
// ewh_tag_stuck, it sets no limit on how long a span stays open after a retried snoop, because a
// pinned way answers the resent snoop under its held tag and after the drain nothing need look
// the set up again.
class ewh_lost_tag_watch extends ewh_tag_flips;
  ewh_lost_control_way places[$];
  longint report_cycles[string][$];
  longint unsigned excused;

  function new(ewh_env env);
    super.new(env);
  endfunction

  function void sample_span(ewh_lost_control_way place, bit error, longint now);
    if (error && !place.open()) begin
      place.span_first.push_back(now);
      place.span_last.push_back(Never);
    end else if (!error && place.open()) place.span_last[$] = now - 1;
  endfunction

  function void note_report(ewh_lost_control_way place, longint now);
    string key = set_key(place.core, place.set);
    report_cycles[key].push_back(now);
    if (report_cycles[key].size() > 64) void'(report_cycles[key].pop_front());
  endfunction

  function bit reported(int core, set_t set, longint first, longint last);
    string key = set_key(core, set);
    if (!report_cycles.exists(key)) return 0;
    foreach (report_cycles[key][i])
    if (report_cycles[key][i] >= first && report_cycles[key][i] <= last) return 1;
    return 0;
  endfunction

  virtual function bit excuses_retry(int core, line_addr_t line, longint accepted,
                                     longint answered);
    if (super.excuses_retry(core, line, accepted, answered)) return 1;
    if (!reported(core, set_of(line), accepted, answered + 1)) return 0;
    foreach (places[i]) begin
      ewh_lost_control_way place = places[i];
      if (place.core != core || place.set != set_of(line)) continue;
      foreach (place.span_first[s])
      if (place.span_first[s] <= answered &&
          (place.span_last[s] == Never || place.span_last[s] + 2 >= accepted)) begin
        excused++;
        return 1;
      end
    end
    return 0;
  endfunction
endclass

// Random traffic on every core while control-copy tags are lost at random times, and with
// at_commits also in the cycle of an outer COMMIT's acceptance, on the way of the last line the
// transaction wrote while its stores still wait in the buffer. Ways still in service at the end
// are snooped from another core and must then be retired.
class test_retire_random_control_lost extends ewh_retire_test;
  localparam int WaysPerCore = 5;
  localparam int CommitWaysPerCore = 3;
  localparam int CommitPercent = 30;
  localparam int Programs = 16;
  localparam int ProgramCycles = 300000;
  localparam int ProvokeCycles = 20000;
  // Interface, sections Scrubbing and Way retirement: one scrub and one retire from the first
  // control-copy lookup that meets the error. The margin covers the drain behind a pinned way,
  // data scrubs and a full write-back buffer, which the stated bounds leave out.
  localparam int ServiceCycles = 2500;
  // A pinned way is compared under its held tag and reports nothing, so a gap this long between
  // reports starts a new count.
  localparam int QuietCycles = 400;
  localparam int WriteBackCycles = 400;

  bit at_commits;
  ewh_lost_tag_watch lost;
  ewh_lost_control_way places[$];
  bit used_sets[Cores][set_t];
  int made_count[Cores];
  int commit_count[Cores];
  longint last_commit[Cores][2];
  int table_counts[Cores];
  logic [31:0] table_entries[Cores][$];
  bit watching;
  bit placing;
  bit trace;

  function new(ewh_env env, bit at_commits);
    super.new(env);
    this.at_commits = at_commits;
    trace = $test$plusargs("lost_trace");
  endfunction

  virtual function void configure();
    super.configure();
    cfg.make_pools(12, 64, 32);
  endfunction

  function bit load1_line(int core, set_t set, way_t way, output line_addr_t line);
    tag_t tag;
    bit ok = corrected_tag(way_backdoor.tag_code(core, CopyLoad1, set, way), tag);
    line = {tag, set};
    return ok;
  endfunction

  function bit control_clean(int core, set_t set, way_t way);
    logic [TagCodeWidth-1:0] code = way_backdoor.tag_code(core, CopyControl, set, way);
    return code === clean_tag_code(tag_t'(code));
  endfunction

  // two distinct codeword bits at the opposite of what the copy holds now
  function void stick_pair(int core, tag_copy_e copy, set_t set, way_t way);
    int first = int'($urandom_range(TagCodeWidth - 1));
    int second = int'($urandom_range(TagCodeWidth - 2));
    logic [TagCodeWidth-1:0] code = way_backdoor.tag_code(core, copy, set, way);
    if (second >= first) second++;
    way_backdoor.stick_tag(core, copy, set, way, first, !code[first]);
    way_backdoor.stick_tag(core, copy, set, way, second, !code[second]);
  endfunction

  function void make_place(int core, set_t set, way_t way, bit at_commit);
    ewh_lost_control_way place = new();
    string commit_note = "", load0_note = "";
    place.core = core;
    place.set = set;
    place.way = way;
    place.state_made = way_backdoor.line_state(core, set, way);
    void'(load1_line(core, set, way, place.line));
    place.at_commit = at_commit;
    place.load0_lost = $urandom_range(2) == 0;
    place.made = env.cycle;
    stick_pair(core, CopyControl, set, way);
    if (place.load0_lost) stick_pair(core, CopyLoad0, set, way);
    places.push_back(place);
    lost.places.push_back(place);
    lost.sample_span(place, 1, env.cycle);
    used_sets[core][set] = 1;
    made_count[core]++;
    if (at_commit) commit_count[core]++;
    if (at_commit) commit_note = ", last line of a committing write set";
    if (place.load0_lost) load0_note = ", load port 0's copy as well";
    $display("cycle %0d: core %0d set %0d way %0d (line %h in %s%s) control-copy tag lost%s",
             env.cycle, core, set, way, place.line, place.state_made.name(), commit_note,
             load0_note);
  endfunction

  function bit is_place(int core, set_t set, way_t way);
    foreach (places[i])
    if (places[i].core == core && places[i].set == set && places[i].way == way) return 1;
    return 0;
  endfunction

  // a write set that a retire of the line would abort rather than write back
  function bit live_write_set(int core, line_addr_t line);
    for (int t = 0; t < 2; t++) begin
      ewh_thread_state st = env.cores[core].threads[t];
      if (st.state == ThreadActive && st.tx != null && st.tx.write_lines.exists(line)) return 1;
    end
    return 0;
  endfunction

  // kind 0 a line in M, 1 a line in S or E, 2 any valid line
  function bit pick_way(int core, int kind, output set_t set, output way_t way);
    line_addr_t candidates[$];
    set = '0;
    way = '0;
    candidates = cfg.hot_lines;
    foreach (cfg.shared_lines[i]) candidates.push_back(cfg.shared_lines[i]);
    for (int agent = 2 * core; agent < 2 * core + 2; agent++)
      foreach (cfg.private_lines[agent][i]) candidates.push_back(cfg.private_lines[agent][i]);
    candidates.shuffle();
    foreach (candidates[i]) begin
      set_t candidate = set_of(candidates[i]);
      if (used_sets[core].exists(candidate)) continue;
      for (int w = 0; w < Ways; w++) begin
        mesi_e state = way_backdoor.line_state(core, candidate, way_t'(w));
        if (state == MesiI) continue;
        if ((kind == 0 && state != MesiM) || (kind == 1 && !(state inside {MesiS, MesiE})))
          continue;
        set = candidate;
        way = way_t'(w);
        return 1;
      end
    end
    return 0;
  endfunction

  function int random_limit();
    return at_commits ? WaysPerCore - CommitWaysPerCore : WaysPerCore;
  endfunction

  task place_at_random();
    while (placing && !env.all_finished() && !env.stopped) begin
      int core = int'($urandom_range(Cores - 1));
      int kind = int'($urandom_range(9));
      set_t set;
      way_t way;
      env.wait_cycles(int'($urandom_range(1500, 300)));
      if (!placing || env.all_finished() || env.stopped) break;
      if (made_count[core] - commit_count[core] >= random_limit()) continue;
      if (pick_way(core, kind < 4 ? 0 : kind < 7 ? 1 : 2, set, way)) make_place(core, set, way, 0);
    end
  endtask

  // the COMMIT was accepted in this cycle and acts in the next, so the stuck bits stand before
  // the first committed store is written
  function void place_at_commit(int core, int thread);
    ewh_thread_state st = env.cores[core].threads[thread];
    line_addr_t line;
    set_t set;
    if (commit_count[core] >= CommitWaysPerCore || st.tx == null || st.depth != 1) return;
    if (st.tx.writes.size() == 0 || env.cores[core].vif.store_buffer_empty[thread] !== 1'b0) return;
    if ($urandom_range(99) >= CommitPercent) return;
    line = line_of(st.tx.writes[$].chunk);
    set = set_of(line);
    if (used_sets[core].exists(set)) return;
    for (int w = 0; w < Ways; w++) begin
      line_addr_t held;
      mesi_e state = way_backdoor.line_state(core, set, way_t'(w));
      if (!(state inside {MesiE, MesiM}) || !load1_line(core, set, way_t'(w), held) || held != line)
        continue;
      make_place(core, set, way_t'(w), 1);
      return;
    end
  endfunction

  function void sample_place(ewh_lost_control_way place);
    mesi_e state = way_backdoor.line_state(place.core, place.set, place.way);
    state_update_t update = env.retire[place.core].update;

    // invalidation by the retire operation
    if (update.valid === 1'b1 && update.set == place.set && update.way == place.way &&
        update.state_write === 1'b1 && update.state == MesiI && state != MesiI) begin
      line_addr_t line;
      void'(load1_line(place.core, place.set, place.way, line));
      place.retired_at = env.cycle;
      place.retired_line = line;
      if (place.met != Never) place.retire_after = env.cycle - place.met;
      place.write_back_due = state == MesiM && !live_write_set(place.core, line);
      if (trace)
        $display("cycle %0d: core %0d set %0d way %0d invalidated by a retire, line %h in %s",
                 env.cycle, place.core, place.set, place.way, line, state.name());
    end

    lost.sample_span(place, state != MesiI && !control_clean(place.core, place.set, place.way),
                     env.cycle);
    for (int source = 0; source < EccReporters; source++) begin
      ecc_report_t report = probe_ecc_reports[place.core][source];
      if (report.valid !== 1'b1 || !report.tag || report.copy != CopyControl ||
          report.set != place.set || report.way != place.way)
        continue;
      lost.note_report(place, env.cycle);
      if (trace)
        $display(
            "cycle %0d: core %0d set %0d way %0d met in the control copy (%s), store buffers empty %b",
            env.cycle, place.core, place.set, place.way, state.name(),
            env.cores[place.core].vif.store_buffer_empty);
      if (state == MesiI) continue;
      if (place.met == Never || env.cycle - place.last_met > QuietCycles) place.met = env.cycle;
      place.last_met = env.cycle;
    end
    if (state == MesiI) begin
      place.met = Never;
      return;
    end
    if (place.met != Never && !place.late && place.last_met - place.met > ServiceCycles) begin
      place.late = 1;
      env.error("test", $sformatf(
                "core %0d set %0d way %0d: its control-copy tag was lost in cycle %0d, lookups have met it from cycle %0d to %0d, and the way is still in service (%s)",
                place.core,
                place.set,
                place.way,
                place.made,
                place.met,
                place.last_met,
                state.name()
                ));
    end
  endfunction

  task watch_places();
    for (int c = 0; c < Cores; c++) for (int t = 0; t < 2; t++) last_commit[c][t] = -1;
    while (watching && !env.stopped) begin
      @(env.cycle_done);
      if (at_commits && placing)
        for (int c = 0; c < Cores; c++)
          for (int t = 0; t < 2; t++)
            if (env.refusal.commit_cycle[c][t] != last_commit[c][t]) begin
              last_commit[c][t] = env.refusal.commit_cycle[c][t];
              if (last_commit[c][t] == env.cycle) place_at_commit(c, t);
            end
      foreach (places[i]) sample_place(places[i]);
    end
  endtask

  // new table entries must name a stuck way, and join the watch
  task poll_table(ewh_retired_watch watch);
    for (int c = 0; c < Cores; c++) begin
      int count;
      read_count(c, count);
      for (int entry = table_counts[c]; entry < count; entry++) begin
        logic [31:0] value;
        env.apb[c].read_value(retired_way_offset(entry), value);
        if (!value[31] || !is_place(c, set_t'(value[6:0]), way_t'(value[10:8])))
          env.error("test", $sformatf(
                    "core %0d RETIRED_WAY %0d %h names no way with a lost control-copy tag",
                    c,
                    entry,
                    value
                    ));
        else watch.add(c, set_t'(value[6:0]), way_t'(value[10:8]));
        table_entries[c].push_back(value);
      end
      if (count > table_counts[c]) table_counts[c] = count;
    end
  endtask

  function bit in_table(ewh_lost_control_way place);
    foreach (table_entries[place.core][i])
    if (table_entries[place.core][i] == retired_value(place.set, place.way)) return 1;
    return 0;
  endfunction

  // Every way still in service with an error in its control copy is snooped by a load and a
  // store of its line from the next core, and must be retired after that.
  task provoke();
    ewh_script scripts[int];
    foreach (places[i]) begin
      ewh_lost_control_way place = places[i];
      int agent = 2 * ((place.core + 1) % Cores);
      line_addr_t line;
      if (way_backdoor.line_state(place.core, place.set, place.way) == MesiI) continue;
      if (control_clean(place.core, place.set, place.way)) continue;
      if (!load1_line(place.core, place.set, place.way, line)) begin
        env.error("test", $sformatf(
                  "core %0d set %0d way %0d: load port 1's tag copy, which was never stuck, is uncorrectable",
                  place.core,
                  place.set,
                  place.way
                  ));
        continue;
      end
      place.provoked = 1;
      if (!scripts.exists(agent)) scripts[agent] = script(agent);
      scripts[agent].load(word_addr(line, 3));
      scripts[agent].store(line_base(line) + 16, {32'hA5A5_0000 | 32'(i), 32'(line), 64'(env.cycle)});
      scripts[agent].fence();
      $display("cycle %0d: line %h of core %0d set %0d way %0d snooped from agent %0d", env.cycle,
               line, place.core, place.set, place.way, agent);
    end
    foreach (scripts[agent]) submit(scripts[agent]);
    run_programs(ProvokeCycles);
    env.wait_quiet(ProvokeCycles);
    env.wait_cycles(100);
  endtask

  // an error abort two cycles after a retire of a lost way names the line under its load-port tag
  function void check_error_aborts();
    for (int c = 0; c < Cores; c++)
      foreach (env.cores[c].abort_log[i]) begin
        ewh_abort_note note = env.cores[c].abort_log[i];
        if (note.cause != CauseError) continue;
        foreach (places[p])
        if (places[p].core == c && places[p].retired_at == note.cycle - 2 &&
            places[p].set == set_of(note.line) && places[p].retired_line != note.line)
          env.error("test", $sformatf(
                    "core %0d thread %0d error abort in cycle %0d names line %h, the retired way of set %0d held line %h",
                    c,
                    note.thread,
                    note.cycle,
                    note.line,
                    places[p].set,
                    places[p].retired_line
                    ));
      end
  endfunction

  task check_places();
    foreach (places[i]) begin
      ewh_lost_control_way place = places[i];
      mesi_e state = way_backdoor.line_state(place.core, place.set, place.way);
      bit retired = in_table(place);
      if (place.provoked && !retired)
        env.error("test", $sformatf(
                  "core %0d set %0d way %0d, snooped with its control-copy tag in error, is not in the retired-way table (%s)",
                  place.core,
                  place.set,
                  place.way,
                  state.name()
                  ));
      if (state != MesiI && !control_clean(place.core, place.set, place.way))
        env.error("test", $sformatf(
                  "core %0d set %0d way %0d holds a line in %s with its control-copy tag in error at the end",
                  place.core,
                  place.set,
                  place.way,
                  state.name()
                  ));
      if (place.write_back_due && write_backs_of(
              place.core, place.retired_line, place.retired_at - 2,
              place.retired_at + WriteBackCycles
          ) == 0)
        env.error("test", $sformatf(
                  "core %0d set %0d way %0d retired in cycle %0d with line %h in M and no live write set, but no WriteBack of the line followed within %0d cycles",
                  place.core,
                  place.set,
                  place.way,
                  place.retired_at,
                  place.retired_line,
                  WriteBackCycles
                  ));
    end
  endtask

  virtual task body();
    ewh_traffic traffic = new();
    ewh_retired_watch watch = new(env);
    int retired = 0, dirty = 0, at_commit = 0, load0 = 0, provoked = 0;
    longint longest = -1;

    if (!have_way_backdoor()) return;
    lost = new(env);
    env.tag_flips = lost;
    lost.start();

    traffic.hot_percent = 40;
    traffic.shared_percent = 30;
    traffic.nest_percent = at_commits ? 10 : 20;
    traffic.explicit_abort_percent = at_commits ? 2 : 5;
    traffic.interrupt_percent = at_commits ? 2 : 4;
    traffic.tx_percent = at_commits ? 80 : 50;
    traffic.store_percent = at_commits ? 60 : 40;
    traffic.blocks_min = 6;
    traffic.blocks_max = 12;
    random_traffic(traffic, Programs, '1);

    watching = 1;
    placing = 1;
    fork
      watch_places();
      watch.run();
      place_at_random();
    join_none
    while (!env.all_finished() && !env.stopped) begin
      env.wait_cycles(500);
      poll_table(watch);
    end
    run_programs(ProgramCycles);
    placing = 0;
    env.wait_quiet(ProgramCycles);
    if (env.stopped) return;

    provoke();
    if (env.stopped) return;
    poll_table(watch);
    check_places();
    check_error_aborts();
    watching = 0;
    finish();

    for (int c = 0; c < Cores; c++) retired += table_counts[c];
    foreach (places[i]) begin
      if (places[i].write_back_due) dirty++;
      if (places[i].at_commit) at_commit++;
      if (places[i].load0_lost) load0++;
      if (places[i].provoked) provoked++;
      if (places[i].retire_after > longest) longest = places[i].retire_after;
    end
    for (int c = 0; c < Cores; c++) begin
      expect_status_bit(c, Fatal, 0, "FATAL", "after lost control-copy tags");
      expect_status_bit(c, RetireFull, 0, "RETIRE_FULL", "after lost control-copy tags");
    end
    $display(
        "figure: ways with a lost control-copy tag = %0d (%0d at a commit, %0d with load port 0's copy lost too), retired = %0d, retired in M with a WriteBack due = %0d, snooped at the end = %0d (no target)",
        places.size(), at_commit, load0, retired, dirty, provoked);
    $display("figure: longest time from a control-copy report of a way to its retire = %0d cycles (no target)",
             longest);
    $display("figure: SnpRetry excused by a lost control-copy tag = %0d (no target)", lost.excused);
    if (places.size() == 0) env.error("test", "no control-copy tag was lost, so the run checked none");
    if (retired == 0) env.error("test", "no way was retired, so the run checked no retirement");
    if (dirty == 0)
      env.error("test", "no way was retired in M, so no WriteBack under a load port's tag was checked");
    if (at_commits && at_commit == 0)
      env.error("test", "no control-copy tag was lost at a commit, so no drain met one");
  endtask
endclass

function automatic ewh_test make_tag_lost_random_test(string name, ewh_env env);
  case (name)
    "retire_random_control_lost",
    "retire_random_control_lost_2",
    "retire_random_control_lost_3",
    "retire_random_control_lost_4",
    "retire_random_control_lost_5",
    "retire_random_control_lost_6": begin
      test_retire_random_control_lost test = new(env, 0);
      return test;
    end
    "retire_random_control_lost_drain",
    "retire_random_control_lost_drain_2",
    "retire_random_control_lost_drain_3",
    "retire_random_control_lost_drain_4",
    "retire_random_control_lost_drain_5",
    "retire_random_control_lost_drain_6": begin
      test_retire_random_control_lost test = new(env, 1);
      return test;
    end
    default: return null;
  endcase
endfunction

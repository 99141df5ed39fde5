module tb_scrub_queue;
  import ewh_pkg::*;

  localparam int unsigned Sources = ScrubSources;
  localparam int unsigned TagSources = 3;
  localparam int unsigned Capacity = ScrubEntries - 1;
  localparam int unsigned InstallWindow = 3;
  localparam int unsigned PhaseCycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // stimulus
  ecc_report_t [Sources-1:0] report;
  state_update_t install;
  logic retire_room;
  logic take;
  scrub_done_t done;
  ecc_report_t [TagSources-1:0] tag_report;
  logic tag_take;
  logic tag_done;
  logic tag_lost;

  // design outputs
  scrub_op_t op;
  logic op_lost;
  logic [ScrubEntryWidth-1:0] op_entry;
  logic op_busy;
  scrub_op_t tag_out;

  ewh_scrub_queue #(
      .Sources(Sources)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .report_i(report),
      .install_i(install),
      .retire_room_i(retire_room),
      .op_o(op),
      .op_lost_o(op_lost),
      .op_entry_o(op_entry),
      .op_busy_o(op_busy),
      .take_i(take),
      .done_i(done),
      .tag_report_i(tag_report),
      .tag_o(tag_out),
      .tag_take_i(tag_take),
      .tag_done_i(tag_done),
      .tag_lost_i(tag_lost)
  );

  int unsigned errors;
  int unsigned passed;
  int unsigned failed;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at %0t: %s", $time, message);
    end
  endtask

  // Reference: queued rows by key {set, way, chunk}. A row is waiting when it is not handed
  // out, and a retire only while the write-back buffer has room.
  typedef struct {
    bit         lost;
    bit         busy;
    bit         stale;
    bit         retire;
    line_addr_t line;
    int         passed_over;
  } row_t;

  row_t rows[int];
  int installs_seen[$];
  int last_key;
  bit last_presented;
  int busy_key;
  bit busy_kept;
  int busy_entry;
  int busy_left;
  bit in_flight;

  // Completed scrubs by row key, or for a tag scrub by TagKey plus the way key times 8 plus the
  // mask of the copies that reported the way, newest first.
  // A completion in cycle w is compared with the reports of cycle w+2 on.
  localparam int TagKey = 1 << 20;
  localparam int unsigned KeptEntry = ScrubEntries - 1;
  localparam int unsigned HistorySize = ScrubHistory;
  int history[$];
  int unarmed_key[$];
  longint unsigned unarmed_cycle[$];
  longint unsigned now;

  function automatic bit recurs(int key);
    foreach (history[i]) if (history[i] == key) return 1;
    return 0;
  endfunction

  // a tag report recurs only from a copy that reported the way before its scrub
  function automatic bit tag_recurs(ecc_report_t report, int source);
    foreach (history[i])
    if (history[i] >= TagKey && ((history[i] - TagKey) >> 3) == way_key(report.set, report.way) &&
        ((history[i] - TagKey) & (1 << source)) != 0)
      return 1;
    return 0;
  endfunction

  // set and way of a tag key, which is a row key of chunk 0
  function automatic set_t tag_key_set(int key);
    return set_t'(key >> 5);
  endfunction

  function automatic way_t tag_key_way(int key);
    return way_t'((key >> 2) & 7);
  endfunction

  // the kept tag entry: a tag scrub, or the retire of a way whose tag scrub completed
  bit tag_valid;
  bit tag_busy;
  bit tag_retire;
  bit tag_stale;
  int tag_copies;
  int tag_key;
  line_addr_t tag_line;

  function automatic bit kept_waiting();
    return tag_valid && tag_retire && !tag_busy && retire_room;
  endfunction

  // phase settings, in percent
  int unsigned report_chance;
  int unsigned take_chance;
  int unsigned install_chance;
  int unsigned room_chance;
  int unsigned lost_chance;

  // coverage
  int unsigned taken_new;
  int unsigned dropped_full;
  int unsigned dropped_install;
  int unsigned merged;
  int unsigned merged_lost;
  int unsigned again;
  int unsigned stale_done;
  int unsigned install_drops;
  int unsigned most_waiting;
  int unsigned tag_served;
  int unsigned tag_taken;
  int unsigned tag_merged;
  int unsigned tag_dropped_full;
  int unsigned tag_dropped_install;
  int unsigned tag_install_drops;
  int unsigned retire_new;
  int unsigned retire_merged;
  int unsigned retire_presented;
  int unsigned demoted;
  int unsigned retire_again;
  int unsigned retire_no_room;
  int unsigned kept_retire_new;
  int unsigned kept_retire_merged;
  int unsigned kept_retire_taken;
  int unsigned kept_ahead;
  int unsigned kept_behind;
  int unsigned kept_demoted;
  int unsigned kept_again;
  int unsigned kept_freed;
  int unsigned kept_stale;
  int unsigned kept_install_drops;
  int unsigned tag_lost_seen;
  int unsigned copies_added;
  int unsigned other_copy;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int key_of(set_t set, way_t way, logic [1:0] chunk);
    return (int'(set) << 5) | (int'(way) << 2) | int'(chunk);
  endfunction

  function automatic int way_key(set_t set, way_t way);
    return (int'(set) << 3) | int'(way);
  endfunction

  // an install of the way in the last cycles, whose reports of the old line are dropped
  function automatic bit after_install(set_t set, way_t way);
    foreach (installs_seen[i]) if (installs_seen[i] == way_key(set, way)) return 1;
    return 0;
  endfunction

  function automatic int row_way_key(int key);
    return key >> 2;
  endfunction

  function automatic bit waiting(int key);
    return rows.exists(key) && !rows[key].busy && (!rows[key].retire || retire_room);
  endfunction

  // a small pool of sets and ways, so reports, installs and merges meet
  function automatic set_t random_set();
    return set_t'($urandom_range(3) * 37);
  endfunction

  function automatic ecc_report_t random_report();
    ecc_report_t value;
    value = '0;
    value.valid = 1'b1;
    value.tag = chance(5);
    value.uncorrectable = chance(lost_chance);
    value.set = random_set();
    value.way = way_t'($urandom_range(1));
    value.word = WordIndexWidth'($urandom_range(WordsPerLine - 1));
    value.syndrome = MaxCheckWidth'($urandom_range(255, 1));
    value.line_known = 1'b1;
    value.line = {$urandom, $urandom};
    return value;
  endfunction

  // outputs seen before the edge, against the reference of the same cycle
  task automatic check_outputs();
    int waiting_count;
    waiting_count = 0;
    foreach (rows[key]) if (waiting(key)) waiting_count++;
    if (waiting_count > most_waiting) most_waiting = waiting_count;
    if (rows.num() > Capacity) fail($sformatf("reference holds %0d rows", rows.num()));
    foreach (rows[key])
    if (rows[key].retire && !rows[key].busy && !retire_room && op.valid &&
        op_entry != ScrubEntryWidth'(KeptEntry)) begin
      retire_no_room++;
      break;
    end

    // the kept retire goes first unless a data row keeps its turn
    if (op.valid !== (waiting_count > 0 || kept_waiting())) begin
      fail($sformatf("op valid %b with %0d rows waiting, kept retire waiting %b", op.valid,
                     waiting_count, kept_waiting()));
    end else if (op.valid && kept_waiting() && !(last_presented && waiting(last_key)) &&
                 op_entry != ScrubEntryWidth'(KeptEntry)) begin
      fail($sformatf("entry %0d presented ahead of the kept retire", op_entry));
    end else if (op.valid && op_entry == ScrubEntryWidth'(KeptEntry)) begin
      if (!kept_waiting()) fail("kept entry presented while no retire of it waits");
      else if (last_presented && waiting(last_key))
        fail($sformatf("kept retire presented before the grant of row %0h", last_key));
      else if (op.kind != ScrubRetire || key_of(op.set, op.way, '0) != tag_key ||
               op.chunk != '0 || !op.line_known || op.line != tag_line || op_lost !== 1'b0)
        fail($sformatf("kept retire presented as kind %0d set %0d way %0d line %h lost %b",
                       op.kind, op.set, op.way, op.line, op_lost));
    end else if (op.valid) begin
      int key;
      key = key_of(op.set, op.way, op.chunk);
      if (!waiting(key)) begin
        fail($sformatf("presented row set %0d way %0d chunk %0d is not waiting", op.set, op.way,
                       op.chunk));
      end else begin
        if (rows[key].retire) retire_presented++;
        if (op.kind != (rows[key].retire ? ScrubRetire : ScrubData) || !op.line_known ||
            op.line != rows[key].line)
          fail($sformatf("presented row %0h: kind %0d line %h, expected line %h", key, op.kind,
                         op.line, rows[key].line));
        if (op_lost !== rows[key].lost)
          fail($sformatf("presented row %0h lost %b, expected %b", key, op_lost, rows[key].lost));
        if (last_presented && waiting(last_key) && key != last_key)
          fail($sformatf("presented row changed from %0h to %0h before its grant", last_key, key));
      end
    end

    if (op_busy !== in_flight) fail($sformatf("busy %b, expected %b", op_busy, in_flight));

    if (tag_out.valid !== (tag_valid && !tag_retire && !tag_busy))
      fail($sformatf("tag op valid %b, expected %b", tag_out.valid,
                     tag_valid && !tag_retire && !tag_busy));
    else if (tag_out.valid && (key_of(tag_out.set, tag_out.way, '0) != tag_key ||
                               tag_out.kind != ScrubTag || !tag_out.line_known ||
                               tag_out.line != tag_line))
      fail($sformatf("tag op set %0d way %0d kind %0d line %h, expected key %0h line %h",
                     tag_out.set, tag_out.way, tag_out.kind, tag_out.line, tag_key, tag_line));
  endtask

  // inputs of this cycle and the reference after the coming edge
  task automatic drive_and_update();
    int prior[int];
    int new_key;
    int new_source;
    bit install_now;
    int install_way;
    int outcome;

    report = '0;
    install = '0;
    take = 1'b0;
    done = '0;
    tag_report = '0;
    tag_take = 1'b0;
    tag_done = 1'b0;
    tag_lost = 1'b0;

    // the scrub: one pass at a time, its outcome some cycles after the grant
    if (in_flight) begin
      busy_left--;
      if (busy_left == 0) begin
        outcome = $urandom_range(9);
        done.valid = 1'b1;
        done.entry = ScrubEntryWidth'(busy_entry);
        if (busy_kept || (rows.exists(busy_key) && rows[busy_key].retire))
          done.outcome = outcome < 3 ? ScrubAgain : (outcome < 6 ? ScrubDemote : ScrubFree);
        else done.outcome = outcome < 2 ? ScrubAgain : ScrubFree;
        in_flight = 1'b0;
      end
    end else if (op.valid && chance(take_chance)) begin
      take = 1'b1;
    end

    for (int source = 0; source < Sources; source++) begin
      if (chance(report_chance)) report[source] = random_report();
    end
    if (chance(install_chance)) begin
      install.valid = 1'b1;
      install.tag_write = !chance(10);
      install.set = random_set();
      install.way = way_t'($urandom_range(1));
      install.state_write = 1'b1;
    end

    // tag side: reports of the three lookup ports, and the tag scrub's take and done
    for (int source = 0; source < TagSources; source++) begin
      if (chance(report_chance / 4 + 1)) begin
        tag_report[source] = random_report();
        tag_report[source].tag = !chance(10);
        tag_report[source].word = '0;
      end
    end
    if (tag_valid && !tag_retire && !tag_busy && chance(20)) begin
      tag_take = 1'b1;
    end else if (tag_valid && !tag_retire && tag_busy && chance(20)) begin
      tag_done = 1'b1;
      tag_lost = chance(10);
    end

    // reference: rows as they stand before the edge, and the completions armed by now
    foreach (rows[key]) prior[key] = 1;
    while (unarmed_cycle.size() > 0 && unarmed_cycle[$] <= now) begin
      history.push_front(unarmed_key[$]);
      void'(unarmed_key.pop_back());
      void'(unarmed_cycle.pop_back());
      while (history.size() > HistorySize) void'(history.pop_back());
    end

    if (take && op_entry == ScrubEntryWidth'(KeptEntry)) begin
      tag_busy = 1'b1;
      busy_kept = 1'b1;
      busy_key = -1;
      busy_entry = op_entry;
      busy_left = $urandom_range(6, 1);
      in_flight = 1'b1;
      kept_retire_taken++;
      if (waiting_rows() > 0) kept_ahead++;
    end else if (take) begin
      int key;
      key = key_of(op.set, op.way, op.chunk);
      foreach (rows[other]) if (waiting(other) && other != key) rows[other].passed_over++;
      if (kept_waiting()) kept_behind++;
      rows[key].busy = 1'b1;
      busy_kept = 1'b0;
      busy_key = key;
      busy_entry = op_entry;
      busy_left = $urandom_range(6, 1);
      in_flight = 1'b1;
    end
    last_presented = op.valid && !take;
    last_key = (op.valid && op_entry != ScrubEntryWidth'(KeptEntry)) ?
        key_of(op.set, op.way, op.chunk) : -1;

    if (done.valid && busy_kept) begin
      tag_busy = 1'b0;
      if (tag_stale) begin
        tag_valid = 0;
        tag_retire = 0;
        kept_stale++;
      end else begin
        case (done.outcome)
          ScrubAgain: kept_again++;
          ScrubDemote: begin
            tag_retire = 0;
            kept_demoted++;
          end
          default: begin
            tag_valid = 0;
            tag_retire = 0;
            kept_freed++;
          end
        endcase
      end
      tag_stale = 0;
    end else if (done.valid) begin
      if (!rows.exists(busy_key) || !rows[busy_key].busy) begin
        fail("the reference has no row handed out");
      end else if (rows[busy_key].stale) begin
        rows.delete(busy_key);
        stale_done++;
      end else begin
        rows[busy_key].busy = 1'b0;
        rows[busy_key].passed_over = 0;
        case (done.outcome)
          ScrubAgain: begin
            if (rows[busy_key].retire) begin
              retire_again++;
            end else begin
              rows[busy_key].lost = 1'b1;
              again++;
            end
          end
          ScrubDemote: begin
            rows[busy_key].retire = 1'b0;
            demoted++;
          end
          default: begin
            if (!rows[busy_key].retire) begin
              unarmed_key.push_front(busy_key);
              unarmed_cycle.push_front(now + 2);
            end
            rows.delete(busy_key);
          end
        endcase
      end
    end

    install_now = install.valid && install.tag_write;
    install_way = way_key(install.set, install.way);
    if (install_now) begin
      int gone[$];
      foreach (rows[key]) begin
        if (row_way_key(key) == install_way) begin
          if (rows[key].busy) rows[key].stale = 1'b1;
          else gone.push_back(key);
        end
      end
      foreach (gone[i]) begin
        rows.delete(gone[i]);
        install_drops++;
      end
    end
    installs_seen.push_front(install_now ? install_way : -1);
    while (installs_seen.size() > InstallWindow) void'(installs_seen.pop_back());

    // reports: merge, drop behind an install, or take the first new row if there was room
    new_key = -1;
    new_source = -1;
    for (int source = 0; source < Sources; source++) begin
      int key;
      if (!report[source].valid || report[source].tag) continue;
      key = key_of(report[source].set, report[source].way, report[source].word[2:1]);
      if (after_install(report[source].set, report[source].way)) begin
        dropped_install++;
      end else if (prior.exists(key)) begin
        merged++;
        if (rows.exists(key) && report[source].uncorrectable && !rows[key].busy) begin
          if (!rows[key].lost) merged_lost++;
          rows[key].lost = 1'b1;
        end
        if (rows.exists(key) && recurs(key) && !rows[key].busy) begin
          if (!rows[key].retire) retire_merged++;
          rows[key].retire = 1'b1;
        end
      end else if (new_source < 0) begin
        new_source = source;
        new_key = key;
      end
    end
    if (new_source >= 0) begin
      if (prior.num() < Capacity) begin
        row_t row;
        row.lost = report[new_source].uncorrectable;
        row.busy = 0;
        row.stale = 0;
        row.retire = recurs(new_key);
        if (row.retire) retire_new++;
        row.line = report[new_source].line;
        row.passed_over = 0;
        rows[new_key] = row;
        taken_new++;
      end else begin
        dropped_full++;
      end
    end

    // A waiting row is handed out before the others are handed out twice each. A retire that
    // lost its room in between starts its count again, because it left the choice.
    foreach (rows[key]) if (!rows[key].busy && rows[key].retire && !retire_room)
      rows[key].passed_over = 0;
    foreach (rows[key])
    if (waiting(key) && rows[key].passed_over > int'(Capacity) - 1)
      fail($sformatf("row %0h passed over %0d times", key, rows[key].passed_over));

    // The tag entry: the first tag report of the cycle that no install of the last three
    // cycles met, a merge or a drop while the entry is held, and a drop by an install of its
    // way unless it is handed out. A report of a way whose tag scrub completed makes a retire,
    // and an install of the way of a retire in flight ends that retire with its pass.
    begin
      int tag_source;
      bit kept_ended;
      kept_ended = done.valid && busy_kept;
      tag_source = -1;
      for (int source = TagSources - 1; source >= 0; source--) begin
        if (!tag_report[source].valid || !tag_report[source].tag) continue;
        if (after_install(tag_report[source].set, tag_report[source].way)) tag_dropped_install++;
        else tag_source = source;
      end
      if (tag_done && tag_lost) begin
        // the retire operation invalidates a lost way, which is no completed scrub
        tag_valid = 0;
        tag_busy = 0;
        tag_lost_seen++;
      end else if (tag_done) begin
        // a data completion of the same cycle joins the history as the newer of the two
        if (unarmed_cycle.size() > 0 && unarmed_cycle[0] == now + 2) begin
          unarmed_key.insert(1, TagKey + (way_key(tag_key_set(tag_key), tag_key_way(tag_key)) << 3) + tag_copies);
          unarmed_cycle.insert(1, now + 2);
        end else begin
          unarmed_key.push_front(TagKey + (way_key(tag_key_set(tag_key), tag_key_way(tag_key)) << 3) + tag_copies);
          unarmed_cycle.push_front(now + 2);
        end
        tag_valid = 0;
        tag_busy = 0;
        tag_served++;
      end else if (kept_ended) begin
        // the pass's outcome is applied above
      end else if (tag_valid) begin
        tag_busy = tag_busy || tag_take;
        if (tag_source >= 0) begin
          if (key_of(tag_report[tag_source].set, tag_report[tag_source].way, '0) == tag_key) begin
            tag_merged++;
            if (tag_recurs(tag_report[tag_source], tag_source) && !tag_retire)
              kept_retire_merged++;
          end else tag_dropped_full++;
        end
      end else if (tag_source >= 0) begin
        tag_valid = 1;
        tag_retire = tag_recurs(tag_report[tag_source], tag_source);
        tag_copies = 0;
        foreach (history[i])
        if (!tag_retire && history[i] >= TagKey && ((history[i] - TagKey) >> 3) ==
            way_key(tag_report[tag_source].set, tag_report[tag_source].way))
          other_copy++;
        tag_stale = 0;
        tag_key = key_of(tag_report[tag_source].set, tag_report[tag_source].way, '0);
        tag_line = tag_report[tag_source].line;
        tag_taken++;
        if (tag_retire) kept_retire_new++;
      end
      if (tag_valid && install_now && key_of(install.set, install.way, '0) == tag_key) begin
        if (!tag_busy) begin
          if (tag_retire) kept_install_drops++;
          tag_valid = 0;
          tag_retire = 0;
          tag_install_drops++;
        end else if (tag_retire) begin
          tag_stale = 1;
        end
      end

      // every copy that reports the way of the entry in this cycle is recorded
      if (!tag_valid) tag_copies = 0;
      else
        for (int source = 0; source < TagSources; source++) begin
          if (!tag_report[source].valid || !tag_report[source].tag) continue;
          if (!after_install(tag_report[source].set, tag_report[source].way) &&
              key_of(tag_report[source].set, tag_report[source].way, '0) == tag_key) begin
            if ((tag_copies & (1 << source)) == 0 && tag_copies != 0) copies_added++;
            tag_copies |= 1 << source;
          end
        end
    end
  endtask

  function automatic int waiting_rows();
    int count;
    count = 0;
    foreach (rows[key]) if (waiting(key)) count++;
    return count;
  endfunction

  task automatic run_phase(string name, int unsigned reports, int unsigned takes,
                           int unsigned installs, int unsigned room, int unsigned lost);
    int unsigned errors_before;
    errors_before = errors;
    report_chance = reports;
    take_chance = takes;
    install_chance = installs;
    room_chance = room;
    lost_chance = lost;
    repeat (PhaseCycles) begin
      @(negedge clk);
      // the room flag is an input of the cycle, set before the outputs are checked
      retire_room = chance(room_chance);
      #1;
      check_outputs();
      drive_and_update();
      now++;
    end
    if (errors == errors_before) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s: %0d errors", name, errors - errors_before);
      failed++;
    end
  endtask

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    report = '0;
    install = '0;
    retire_room = 1'b1;
    take = 1'b0;
    done = '0;
    tag_report = '0;
    tag_take = 1'b0;
    tag_done = 1'b0;
    tag_lost = 1'b0;
    in_flight = 1'b0;
    busy_kept = 1'b0;
    tag_retire = 0;
    tag_stale = 0;
    tag_copies = 0;
    last_presented = 1'b0;
    last_key = -1;
    now = 0;
    tag_valid = 0;
    tag_busy = 0;

    repeat (4) @(posedge clk);
    @(negedge clk);
    if (op.valid !== 1'b0 || tag_out.valid !== 1'b0) begin
      $display("FAIL reset: an op is presented");
      failed++;
    end else begin
      passed++;
    end
    rst_n = 1'b1;

    run_phase("sparse reports, prompt scrub", 10, 80, 3, 100, 30);
    run_phase("dense reports, slow scrub", 60, 15, 5, 90, 30);
    run_phase("dense reports and installs", 50, 50, 40, 70, 50);
    run_phase("write-back buffer mostly full", 30, 60, 2, 20, 80);
    run_phase("tag recurrences", 40, 70, 3, 80, 10);

    $display(
        "covered: new %0d, full %0d, behind install %0d, merged %0d, merged lost %0d, again %0d, stale %0d, install drops %0d, most waiting %0d, tag %0d",
        taken_new, dropped_full, dropped_install, merged, merged_lost, again, stale_done,
        install_drops, most_waiting, tag_served);
    $display("covered tag: taken %0d, merged %0d, full %0d, behind install %0d, install drops %0d",
             tag_taken, tag_merged, tag_dropped_full, tag_dropped_install, tag_install_drops);
    $display("covered: kept retire dropped by an install %0d, lost tags %0d", kept_install_drops,
             tag_lost_seen);
    $display("covered: copies added to the kept entry %0d, scrubbed way reported by another copy %0d",
             copies_added, other_copy);
    $display("covered: retire new %0d, retire merged %0d, retire presented %0d, demoted %0d, retire again %0d, data passed a retire without room %0d",
             retire_new, retire_merged, retire_presented, demoted, retire_again, retire_no_room);
    $display("covered kept retire: new %0d, merged into a tag scrub %0d, taken %0d, ahead of rows %0d, behind a row %0d, demoted %0d, again %0d, freed %0d, stale %0d",
             kept_retire_new, kept_retire_merged, kept_retire_taken, kept_ahead, kept_behind,
             kept_demoted, kept_again, kept_freed, kept_stale);
    if (kept_retire_new == 0 || kept_retire_taken == 0 || kept_ahead == 0 || kept_behind == 0 ||
        kept_demoted == 0 || kept_again == 0 || kept_freed == 0 || kept_stale == 0 ||
        retire_no_room == 0 || tag_lost_seen == 0 || copies_added == 0 || other_copy == 0) begin
      $display("FAIL coverage: a tag retire case was not reached");
      failed++;
    end else begin
      passed++;
    end
    if (taken_new == 0 || dropped_full == 0 || dropped_install == 0 || merged == 0 ||
        merged_lost == 0 || again == 0 || stale_done == 0 || install_drops == 0 ||
        most_waiting < Capacity || tag_served == 0 || tag_taken == 0 || tag_merged == 0 ||
        tag_dropped_full == 0 || tag_dropped_install == 0 || tag_install_drops == 0 ||
        retire_new == 0 || retire_merged == 0 || retire_presented == 0 || demoted == 0 ||
        retire_again == 0) begin
      $display("FAIL coverage: a case was not reached");
      failed++;
    end else begin
      passed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

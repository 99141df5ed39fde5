// clean tag codeword from the reference columns: the tag, then its check bits
function automatic logic [TagCodeWidth-1:0] clean_tag_code(tag_t tag);
  logic [TagCheckWidth-1:0] check = '0;
  for (int unsigned i = 0; i < TagWidth; i++)
  if (tag[i]) check ^= TagCheckWidth'(reference_column(i, TagCheckWidth));
  return {check, tag};
endfunction

// the tag of a stored codeword with a single flip corrected, or 0 when it cannot be corrected
function automatic bit corrected_tag(logic [TagCodeWidth-1:0] code, output tag_t tag);
  logic [TagCheckWidth-1:0] syndrome = code[TagCodeWidth-1:TagWidth];
  tag = code[TagWidth-1:0];
  for (int unsigned i = 0; i < TagWidth; i++)
  if (code[i]) syndrome ^= TagCheckWidth'(reference_column(i, TagCheckWidth));
  if ($countones(syndrome) <= 1) return 1;
  for (int unsigned i = 0; i < TagWidth; i++) begin
    if (syndrome == TagCheckWidth'(reference_column(i, TagCheckWidth))) begin
      tag[i] = ~tag[i];
      return 1;
    end
  end
  return 0;
endfunction

// syndrome of a set of flipped tag codeword bits
function automatic logic [MaxCheckWidth-1:0] tag_flip_syndrome(int bits[$]);
  logic [MaxCheckWidth-1:0] syndrome = '0;
  foreach (bits[i]) syndrome ^= flip_syndrome(bits[i], 1);
  return syndrome;
endfunction

// one planted tag flip in one copy of one way, watched until the way is rewritten or invalid
class ewh_tag_flip;
  int                      core;
  tag_copy_e               copy;
  set_t                    set;
  way_t                    way;
  line_addr_t              line;
  int                      bits       [$];
  longint                  made;
  longint                  ended        = Never;
  logic [TagCodeWidth-1:0] code;
  // how it ended: rewritten with the clean codeword of its line, or the way seen invalid
  bit                      repaired;
  bit                      invalidated;
  logic [TagCodeWidth-1:0] final_code;
  longint                  first_met    = Never;
  longint                  last_met     = Never;
  int unsigned             met;
endclass

// an accepted load, judged against the flips once its C2 has passed
class ewh_tag_lookup;
  int     core;
  int     port;
  set_t   set;
  longint accepted;
  bit     transactional;
endclass

// Tag flips through the backdoor, made by directed tests or at random. Each flip is polled every
// cycle, so the cycles in which it surely stood in its copy are known. A load accepted on port p
// whose C2 falls in those cycles surely met a flip in copy p of its set, and must have been
// answered LoadReplay in cycle t+4 with one report.
class ewh_tag_flips;
  ewh_env          env;
  ewh_tag_flip     flips           [$];
  ewh_tag_flip     watched         [$];
  ewh_tag_flip     by_set          [string][$];
  bit              used            [string];
  int unsigned     made            [Cores];
  int unsigned     attempts;
  int unsigned     sure_reports    [Cores];
  int unsigned     possible_reports[Cores];
  ewh_tag_lookup   lookups         [$];
  load_status_e    answers         [string];
  int              answer_latency  [string];
  bit              started;

  // Control-port operations under way on each set: snoops from acceptance to answer, fills from
  // request to CompAck or Cancel, and stores from acceptance until their buffer is seen empty.
  // Only these look up the control copy.
  ewh_tag_flip     control_live    [$];
  int              open_operations [Cores][set_t];
  longint          last_closed     [Cores][set_t];
  set_t            snoop_sets      [Cores][int];
  set_t            fill_sets       [Cores][int];
  set_t            store_sets      [Cores][2][$];
  longint          store_cycles    [Cores][2][$];
  int unsigned     control_busy    [Cores];
  // acceptance of the last load answered LoadReplay on each port
  longint          last_replay     [Cores][2];

  bit              trace;

  function new(ewh_env env);
    this.env = env;
    trace = $test$plusargs("tag_flip_trace");
  endfunction

  task start();
    if (started) return;
    started = 1;
    fork
      watch();
    join_none
  endtask

  task watch();
    while (!env.stopped) begin
      @(env.cycle_done);
      poll(env.cycle);
    end
  endtask

  function string way_key(int core, set_t set, way_t way);
    return $sformatf("%0d.%0d.%0d", core, set, way);
  endfunction

  function string set_key(int core, set_t set);
    return $sformatf("%0d.%0d", core, set);
  endfunction

  function string load_key(int core, int port, longint accepted);
    return $sformatf("%0d.%0d.%0d", core, port, accepted);
  endfunction

  // flips the bits of one copy of a way and watches it; null without a backdoor
  function ewh_tag_flip make(int core, tag_copy_e copy, set_t set, way_t way, line_addr_t line,
                             int bits[$]);
    ewh_tag_flip flip;
    if (env.backdoor == null) return null;
    foreach (bits[i]) void'(env.backdoor.flip_tag(core, copy, set, way, bits[i]));
    flip = record(core, copy, set, way, line, bits);
    return flip;
  endfunction

  // watches a flip that something else has made, the injection register for one
  function ewh_tag_flip record(int core, tag_copy_e copy, set_t set, way_t way, line_addr_t line,
                               int bits[$]);
    ewh_tag_flip flip = new();
    flip.core = core;
    flip.copy = copy;
    flip.set = set;
    flip.way = way;
    flip.line = line;
    flip.bits = bits;
    flip.made = env.cycle;
    flip.code = env.backdoor.tag_code(core, copy, set, way);
    flips.push_back(flip);
    watched.push_back(flip);
    by_set[set_key(core, set)].push_back(flip);
    if (trace)
      $display("cycle %0d: tag flip of core %0d copy %0d set %0d way %0d line %h bits %p", env.cycle,
               core, copy, set, way, line, bits);
    if (copy == CopyControl) control_live.push_back(flip);
    used[way_key(core, set, way)] = 1;
    made[core]++;
    return flip;
  endfunction

  function void poll(longint now);
    for (int i = watched.size() - 1; i >= 0; i--) begin
      ewh_tag_flip flip = watched[i];
      logic [TagCodeWidth-1:0] code;
      if (env.backdoor.way_state(flip.core, flip.set, flip.way) == MesiI) begin
        flip.invalidated = 1;
        flip.ended = now;
      end else begin
        code = env.backdoor.tag_code(flip.core, flip.copy, flip.set, flip.way);
        if (code == flip.code) continue;
        flip.ended = now;
        flip.final_code = code;
        flip.repaired = code == clean_tag_code(tag_of(flip.line));
      end
      watched.delete(i);
    end
    while (lookups.size() > 0 && lookups[0].accepted + 6 <= now) judge(lookups.pop_front());
    for (int c = 0; c < Cores; c++) track_operations(c, now);
    count_control(now);
  endfunction

  function void open_operation(int core, set_t set);
    if (open_operations[core].exists(set)) open_operations[core][set]++;
    else open_operations[core][set] = 1;
  endfunction

  function void close_operation(int core, set_t set, longint now);
    if (open_operations[core].exists(set) && open_operations[core][set] > 0)
      open_operations[core][set]--;
    last_closed[core][set] = now;
  endfunction

  function void track_operations(int core, longint now);
    virtual ewh_fabric_if fabric = env.home.vif[core];
    virtual ewh_core_if port = env.cores[core].vif;
    if (fabric.snp_valid && fabric.snp_ready) begin
      snoop_sets[core][int'(fabric.snp.id)] = set_of(fabric.snp.line);
      open_operation(core, set_of(fabric.snp.line));
    end
    if (fabric.req_valid && fabric.req_ready && fabric.req.op inside {ReqReadShared, ReqReadUnique})
    begin
      fill_sets[core][int'(fabric.req.txn)] = set_of(line_of(fabric.req.addr));
      open_operation(core, set_of(line_of(fabric.req.addr)));
    end
    if (fabric.rsp_out_valid && fabric.rsp_out_ready) begin
      int id = int'(fabric.rsp_out.id);
      if (fabric.rsp_out.op == RspCompAck && fill_sets[core].exists(id)) begin
        close_operation(core, fill_sets[core][id], now);
        fill_sets[core].delete(id);
      end else if (fabric.rsp_out.op != RspCompAck && snoop_sets[core].exists(id)) begin
        close_operation(core, snoop_sets[core][id], now);
        snoop_sets[core].delete(id);
      end
    end
    if (fabric.rsp_in_valid && fabric.rsp_in_ready && fabric.rsp_in.op == RspCancel &&
        fill_sets[core].exists(int'(fabric.rsp_in.txn))) begin
      close_operation(core, fill_sets[core][int'(fabric.rsp_in.txn)], now);
      fill_sets[core].delete(int'(fabric.rsp_in.txn));
    end
    if (port.store_req_valid && port.store_req_ready[port.store_req.thread]) begin
      store_sets[core][port.store_req.thread].push_back(set_of(line_of(port.store_req.addr)));
      store_cycles[core][port.store_req.thread].push_back(now);
      open_operation(core, set_of(line_of(port.store_req.addr)));
    end
    // the buffer shows a store from the cycle after its acceptance
    for (int t = 0; t < 2; t++)
    if (port.store_buffer_empty[t])
      while (store_sets[core][t].size() > 0 && store_cycles[core][t][0] + 2 <= now) begin
        void'(store_cycles[core][t].pop_front());
        close_operation(core, store_sets[core][t].pop_front(), now);
      end
  endfunction

  function bit set_busy(int core, set_t set, longint now);
    if (open_operations[core].exists(set) && open_operations[core][set] > 0) return 1;
    return last_closed[core].exists(set) && last_closed[core][set] + 2 >= now;
  endfunction

  // the control copy's reporter gives at most one report a cycle
  function void count_control(longint now);
    bit counted[Cores];
    for (int i = control_live.size() - 1; i >= 0; i--) begin
      ewh_tag_flip flip = control_live[i];
      if (flip.ended != Never && flip.ended + 2 < now) begin
        control_live.delete(i);
        continue;
      end
      if (!counted[flip.core] && set_busy(flip.core, flip.set, now)) begin
        counted[flip.core] = 1;
        control_busy[flip.core]++;
      end
    end
  endfunction

  // hooks of the core driver
  virtual function void load_accepted(int core, int port, ewh_op op, bit transactional,
                                     longint now);
    ewh_tag_lookup lookup;
    if (op.kind != OpLoad) return;
    lookup = new();
    lookup.core = core;
    lookup.port = port;
    lookup.set = set_of(line_of(op.addr));
    lookup.accepted = now;
    lookup.transactional = transactional;
    lookups.push_back(lookup);
  endfunction

  virtual function void load_answered(int core, int port, longint accepted,
                                     load_status_e status, int latency);
    string key = load_key(core, port, accepted);
    if (status == LoadReplay) last_replay[core][port] = accepted;
    answers[key] = status;
    answer_latency[key] = latency;
  endfunction

  // C1 reads the copy at accepted+1 and C2 decodes it at accepted+2, so a flip made two cycles
  // before the acceptance and still seen at accepted+4 stood through both
  function void judge(ewh_tag_lookup lookup);
    string key = load_key(lookup.core, lookup.port, lookup.accepted);
    string near = set_key(lookup.core, lookup.set);
    bit sure = 0, possible = 0;
    if (by_set.exists(near))
    foreach (by_set[near][i]) begin
      ewh_tag_flip flip = by_set[near][i];
      if (int'(flip.copy) != lookup.port) continue;
      if (flip.made + 2 <= lookup.accepted && flip.ended > lookup.accepted + 4) begin
        sure = 1;
        if (flip.first_met == Never) flip.first_met = lookup.accepted + 2;
        flip.last_met = lookup.accepted + 2;
        flip.met++;
      end
      if (flip.made <= lookup.accepted + 3 && flip.ended + 1 >= lookup.accepted) possible = 1;
    end
    if (possible) possible_reports[lookup.core]++;
    // a load of a thread in or leaving a transaction may be dropped before its lookup
    if (sure && (answers.exists(key) || !lookup.transactional)) begin
      sure_reports[lookup.core]++;
      if (answers.exists(key)) begin
        if (answers[key] != LoadReplay || answer_latency[key] != HitLatency)
          env.error($sformatf("core %0d tag flips", lookup.core), $sformatf(
                    "load accepted on port %0d in cycle %0d met a tag flip in its copy of set %0d and was answered %s after %0d cycles, expected LoadReplay after %0d",
                    lookup.port,
                    lookup.accepted,
                    lookup.set,
                    answers[key].name(),
                    answer_latency[key],
                    HitLatency
                    ));
      end else
        env.error($sformatf("core %0d tag flips", lookup.core), $sformatf(
                  "plain load accepted on port %0d in cycle %0d met a tag flip in its copy of set %0d and had no answer by cycle %0d",
                  lookup.port,
                  lookup.accepted,
                  lookup.set,
                  lookup.accepted + 6
                  ));
    end
    answers.delete(key);
    answer_latency.delete(key);
  endfunction

  // the refusal monitor takes a SnpRetry of a set with a control-copy flip as no refusal
  virtual function bit excuses_retry(int core, line_addr_t line, longint accepted,
                                    longint answered);
    string near = set_key(core, set_of(line));
    if (!by_set.exists(near)) return 0;
    foreach (by_set[near][i]) begin
      ewh_tag_flip flip = by_set[near][i];
      if (flip.copy == CopyControl && flip.made <= answered &&
          (flip.ended == Never || flip.ended + 2 >= accepted))
        return 1;
    end
    return 0;
  endfunction

  // random flips

  function line_addr_t pick_line(int core);
    ewh_tb_cfg cfg = env.cfg;
    int unsigned roll = $urandom_range(2);
    int agent = 2 * core + int'($urandom_range(1));
    if (roll == 0 && cfg.hot_lines.size() > 0)
      return cfg.hot_lines[$urandom_range(cfg.hot_lines.size()-1)];
    if (roll == 1 && cfg.shared_lines.size() > 0)
      return cfg.shared_lines[$urandom_range(cfg.shared_lines.size()-1)];
    return cfg.private_lines[agent][$urandom_range(cfg.private_lines[agent].size()-1)];
  endfunction

  // A way is flipped at most once in a run. A second error in a way whose scrub the queue still
  // remembers would retire the way, which is no part of this campaign.
  function void attempt();
    int core = int'($urandom_range(Cores - 1));
    tag_copy_e copy = tag_copy_e'($urandom_range(2));
    line_addr_t line = pick_line(core);
    int bits[$];
    way_t way;
    attempts++;
    if (!env.backdoor.find_way(core, line, way)) return;
    if (used.exists(way_key(core, set_of(line), way))) return;
    bits.push_back(int'($urandom_range(TagCodeWidth - 1)));
    void'(make(core, copy, set_of(line), way, line, bits));
  endfunction

  task run(int unsigned interval);
    if (env.backdoor == null) begin
      env.error("tag flips", "+tag_flip_rate given, but the testbench has no array backdoor");
      return;
    end
    start();
    while (!env.stopped) begin
      env.wait_cycles(interval);
      if (env.all_finished()) break;
      attempt();
    end
  endtask

  // ERR_TAG_CORRECTED of a run with single flips. Every load lookup that surely met a flip is
  // one report, which gives the lower bound. The upper bound adds every load lookup that may
  // have met one and, because the lookups of the control copy cannot be seen from outside, one
  // report for each cycle in which a control-copy flip may have stood while a snoop, fill or
  // store of its set was under way, with two cycles of margin after each.
  task check_counter(int core, logic [31:0] corrected, logic [31:0] status);
    int unsigned lower = sure_reports[core];
    int unsigned upper = possible_reports[core] + control_busy[core];
    string unit = $sformatf("core %0d errors", core);
    if (corrected < lower || corrected > upper)
      env.error(unit, $sformatf(
                "ERR_TAG_CORRECTED %0d after %0d tag flips, expected %0d to %0d",
                corrected,
                made[core],
                lower,
                upper
                ));
    if (lower > 0 && !status[0])
      env.error(unit, $sformatf("ERR_STATUS %h after %0d lookups met a tag flip", status, lower));
    foreach (flips[i])
    if (flips[i].core == core && flips[i].first_met != Never && flips[i].ended == Never)
      env.error(unit, $sformatf(
                "tag flip of copy %0d set %0d way %0d met by a lookup in cycle %0d still stands",
                flips[i].copy,
                flips[i].set,
                flips[i].way,
                flips[i].first_met
                ));
    $display(
        "figure: core %0d tag flips = %0d, lookups that surely met one = %0d, ERR_TAG_CORRECTED = %0d (bounds %0d to %0d)",
        core, made[core], lower, corrected, lower, upper);
  endtask

  function void summary();
    int unsigned total = 0, sure = 0, slow = 0;
    longint longest = -1;
    foreach (flips[i]) begin
      ewh_tag_flip flip = flips[i];
      if (flip.first_met == Never || !flip.repaired) continue;
      if (flip.ended - flip.first_met > longest) longest = flip.ended - flip.first_met;
      if (flip.ended - flip.first_met > 40 && slow++ < 8)
        $display(
            "slow tag scrub: core %0d copy %0d set %0d way %0d flipped in cycle %0d, met by %0d loads from cycle %0d to %0d, scrubbed in %0d",
            flip.core, flip.copy, flip.set, flip.way, flip.made, flip.met, flip.first_met,
            flip.last_met, flip.ended);
      // the flips of the core that stood when it was first met, one of which may have held the
      // kept entry
      if (slow <= 8)
        foreach (flips[j])
        if (flips[j] != flip && flips[j].core == flip.core && flips[j].made <= flip.first_met &&
            flips[j].ended >= flip.first_met - 20)
          $display(
              "  beside it: copy %0d set %0d way %0d flipped in cycle %0d, met by %0d loads from cycle %0d, ended in %0d %s",
              flips[j].copy, flips[j].set, flips[j].way, flips[j].made, flips[j].met,
              flips[j].first_met, flips[j].ended,
              flips[j].repaired ? "scrubbed" : flips[j].invalidated ? "invalid" : "rewritten");
    end
    for (int c = 0; c < Cores; c++) begin
      total += made[c];
      sure += sure_reports[c];
    end
    $display("figure: longest time from a lookup meeting a tag flip to its scrub = %0d cycles (no target)",
             longest);
    if (total == 0 || sure == 0)
      env.error("tag flips", $sformatf(
                "%0d tag flips and %0d lookups surely meeting one, so ERR_TAG_CORRECTED was not checked",
                total,
                sure
                ));
  endfunction
endclass

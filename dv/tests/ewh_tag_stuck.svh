// one tag bit stuck by the by-way backdoor, with the spans of cycles in which the control copy
// of its way held a tag error while the way was valid
class ewh_stuck_tag;
  int          core;
  tag_copy_e   copy;
  set_t        set;
  way_t        way;
  int          code_bit;
  bit          value;
  longint      made;
  longint      span_first   [$];
  longint      span_last    [$];
  longint      first_excused     = Never;
  longint      last_excused      = Never;
  longint      span_excused      = Never;
  int unsigned excused;
  bit          reported;

  function bit open();
    return span_last.size() > 0 && span_last[$] == Never;
  endfunction
endclass

// Stuck tag bits beside the flips of ewh_tag_flips. A snoop reads the control copy, and a
// lookup that finds a tag error in a valid way of its set is answered SnpRetry, so a SnpRetry is
// excused only while the control copy of a stuck way of the snoop's set holds an error and the
// way is valid. A stuck bit in a load port's copy leaves the control copy clean and excuses
// nothing. A stuck bit is met, scrubbed, met again and its way retired, so an error that the
// snoops keep meeting must end: a span still open RetryLimit cycles after the first SnpRetry it
// excused is an error.
class ewh_tag_stuck extends ewh_tag_flips;
  // Interface, section Scrubbing: rewrite by l+8+2 x ReserveWait for a tag taken from the control
  // copy, and the retire by l'+6+ReserveWait from the first lookup after the rewrite. The home
  // node resends a retried snoop after up to retry_delay_max cycles and the fabric latency. The
  // margin covers the data scrubs and retires of random runs and a full write-back buffer, which
  // the stated bound leaves out.
  localparam int RetryMargin = 400;

  ewh_stuck_tag stuck[$];
  longint unsigned stuck_excused;
  bit sampling;

  function new(ewh_env env);
    super.new(env);
  endfunction

  function int retry_limit();
    return 8 + 2 * int'(DefaultCfg.ReserveWait) + int'(env.cfg.retry_delay_max) +
        2 * int'(env.cfg.latency_max) + 6 + int'(DefaultCfg.ReserveWait) + RetryMargin;
  endfunction

  // a codeword whose check bits differ from those of its own tag has a nonzero syndrome
  function bit control_error(int core, set_t set, way_t way);
    logic [TagCodeWidth-1:0] code;
    if (way_backdoor.line_state(core, set, way) == MesiI) return 0;
    code = way_backdoor.tag_code(core, CopyControl, set, way);
    return code !== clean_tag_code(tag_t'(code));
  endfunction

  function ewh_stuck_tag stick(int core, tag_copy_e copy, set_t set, way_t way, int code_bit,
                               bit value);
    ewh_stuck_tag place = new();
    way_backdoor.stick_tag(core, copy, set, way, code_bit, value);
    place.core = core;
    place.copy = copy;
    place.set = set;
    place.way = way;
    place.code_bit = code_bit;
    place.value = value;
    place.made = env.cycle;
    stuck.push_back(place);
    sample_place(place, env.cycle);
    if (!sampling) begin
      sampling = 1;
      fork
        watch_stuck();
      join_none
    end
    return place;
  endfunction

  task watch_stuck();
    while (!env.stopped) begin
      @(env.cycle_done);
      foreach (stuck[i]) sample_place(stuck[i], env.cycle);
    end
  endtask

  function void sample_place(ewh_stuck_tag place, longint now);
    bit error = control_error(place.core, place.set, place.way);
    if (error && !place.open()) begin
      place.span_first.push_back(now);
      place.span_last.push_back(Never);
      place.span_excused = Never;
    end else if (!error && place.open()) place.span_last[$] = now - 1;
    if (place.open() && place.span_excused != Never && !place.reported &&
        now - place.span_excused > retry_limit()) begin
      place.reported = 1;
      env.error($sformatf("core %0d stuck tag", place.core), $sformatf(
                "control copy of set %0d way %0d still holds a tag error %0d cycles after the first SnpRetry it caused in cycle %0d, so the way was neither scrubbed nor retired",
                place.set,
                place.way,
                now - place.span_excused,
                place.span_excused
                ));
    end
  endfunction

  // the same margins as for a flip: the error stood at the answer, or ended at most two cycles
  // before the snoop was accepted
  virtual function bit excuses_retry(int core, line_addr_t line, longint accepted,
                                     longint answered);
    if (super.excuses_retry(core, line, accepted, answered)) return 1;
    foreach (stuck[i]) begin
      ewh_stuck_tag place = stuck[i];
      if (place.core != core || place.set != set_of(line)) continue;
      foreach (place.span_first[s])
      if (place.span_first[s] <= answered &&
          (place.span_last[s] == Never || place.span_last[s] + 2 >= accepted)) begin
        if (place.first_excused == Never) place.first_excused = answered;
        if (place.span_excused == Never && s == place.span_first.size() - 1)
          place.span_excused = answered;
        place.last_excused = answered;
        place.excused++;
        stuck_excused++;
        return 1;
      end
    end
    return 0;
  endfunction

  // every load acceptance of a set being watched, with its answer
  set_t         watched_set[int];
  longint       load_cycles         [Cores][LoadPorts][$];
  load_status_e load_status[string];

  function void watch_loads(int core, set_t set);
    watched_set[core] = set;
  endfunction

  virtual function void load_accepted(int core, int port, ewh_op op, bit transactional,
                                      longint now);
    super.load_accepted(core, port, op, transactional, now);
    if (op.kind == OpLoad && watched_set.exists(
            core
        ) && set_of(
            line_of(op.addr)
        ) == watched_set[core])
      load_cycles[core][port].push_back(now);
  endfunction

  virtual function void load_answered(int core, int port, longint accepted, load_status_e status,
                                      int latency);
    super.load_answered(core, port, accepted, status, latency);
    load_status[load_key(core, port, accepted)] = status;
  endfunction

  // LoadReplay, LoadOk or LoadError of the load accepted on the port in that cycle
  function bit answer_of(int core, int port, longint accepted, output load_status_e status);
    string key = load_key(core, port, accepted);
    status = LoadOk;
    if (!load_status.exists(key)) return 0;
    status = load_status[key];
    return 1;
  endfunction

  function void stuck_summary();
    foreach (stuck[i])
    $display(
        "figure: stuck tag bit %0d of core %0d copy %0d set %0d way %0d: %0d error spans, %0d SnpRetry excused from cycle %0d to %0d (no target)",
        stuck[i].code_bit,
        stuck[i].core,
        stuck[i].copy,
        stuck[i].set,
        stuck[i].way,
        stuck[i].span_first.size(),
        stuck[i].excused,
        stuck[i].first_excused == Never ? -1 : stuck[i].first_excused,
        stuck[i].last_excused == Never ? -1 : stuck[i].last_excused
    );
  endfunction
endclass

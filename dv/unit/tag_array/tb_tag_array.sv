module tb_tag_array;
  import ewh_pkg::*;

  localparam int unsigned NumSets = 128;
  localparam int unsigned NumWays = 8;
  localparam int unsigned LoadPorts = 2;
  localparam int unsigned Ports = 3;
  localparam int unsigned CtrlPort = 2;
  localparam int unsigned TagPool = 12;
  localparam int unsigned HotSets = 4;

  typedef logic [NumWays-1:0] ways_t;
  typedef logic [Threads-1:0] threads_t;

  // reference line: the tag is known once the testbench has written it, and flip holds the tag
  // bits that an injection inverted in the stored codeword
  typedef struct packed {
    logic     known;
    tag_t     tag;
    tag_t     flip;
    mesi_e    state;
    threads_t read;
    threads_t write;
    logic     check_error;
  } model_line_t;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic           [LoadPorts-1:0] load_lookup;
  set_t           [LoadPorts-1:0] load_set;
  tag_t           [LoadPorts-1:0] load_tag;
  lookup_result_t [LoadPorts-1:0] load_result;
  logic           [LoadPorts-1:0] load_read_set;
  thread_t        [LoadPorts-1:0] load_thread;
  logic           [LoadPorts-1:0] load_touch;
  logic                           ctrl_lookup;
  set_t                           ctrl_set;
  tag_t                           ctrl_tag;
  lookup_result_t                 ctrl_result;
  thread_t                        victim_thread;
  ways_t                          victim_mask;
  ways_t                          retired;
  tag_t           [  NumWays-1:0] ctrl_tags;
  ways_t                          ctrl_tags_lost;
  victim_t                        victim;
  threads_t                       candidate_write;
  state_update_t                  ctrl_update;
  threads_t                       commit;
  threads_t                       abort;
  threads_t                       write_release;
  ecc_inject_t                    inject;
  logic                           inject_done;
  ecc_report_t    [    Ports-1:0] tag_report;
  tag_pin_t                       pin;
  logic           [LoadPorts-1:0] scrub_steal;
  set_t                           scrub_set;
  logic                           scrub_quiet;
  way_t                           scrub_way;
  tag_t           [    Ports-1:0] scrub_tag;
  logic           [    Ports-1:0] scrub_lost;
  logic           [    Ports-1:0] scrub_present;

  ewh_tag_array u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .load_lookup_i    (load_lookup),
      .load_set_i       (load_set),
      .load_tag_i       (load_tag),
      .load_result_o    (load_result),
      .load_read_set_i  (load_read_set),
      .load_thread_i    (load_thread),
      .load_touch_i     (load_touch),
      .ctrl_lookup_i    (ctrl_lookup),
      .ctrl_set_i       (ctrl_set),
      .ctrl_tag_i       (ctrl_tag),
      .ctrl_result_o    (ctrl_result),
      .ctrl_tags_o      (ctrl_tags),
      .ctrl_tags_lost_o (ctrl_tags_lost),
      .pin_i            (pin),
      .victim_thread_i  (victim_thread),
      .victim_mask_i    (victim_mask),
      .retired_i        (retired),
      .victim_o         (victim),
      .candidate_write_o(candidate_write),
      .ctrl_update_i    (ctrl_update),
      .probe_set_i      ('0),
      .probe_way_i      ('0),
      .probe_o          (),
      .scrub_steal_i    (scrub_steal),
      .scrub_set_i      (scrub_set),
      .scrub_quiet_i    (scrub_quiet),
      .scrub_way_i      (scrub_way),
      .scrub_tag_o      (scrub_tag),
      .scrub_lost_o     (scrub_lost),
      .scrub_present_o  (scrub_present),
      .commit_i         (commit),
      .abort_i          (abort),
      .release_i        (write_release),
      .inject_i         (inject),
      .inject_done_o    (inject_done),
      .report_o         (tag_report)
  );

  // Every valid way was written with its check bits, so a copy reports only after an injection.
  // The armed request clears when it is applied, as the register does.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        if (tag_report[port].valid) begin
          if (reports_allowed) begin
            reports[port].push_back(tag_report[port]);
          end else begin
            fail($sformatf(
                 "copy %0d reports a tag error in set %0d way %0d, syndrome %h",
                 port,
                 tag_report[port].set,
                 tag_report[port].way,
                 tag_report[port].syndrome
                 ));
          end
        end
      end
      if (inject_done) begin
        if (!inject.valid || !ctrl_update.valid || !ctrl_update.tag_write) begin
          fail("injection done without an armed request and a tag write");
        end
        injections++;
        inject_applied = 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    if (inject_applied) begin
      inject.valid   = 1'b0;
      inject_applied = 1'b0;
    end
  end

  // reference state
  model_line_t    model                [  NumSets] [NumWays];
  model_line_t    model_next           [  NumSets] [NumWays];
  int unsigned    mru_way              [  NumSets];
  tag_pin_t       model_pin;
  bit             mru_valid            [  NumSets];
  tag_t           pool                 [  TagPool];
  set_t           hot                  [  HotSets];

  // lookups whose C1 was last cycle
  bit             pending              [    Ports];
  set_t           pending_set          [    Ports];

  // stimulus of the next cycle
  bit             plan_lookup          [    Ports];
  set_t           plan_set             [    Ports];
  tag_t           plan_tag             [    Ports];
  bit             plan_read            [LoadPorts];
  thread_t        plan_thread          [LoadPorts];
  bit             plan_touch           [LoadPorts];
  state_update_t  plan_update;
  threads_t       plan_commit;
  threads_t       plan_abort;
  threads_t       plan_release;
  ways_t          plan_mask;
  logic           [LoadPorts-1:0] plan_steal;
  logic           plan_quiet;
  ways_t          plan_retired;
  tag_pin_t       plan_pin;

  // what the last cycle showed, for directed checks
  lookup_result_t seen_result          [    Ports];
  victim_t        seen_victim;
  threads_t       seen_candidate_write;
  tag_t           seen_scrub_tag       [    Ports];
  logic           [Ports-1:0] seen_scrub_lost;
  logic           [Ports-1:0] seen_scrub_present;
  tag_t           seen_ctrl_tags       [  NumWays];

  int unsigned    errors;
  bit             reports_allowed;
  ecc_report_t    reports              [    Ports] [      $];
  int unsigned    injections;
  bit             inject_applied;
  int unsigned    cycles;
  int unsigned    passed;
  int unsigned    failed;
  int unsigned    hits_seen;
  int unsigned    victims_seen;
  int unsigned    retired_seen;
  int unsigned    tags_checked;
  int unsigned    fallbacks_seen;
  int unsigned    forwards_seen;
  int unsigned    pins_made;
  int unsigned    pins_hit;
  int unsigned    pins_kept;
  int unsigned    pins_dropped;

  function automatic bit owned(mesi_e state);
    return (state == MesiE) || (state == MesiM);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("cycle %0d: %s", cycles, what);
    end
  endtask

  task automatic clear_plan();
    for (int port = 0; port < Ports; port++) begin
      plan_lookup[port] = 1'b0;
      plan_set[port] = '0;
      plan_tag[port] = '0;
    end
    for (int port = 0; port < LoadPorts; port++) begin
      plan_read[port]   = 1'b0;
      plan_thread[port] = '0;
      plan_touch[port]  = 1'b0;
    end
    plan_update = '0;
    plan_commit = '0;
    plan_abort = '0;
    plan_release = '0;
    plan_mask = '1;
    plan_steal = '0;
    plan_quiet = 1'b0;
    plan_retired = '0;
    plan_pin = '0;
  endtask

  task automatic model_reset();
    for (int set = 0; set < NumSets; set++) begin
      for (int way = 0; way < NumWays; way++) begin
        model[set][way].state = MesiI;
        model[set][way].read  = '0;
        model[set][way].write = '0;
      end
      mru_valid[set] = 1'b0;
    end
    for (int port = 0; port < Ports; port++) begin
      pending[port] = 1'b0;
    end
    model_pin = '0;
  endtask

  // tag bits inverted by an armed tag injection
  function automatic tag_t injected_flip();
    tag_t flip;
    flip = '0;
    if (inject.valid && inject.tag) begin
      for (int unsigned index = 0; index < TagWidth; index++) begin
        if ((int'(inject.first) == index) || (inject.two && (int'(inject.second) == index))) begin
          flip[index] = 1'b1;
        end
      end
    end
    return flip;
  endfunction

  function automatic bit pinned_way(int unsigned port, set_t set, int unsigned way);
    return (port == CtrlPort) && model_pin.valid && (model_pin.set == set) &&
        (int'(model_pin.way) == way);
  endfunction

  // the tag that a way's compare sees, as stored or as pinned
  function automatic tag_t compared_tag(int unsigned port, set_t set, int unsigned way);
    if (pinned_way(port, set, way)) begin
      return model_pin.tag;
    end
    return model[set][way].tag ^ model[set][way].flip;
  endfunction

  // A hit is a valid line whose tag matches, with the state at the start of the cycle. The
  // control copy compares a pinned way under the pinned tag and does not count its check.
  function automatic lookup_result_t expect_lookup(int unsigned port, set_t set, tag_t tag,
                                                   output int unsigned hits);
    lookup_result_t result;
    result = '0;
    hits   = 0;
    for (int way = 0; way < NumWays; way++) begin
      if ((model[set][way].state != MesiI) && model[set][way].known &&
          (compared_tag(port, set, way) == tag)) begin
        hits++;
        result.hit   = 1'b1;
        result.way   = way_t'(way);
        result.state = model[set][way].state;
        result.read  = model[set][way].read;
        result.write = model[set][way].write;
      end
      if ((model[set][way].state != MesiI) && model[set][way].check_error &&
          !pinned_way(port, set, way)) begin
        result.tag_error = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic string show(lookup_result_t result);
    return $sformatf(
        "hit %0d way %0d state %0d read %b write %b",
        result.hit,
        result.way,
        result.state,
        result.read,
        result.write
    );
  endfunction

  // The candidates are the masked ways in service, or every way in service when the mask has
  // none left.
  task automatic check_victim(set_t set, ways_t fill_mask, ways_t retired_ways);
    ways_t       mask;
    ways_t       allowed;
    ways_t       free;
    threads_t    writers;
    int unsigned way;
    mask = fill_mask & ~retired_ways;
    if ((fill_mask != '0) && (mask == '0)) begin
      mask = ~retired_ways;
      fallbacks_seen++;
    end
    if ((retired_ways & fill_mask) != '0) begin
      retired_seen++;
    end
    allowed = '0;
    free = '0;
    writers = '0;
    for (int index = 0; index < NumWays; index++) begin
      allowed[index] = mask[index] && (model[set][index].write == '0);
      free[index] = allowed[index] && (model[set][index].state == MesiI);
      if (mask[index]) begin
        writers = writers | model[set][index].write;
      end
    end
    if (candidate_write != writers) begin
      fail($sformatf(
           "candidate ways %b hold W of threads %b, reported %b", mask, writers, candidate_write));
    end
    if (victim.valid != (allowed != '0)) begin
      fail($sformatf("victim valid %0d, evictable ways %b", victim.valid, allowed));
      return;
    end
    if (!victim.valid) begin
      return;
    end
    victims_seen++;
    way = int'(victim.way);
    if (!allowed[way]) begin
      fail($sformatf("victim way %0d not evictable (%b)", way, allowed));
    end
    if (retired_ways[way]) begin
      fail($sformatf("victim way %0d is retired (%b)", way, retired_ways));
    end
    if ((free != '0) && (model[set][way].state != MesiI)) begin
      fail($sformatf("victim way %0d is valid while ways %b are free", way, free));
    end
    if ((free == '0) && mru_valid[set] && allowed[mru_way[set]] && ($countones(
            allowed
        ) > 1) && (way == mru_way[set])) begin
      fail($sformatf("victim way %0d was the last way touched in set %0d", way, set));
    end
    if (victim.state != model[set][way].state) begin
      fail($sformatf("victim state %0d, expected %0d", victim.state, model[set][way].state));
    end
    if (victim.read != model[set][way].read) begin
      fail($sformatf("victim read %b, expected %b", victim.read, model[set][way].read));
    end
    if ((model[set][way].state != MesiI) && (victim.tag != compared_tag(CtrlPort, set, way))) begin
      fail($sformatf("victim tag %h, expected %h", victim.tag, compared_tag(CtrlPort, set, way)));
    end
  endtask

  // one clock: drive the plan, check the C2 outputs against the model, advance the model
  task automatic run_cycle();
    tag_pin_t       pin_next;
    lookup_result_t expected   [  Ports];
    lookup_result_t actual     [  Ports];
    int unsigned    hits;
    bit             collide;
    int unsigned    touched_way[NumSets];
    int unsigned    touch_count[NumSets];
    bit             touch_mixed[NumSets];
    set_t           set;
    int unsigned    way;

    @(negedge clk);
    for (int port = 0; port < LoadPorts; port++) begin
      load_lookup[port] = plan_lookup[port];
      load_set[port] = plan_set[port];
      load_tag[port] = plan_tag[port];
      load_thread[port] = plan_thread[port];
    end
    ctrl_lookup = plan_lookup[CtrlPort];
    ctrl_set = plan_set[CtrlPort];
    ctrl_tag = plan_tag[CtrlPort];
    ctrl_update = plan_update;
    pin = plan_pin;
    scrub_steal = plan_steal;
    scrub_quiet = plan_quiet;
    commit = plan_commit;
    abort = plan_abort;
    write_release = plan_release;
    victim_mask = plan_mask;
    retired = plan_retired;
    victim_thread = thread_t'($urandom_range(0, 1));

    for (int port = 0; port < Ports; port++) begin
      expected[port] = '0;
      if (pending[port]) begin
        expected[port] = expect_lookup(port, pending_set[port], plan_tag[port], hits);
        if (hits > 1) begin
          fail($sformatf("testbench made a set with %0d copies of one tag", hits));
        end
      end
    end

    // the testbench plays the load pipe: R only on a hit that no control update meets
    for (int port = 0; port < LoadPorts; port++) begin
      collide = plan_update.valid && (plan_update.set == pending_set[port]) &&
          (plan_update.way == expected[port].way);
      load_read_set[port] = plan_read[port] && expected[port].hit && !collide;
      load_touch[port] = plan_touch[port] && expected[port].hit;
    end

    #1;
    actual[0] = load_result[0];
    actual[1] = load_result[1];
    actual[CtrlPort] = ctrl_result;
    for (int port = 0; port < Ports; port++) begin
      seen_result[port] = actual[port];
      if (pending[port] && (actual[port].tag_error != expected[port].tag_error)) begin
        fail($sformatf(
             "port %0d set %0d: tag error %0d, expected %0d",
             port,
             pending_set[port],
             actual[port].tag_error,
             expected[port].tag_error
             ));
      end
      if (actual[port].hit != expected[port].hit) begin
        fail($sformatf(
             "port %0d set %0d: %s, expected %s",
             port,
             pending_set[port],
             show(
                 actual[port]
             ),
             show(
                 expected[port]
             )
             ));
      end else if (expected[port].hit && (actual[port] != expected[port])) begin
        fail($sformatf(
             "port %0d set %0d: %s, expected %s",
             port,
             pending_set[port],
             show(
                 actual[port]
             ),
             show(
                 expected[port]
             )
             ));
      end
      if (expected[port].hit) begin
        hits_seen++;
        if (pinned_way(port, pending_set[port], int'(expected[port].way))) begin
          pins_hit++;
        end
      end
    end
    seen_victim = victim;
    seen_candidate_write = candidate_write;
    for (int port = 0; port < Ports; port++) begin
      seen_scrub_tag[port] = scrub_tag[port];
    end
    seen_scrub_lost = scrub_lost;
    seen_scrub_present = scrub_present;
    for (int index = 0; index < NumWays; index++) begin
      seen_ctrl_tags[index] = ctrl_tags[index];
    end
    if (pending[CtrlPort]) begin
      check_victim(pending_set[CtrlPort], plan_mask, plan_retired);
      // the corrected control-copy tag of every way written without an injected flip
      for (int index = 0; index < NumWays; index++) begin
        set = pending_set[CtrlPort];
        if (model[set][index].known && !model[set][index].check_error) begin
          tags_checked++;
          if ((ctrl_tags[index] != model[set][index].tag) || ctrl_tags_lost[index]) begin
            fail($sformatf("set %0d way %0d: corrected tag %h lost %0d, expected %h", set,
                           index, ctrl_tags[index], ctrl_tags_lost[index],
                           model[set][index].tag));
          end
        end
      end
    end else if (victim.valid || (candidate_write != '0)) begin
      fail("victim or candidate writers without a control lookup");
    end

    // model next state: update, load read sets, then flash
    model_next = model;
    if (plan_update.valid) begin
      set = plan_update.set;
      way = int'(plan_update.way);
      if (plan_update.tag_write) begin
        model_next[set][way].known = 1'b1;
        model_next[set][way].tag   = plan_update.tag;
        model_next[set][way].flip  = injected_flip();
        model_next[set][way].check_error = inject.valid && inject.tag;
      end
      if (plan_update.state_write) begin
        model_next[set][way].state = plan_update.state;
      end
      model_next[set][way].read = (model_next[set][way].read & ~plan_update.read_clear) |
          plan_update.read_set;
      model_next[set][way].write = (model_next[set][way].write & ~plan_update.write_clear) |
          plan_update.write_set;
    end
    for (int port = 0; port < LoadPorts; port++) begin
      if (load_read_set[port] && !expected[port].tag_error) begin
        set = pending_set[port];
        way = int'(expected[port].way);
        model_next[set][way].read[plan_thread[port]] = 1'b1;
      end
    end
    for (int index = 0; index < NumSets; index++) begin
      for (int slot = 0; slot < NumWays; slot++) begin
        model_next[index][slot].read = model_next[index][slot].read & ~(plan_commit | plan_abort);
        if ((model_next[index][slot].write & plan_abort) != '0) begin
          model_next[index][slot].state = MesiI;
        end
        model_next[index][slot].write = model_next[index][slot].write &
            ~(plan_abort | plan_release);
      end
      touch_count[index] = 0;
      touch_mixed[index] = 1'b0;
      touched_way[index] = 0;
    end

    // A new pin replaces the old one. A pin lasts while its way holds its thread's W bit and no
    // install writes the way, and it stays through a tag write without a state write.
    pin_next = plan_pin.valid ? plan_pin : model_pin;
    if (plan_pin.valid) begin
      pins_made++;
    end
    if (pin_next.valid) begin
      set = pin_next.set;
      way = int'(pin_next.way);
      if (!model_next[set][way].write[pin_next.thread]) begin
        pin_next = '0;
        pins_dropped++;
      end else if (plan_update.valid && plan_update.tag_write && (plan_update.set == set) &&
                   (int'(plan_update.way) == way)) begin
        if (plan_update.state_write) begin
          pin_next = '0;
          pins_dropped++;
        end else begin
          pins_kept++;
        end
      end
    end

    // most recent touch per set, unless two different ways were touched in one cycle
    for (int port = 0; port < Ports; port++) begin
      bit touched;
      set_t touch_set;
      int unsigned touch_way;
      touched   = 1'b0;
      touch_set = '0;
      touch_way = 0;
      if ((port < LoadPorts) && load_touch[port] && !expected[port].tag_error) begin
        touched   = 1'b1;
        touch_set = pending_set[port];
        touch_way = int'(expected[port].way);
      end
      if ((port == CtrlPort) && plan_update.valid && plan_update.touch) begin
        touched   = 1'b1;
        touch_set = plan_update.set;
        touch_way = int'(plan_update.way);
      end
      if (touched) begin
        if ((touch_count[touch_set] != 0) && (touched_way[touch_set] != touch_way)) begin
          touch_mixed[touch_set] = 1'b1;
        end
        touch_count[touch_set]++;
        touched_way[touch_set] = touch_way;
      end
    end

    @(posedge clk);
    cycles++;
    model = model_next;
    model_pin = pin_next;
    for (int index = 0; index < NumSets; index++) begin
      if (touch_count[index] != 0) begin
        mru_valid[index] = !touch_mixed[index];
        mru_way[index]   = touched_way[index];
      end
    end
    for (int port = 0; port < Ports; port++) begin
      pending[port] = plan_lookup[port];
      pending_set[port] = plan_set[port];
    end
    clear_plan();
  endtask

  // the units around the array are reset too, so its inputs go idle
  task automatic reset_dut(int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    load_lookup = '0;
    load_read_set = '0;
    load_touch = '0;
    ctrl_lookup = 1'b0;
    ctrl_update = '0;
    pin = '0;
    commit = '0;
    abort = '0;
    write_release = '0;
    clear_plan();
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  // stimulus helpers
  function automatic set_t pick_set(bit wide);
    if (wide || ($urandom_range(0, 9) == 0)) begin
      return set_t'($urandom_range(0, NumSets - 1));
    end
    return hot[$urandom_range(0, HotSets-1)];
  endfunction

  function automatic tag_t pick_lookup_tag(set_t set);
    int unsigned way;
    if ($urandom_range(0, 9) < 7) begin
      way = $urandom_range(0, NumWays - 1);
      if (model[set][way].known) begin
        return model[set][way].tag;
      end
    end
    return pool[$urandom_range(0, TagPool-1)];
  endfunction

  // a tag that no other valid way of the set holds
  function automatic tag_t pick_install_tag(set_t set, int unsigned way);
    tag_t candidate;
    bit   clash;
    for (int attempt = 0; attempt < 64; attempt++) begin
      candidate = pool[$urandom_range(0, TagPool-1)];
      clash = 1'b0;
      for (int other = 0; other < NumWays; other++) begin
        if ((other != way) && (model[set][other].state != MesiI) &&
            (model[set][other].tag == candidate)) begin
          clash = 1'b1;
        end
      end
      if (!clash) begin
        return candidate;
      end
    end
    return tag_t'({$urandom, $urandom});
  endfunction

  function automatic mesi_e pick_state(bit allow_invalid);
    int unsigned pick;
    pick = allow_invalid ? $urandom_range(0, 3) : $urandom_range(1, 3);
    return mesi_e'(pick);
  endfunction

  // a legal control update: unique valid tags per set, W only on E or M, never W of both threads
  function automatic state_update_t random_update(set_t set);
    state_update_t update;
    model_line_t   line;
    threads_t      write_after;
    mesi_e         state_after;
    int unsigned   way;
    int unsigned   kind;
    update = '0;
    update.valid = 1'b1;
    update.set = set;
    way = $urandom_range(0, NumWays - 1);
    update.way = way_t'(way);
    line = model[set][way];
    kind = $urandom_range(0, 9);
    if (kind < 3) begin
      update.tag_write = 1'b1;
      update.tag = pick_install_tag(set, way);
      update.state_write = 1'b1;
      update.state = pick_state(1'b0);
      update.read_clear = '1;
      update.write_clear = '1;
      update.read_set = ($urandom_range(0, 2) == 0) ? threads_t'($urandom_range(1, 3)) : '0;
      if ($urandom_range(0, 2) == 0) begin
        update.write_set = threads_t'(1) << $urandom_range(0, 1);
      end
    end else if (kind < 5) begin
      update.state_write = 1'b1;
      update.state = (line.state == MesiI) ? MesiI : pick_state(1'b1);
      update.read_clear = threads_t'($urandom_range(0, 3));
    end else if (kind < 8) begin
      update.read_set = threads_t'($urandom_range(0, 3));
      update.read_clear = threads_t'($urandom_range(0, 3));
      update.write_clear = threads_t'($urandom_range(0, 3));
      if ($urandom_range(0, 1) == 0) begin
        update.write_set = threads_t'(1) << $urandom_range(0, 1);
      end
    end else if (kind == 8) begin
      update.state_write = 1'b1;
      update.state = MesiI;
      update.write_clear = '1;
      update.read_clear = threads_t'($urandom_range(0, 3));
    end else if (line.state == MesiI) begin
      update.tag_write = 1'b1;
      update.tag = pool[$urandom_range(0, TagPool-1)];
    end

    // repair the W bits so that the invariants hold after the update
    state_after = update.state_write ? update.state : line.state;
    write_after = (line.write & ~update.write_clear) | update.write_set;
    if ($countones(write_after) > 1) begin
      update.write_set = '0;
      write_after = line.write & ~update.write_clear;
    end
    if ((write_after != '0) && !owned(state_after)) begin
      update.write_set   = '0;
      update.write_clear = '1;
    end
    update.touch = ($urandom_range(0, 1) == 0);
    return update;
  endfunction

  task automatic plan_random(bit wide);
    for (int port = 0; port < Ports; port++) begin
      plan_lookup[port] = ($urandom_range(0, 9) < 8);
      plan_set[port] = pick_set(wide);
      if (pending[port]) begin
        plan_tag[port] = pick_lookup_tag(pending_set[port]);
      end
    end
    for (int port = 0; port < LoadPorts; port++) begin
      plan_read[port]   = ($urandom_range(0, 1) == 0);
      plan_thread[port] = thread_t'($urandom_range(0, 1));
      plan_touch[port]  = ($urandom_range(0, 1) == 0);
    end
    if ($urandom_range(0, 9) < 6) begin
      plan_update = random_update(pick_set(wide));
    end
    for (int thread = 0; thread < Threads; thread++) begin
      plan_commit[thread]  = ($urandom_range(0, 99) < 2);
      plan_abort[thread]   = ($urandom_range(0, 99) < 2);
      plan_release[thread] = ($urandom_range(0, 99) < 2);
    end
    plan_mask = ($urandom_range(0, 1) == 0) ? '1 : ways_t'($urandom_range(1, 255));
    // now and then a pin of a way with a W bit, as a retire pass gives it
    if ($urandom_range(0, 9) == 0) begin
      set_t        set;
      int unsigned way;
      int unsigned count;
      set = pick_set(wide);
      count = 0;
      for (int index = 0; index < NumWays; index++) begin
        if ((model[set][index].state != MesiI) && (model[set][index].write != '0)) begin
          count++;
          if ($urandom_range(1, count) == 1) begin
            way = index;
          end
        end
      end
      if (count != 0) begin
        plan_pin = '{
            valid: 1'b1,
            thread: thread_t'(model[set][way].write[1]),
            set: set,
            way: way_t'(way),
            tag: model[set][way].tag
        };
      end
    end
    // retired ways, never all eight of a set
    plan_retired = ($urandom_range(0, 3) != 0) ? '0 : ways_t'($urandom_range(0, 254));
  endtask

  task automatic install(set_t set, int unsigned way, tag_t tag, mesi_e state);
    plan_update = '0;
    plan_update.valid = 1'b1;
    plan_update.set = set;
    plan_update.way = way_t'(way);
    plan_update.tag_write = 1'b1;
    plan_update.tag = tag;
    plan_update.state_write = 1'b1;
    plan_update.state = state;
    plan_update.read_clear = '1;
    plan_update.write_clear = '1;
    run_cycle();
  endtask

  task automatic bits_update(set_t set, int unsigned way, threads_t read_set, threads_t write_set);
    plan_update = '0;
    plan_update.valid = 1'b1;
    plan_update.set = set;
    plan_update.way = way_t'(way);
    plan_update.read_set = read_set;
    plan_update.write_set = write_set;
    run_cycle();
  endtask

  task automatic touch_way(set_t set, int unsigned way);
    plan_update = '0;
    plan_update.valid = 1'b1;
    plan_update.set = set;
    plan_update.way = way_t'(way);
    plan_update.touch = 1'b1;
    run_cycle();
  endtask

  // issue a lookup on one port, then present the tag in its C2
  task automatic lookup(int unsigned port, set_t set, tag_t tag);
    plan_lookup[port] = 1'b1;
    plan_set[port] = set;
    run_cycle();
    plan_tag[port] = tag;
    run_cycle();
  endtask

  task automatic idle(int unsigned count);
    repeat (count) run_cycle();
  endtask

  task automatic fill_set(set_t set, mesi_e state);
    for (int way = 0; way < NumWays; way++) begin
      install(set, way, pool[way], state);
    end
  endtask

  task automatic finish_test(string name, int unsigned start_errors_count);
    if (errors == start_errors_count) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - start_errors_count);
    end
  endtask

  // directed tests
  task automatic test_reset_state();
    int unsigned start_errors;
    start_errors = errors;
    for (int set = 0; set < NumSets; set++) begin
      for (int port = 0; port < Ports; port++) begin
        plan_lookup[port] = 1'b1;
        plan_set[port] = set_t'(set);
        if (pending[port]) begin
          plan_tag[port] = tag_t'({$urandom, $urandom});
        end
      end
      run_cycle();
      for (int port = 0; port < Ports; port++) begin
        if ((set > 0) && seen_result[port].hit) begin
          fail($sformatf("set %0d hits after reset on port %0d", set - 1, port));
        end
      end
      if ((set > 0) && (!seen_victim.valid || (seen_victim.state != MesiI))) begin
        fail($sformatf("set %0d has no free victim after reset", set - 1));
      end
    end
    idle(2);
    finish_test("reset_state", start_errors);
  endtask

  task automatic test_tag_forwarding();
    int unsigned start_errors;
    set_t        set;
    start_errors = errors;
    set = hot[0];
    install(set, 3, pool[5], MesiS);
    idle(1);

    // C1 of every port in the cycle of the tag write
    plan_update = '0;
    plan_update.valid = 1'b1;
    plan_update.set = set;
    plan_update.way = 3'd3;
    plan_update.tag_write = 1'b1;
    plan_update.tag = pool[6];
    plan_update.state_write = 1'b1;
    plan_update.state = MesiE;
    plan_update.read_clear = '1;
    plan_update.write_clear = '1;
    for (int port = 0; port < Ports; port++) begin
      plan_lookup[port] = 1'b1;
      plan_set[port] = set;
    end
    run_cycle();
    for (int port = 0; port < Ports; port++) begin
      plan_tag[port] = pool[6];
    end
    run_cycle();
    for (int port = 0; port < Ports; port++) begin
      if (!seen_result[port].hit || (seen_result[port].way != 3'd3) ||
          (seen_result[port].state != MesiE)) begin
        fail($sformatf("port %0d missed a tag written in its C1 cycle", port));
      end else begin
        forwards_seen++;
      end
    end

    // C2 in the cycle of the write still sees the old line
    for (int port = 0; port < Ports; port++) begin
      plan_lookup[port] = 1'b1;
      plan_set[port] = set;
    end
    run_cycle();
    plan_update = '0;
    plan_update.valid = 1'b1;
    plan_update.set = set;
    plan_update.way = 3'd3;
    plan_update.tag_write = 1'b1;
    plan_update.tag = pool[7];
    plan_update.state_write = 1'b1;
    plan_update.state = MesiS;
    plan_update.read_clear = '1;
    plan_update.write_clear = '1;
    for (int port = 0; port < Ports; port++) begin
      plan_tag[port] = pool[6];
    end
    run_cycle();
    for (int port = 0; port < Ports; port++) begin
      if (!seen_result[port].hit || (seen_result[port].state != MesiE)) begin
        fail($sformatf("port %0d saw a tag write of its own C2 cycle", port));
      end
    end
    lookup(0, set, pool[7]);
    if (!seen_result[0].hit || (seen_result[0].state != MesiS)) begin
      fail("the second tag write did not land");
    end
    idle(2);
    finish_test("tag_forwarding", start_errors);
  endtask

  // Check-bit flips leave the tag intact, so the lookups hit as the model expects and the
  // syndrome is the flipped check bits themselves.
  task automatic check_reports(string what, set_t set, int unsigned way, tag_t tag,
                               logic [TagCheckWidth-1:0] syndrome, logic uncorrectable);
    reports_allowed = 1'b1;
    for (int port = 0; port < Ports; port++) begin
      reports[port].delete();
      plan_lookup[port] = 1'b1;
      plan_set[port] = set;
    end
    run_cycle();
    for (int port = 0; port < Ports; port++) begin
      plan_tag[port] = tag;
    end
    run_cycle();
    for (int port = 0; port < Ports; port++) begin
      if (!seen_result[port].hit || (seen_result[port].way != way_t'(way))) begin
        fail($sformatf("%s: port %0d missed the injected way", what, port));
      end
    end
    idle(2);
    reports_allowed = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      if (syndrome == '0) begin
        if (reports[port].size() != 0) fail($sformatf("%s: copy %0d reports", what, port));
        continue;
      end
      if (reports[port].size() != 1) begin
        fail($sformatf("%s: copy %0d made %0d reports", what, port, reports[port].size()));
        continue;
      end
      if (!reports[port][0].tag || (reports[port][0].copy != tag_copy_e'(port)) ||
          (reports[port][0].set != set) || (reports[port][0].way != way_t'(way)) ||
          (reports[port][0].syndrome != MaxCheckWidth'(syndrome)) ||
          (reports[port][0].uncorrectable != uncorrectable) || !reports[port][0].line_known ||
          (reports[port][0].line != {tag, set})) begin
        fail($sformatf(
             "%s: copy %0d report way %0d syndrome %h uncorrectable %b line %h",
             what,
             port,
             reports[port][0].way,
             reports[port][0].syndrome,
             reports[port][0].uncorrectable,
             reports[port][0].line
             ));
      end
    end
  endtask

  task automatic test_inject_check_bits();
    int unsigned start_errors;
    int unsigned start_injections;
    set_t        set;
    start_errors = errors;
    start_injections = injections;
    set = hot[2];

    inject = '{
        valid: 1'b1,
        tag: 1'b1,
        two: 1'b0,
        first: CodeBitWidth'(TagWidth + 2),
        second: '0
    };
    install(set, 5, pool[8], MesiE);
    idle(1);
    check_reports("single", set, 5, pool[8], 7'b000_0100, 1'b0);

    inject = '{
        valid: 1'b1,
        tag: 1'b1,
        two: 1'b1,
        first: CodeBitWidth'(TagWidth),
        second: CodeBitWidth'(TagWidth + 6)
    };
    install(set, 5, pool[8], MesiE);
    idle(1);
    check_reports("double", set, 5, pool[8], 7'b100_0001, 1'b1);

    // a data request leaves the tags alone, and a clean write repairs the way
    inject = '{valid: 1'b1, tag: 1'b0, two: 1'b0, first: CodeBitWidth'(TagWidth), second: '0};
    install(set, 5, pool[8], MesiE);
    idle(1);
    check_reports("clean", set, 5, pool[8], '0, 1'b0);
    inject = '0;
    if (injections - start_injections != 2) begin
      fail($sformatf("%0d injections applied, expected 2", injections - start_injections));
    end
    finish_test("inject_check_bits", start_errors);
  endtask

  task automatic test_abort_same_cycle();
    int unsigned start_errors;
    set_t        set;
    start_errors = errors;
    set = hot[1];
    install(set, 0, pool[0], MesiE);
    install(set, 1, pool[1], MesiM);
    install(set, 2, pool[2], MesiE);
    bits_update(set, 1, 2'b00, 2'b01);
    bits_update(set, 2, 2'b01, 2'b10);

    // W set by the update of the abort cycle is covered by the abort
    plan_update = '0;
    plan_update.valid = 1'b1;
    plan_update.set = set;
    plan_update.way = 3'd0;
    plan_update.write_set = 2'b01;
    plan_abort = 2'b01;
    run_cycle();
    lookup(CtrlPort, set, pool[0]);
    if (seen_result[CtrlPort].hit) begin
      fail("a line whose W was set in the abort cycle survived the abort");
    end
    lookup(CtrlPort, set, pool[1]);
    if (seen_result[CtrlPort].hit) begin
      fail("a write-set line survived the abort of its thread");
    end
    lookup(CtrlPort, set, pool[2]);
    if (!seen_result[CtrlPort].hit || (seen_result[CtrlPort].write != 2'b10) ||
        (seen_result[CtrlPort].read != 2'b00)) begin
      fail("the abort of thread 0 changed the other thread's W bit or kept its own R bit");
    end
    idle(2);
    finish_test("abort_same_cycle", start_errors);
  endtask

  task automatic test_commit_release();
    int unsigned start_errors;
    set_t        set;
    start_errors = errors;
    set = hot[2];
    install(set, 4, pool[3], MesiE);
    install(set, 5, pool[4], MesiS);
    bits_update(set, 4, 2'b11, 2'b10);
    bits_update(set, 5, 2'b11, 2'b00);
    plan_commit = 2'b10;
    run_cycle();
    lookup(1, set, pool[3]);
    if (!seen_result[1].hit || (seen_result[1].read != 2'b01) ||
        (seen_result[1].write != 2'b10)) begin
      fail($sformatf("commit of thread 1 left %s", show(seen_result[1])));
    end
    plan_release = 2'b10;
    run_cycle();
    lookup(1, set, pool[3]);
    if (!seen_result[1].hit || (seen_result[1].write != 2'b00) ||
        (seen_result[1].state != MesiE)) begin
      fail($sformatf("release of thread 1 left %s", show(seen_result[1])));
    end
    lookup(0, set, pool[4]);
    if (!seen_result[0].hit || (seen_result[0].read != 2'b01)) begin
      fail($sformatf("commit of thread 1 left %s on the other line", show(seen_result[0])));
    end
    idle(2);
    finish_test("commit_release", start_errors);
  endtask

  task automatic test_victim_choice();
    int unsigned start_errors;
    set_t        set;
    start_errors = errors;
    set = hot[3];
    fill_set(set, MesiE);

    // write-set lines and masked ways are never chosen
    for (int way = 0; way < NumWays; way++) begin
      if (way != 6) begin
        bits_update(set, way, 2'b00, (way % 2 == 0) ? 2'b01 : 2'b10);
      end
    end
    lookup(CtrlPort, set, pool[0]);
    if (!seen_victim.valid || (seen_victim.way != 3'd6)) begin
      fail("the only line without W was not the victim");
    end
    plan_mask = 8'hBF;
    plan_lookup[CtrlPort] = 1'b1;
    plan_set[CtrlPort] = set;
    run_cycle();
    plan_mask = 8'hBF;
    run_cycle();
    if (seen_victim.valid) begin
      fail("a victim was offered with every allowed way in the write set");
    end
    if (seen_candidate_write != 2'b11) begin
      fail("both threads hold W in the candidate ways, but were not both reported");
    end

    // only the threads with W in the candidate ways are reported
    plan_mask = 8'h15;
    plan_lookup[CtrlPort] = 1'b1;
    plan_set[CtrlPort] = set;
    run_cycle();
    plan_mask = 8'h15;
    run_cycle();
    if (seen_victim.valid || (seen_candidate_write != 2'b01)) begin
      fail($sformatf(
           "even ways of thread 0 gave victim %0d and writers %b",
           seen_victim.valid,
           seen_candidate_write
           ));
    end

    // a free way wins over the PLRU order
    plan_release = 2'b11;
    run_cycle();
    plan_update = '0;
    plan_update.valid = 1'b1;
    plan_update.set = set;
    plan_update.way = 3'd2;
    plan_update.state_write = 1'b1;
    plan_update.state = MesiI;
    run_cycle();
    for (int way = 0; way < NumWays; way++) begin
      touch_way(set, way);
    end
    lookup(CtrlPort, set, pool[0]);
    if (!seen_victim.valid || (seen_victim.way != 3'd2) || (seen_victim.state != MesiI)) begin
      fail("the free way was not the victim");
    end
    plan_mask = 8'hFB;
    plan_lookup[CtrlPort] = 1'b1;
    plan_set[CtrlPort] = set;
    run_cycle();
    plan_mask = 8'hFB;
    run_cycle();
    if (!seen_victim.valid || (seen_victim.way == 3'd2) || (seen_victim.tag != pool[int'(seen_victim.way)])) begin
      fail("a masked free way was chosen or the victim tag is wrong");
    end
    idle(2);
    finish_test("victim_choice", start_errors);
  endtask

  // after touching every way once in order, a tree PLRU points at the first one
  task automatic test_plru_order();
    int unsigned start_errors;
    set_t        set;
    start_errors = errors;
    set = set_t'(77);
    fill_set(set, MesiS);
    for (int way = 0; way < NumWays; way++) begin
      touch_way(set, way);
    end
    lookup(CtrlPort, set, pool[0]);
    if (seen_victim.way != 3'd0) begin
      fail($sformatf("victim %0d after touching ways 0 to 7", seen_victim.way));
    end
    for (int way = NumWays - 1; way >= 0; way--) begin
      touch_way(set, way);
    end
    lookup(CtrlPort, set, pool[0]);
    if (seen_victim.way != 3'd7) begin
      fail($sformatf("victim %0d after touching ways 7 to 0", seen_victim.way));
    end

    // the last touch lands in the C1 cycle of the victim lookup, through a load hit on the way
    // that the earlier touches left least recent
    for (int way = 1; way < NumWays; way++) begin
      touch_way(set, way);
    end
    plan_lookup[0] = 1'b1;
    plan_set[0] = set;
    run_cycle();
    plan_tag[0] = pool[0];
    plan_touch[0] = 1'b1;
    plan_lookup[CtrlPort] = 1'b1;
    plan_set[CtrlPort] = set;
    run_cycle();
    run_cycle();
    if (!seen_victim.valid || (seen_victim.way == 3'd0)) begin
      fail("the way touched in the lookup cycle was chosen as victim");
    end
    idle(2);
    finish_test("plru_order", start_errors);
  endtask

  // R set by a load hit in the C1 cycle of another port's lookup is seen in its C2
  task automatic test_read_set_live();
    int unsigned start_errors;
    set_t        set;
    start_errors = errors;
    set = set_t'(90);
    install(set, 5, pool[9], MesiS);
    plan_lookup[1] = 1'b1;
    plan_set[1] = set;
    run_cycle();
    plan_tag[1] = pool[9];
    plan_read[1] = 1'b1;
    plan_thread[1] = 1'b1;
    plan_lookup[0] = 1'b1;
    plan_set[0] = set;
    plan_lookup[CtrlPort] = 1'b1;
    plan_set[CtrlPort] = set;
    run_cycle();
    if (!seen_result[1].hit) begin
      fail("load port 1 missed");
    end
    plan_tag[0] = pool[9];
    plan_tag[CtrlPort] = pool[9];
    run_cycle();
    if (seen_result[0].read != 2'b10 || seen_result[CtrlPort].read != 2'b10) begin
      fail("an R bit set in the C1 cycle was not seen in C2");
    end

    // and a control update in the C1 cycle, seen by a load
    plan_lookup[0] = 1'b1;
    plan_set[0] = set;
    plan_update = '0;
    plan_update.valid = 1'b1;
    plan_update.set = set;
    plan_update.way = 3'd5;
    plan_update.state_write = 1'b1;
    plan_update.state = MesiE;
    plan_update.read_clear = 2'b10;
    plan_update.write_set = 2'b01;
    run_cycle();
    plan_tag[0] = pool[9];
    run_cycle();
    if (!seen_result[0].hit || (seen_result[0].state != MesiE) || (seen_result[0].read != 2'b00) ||
        (seen_result[0].write != 2'b01)) begin
      fail($sformatf("a control update of the C1 cycle was not seen: %s", show(seen_result[0])));
    end
    plan_release = 2'b01;
    run_cycle();
    idle(2);
    finish_test("read_set_live", start_errors);
  endtask

  // A load lookup with a tag error in its set sets no R bit and touches no PLRU way, even when
  // the load pipe asks for both.
  task automatic test_tag_error_unused();
    int unsigned start_errors;
    set_t        set;
    way_t        victim_before;
    start_errors = errors;
    set = set_t'(40);
    reports_allowed = 1'b1;
    fill_set(set, MesiS);
    lookup(CtrlPort, set, pool[0]);
    victim_before = seen_victim.way;

    // a flipped check bit in another way of the set
    inject = '{
        valid: 1'b1,
        tag: 1'b1,
        two: 1'b0,
        first: CodeBitWidth'(TagWidth + 1),
        second: '0
    };
    plan_update = '0;
    plan_update.valid = 1'b1;
    plan_update.set = set;
    plan_update.way = victim_before ^ way_t'(4);
    plan_update.tag_write = 1'b1;
    plan_update.tag = pool[int'(way_t'(victim_before ^ way_t'(4)))];
    run_cycle();
    idle(1);

    for (int port = 0; port < LoadPorts; port++) begin
      plan_lookup[port] = 1'b1;
      plan_set[port] = set;
      run_cycle();
      plan_tag[port] = pool[int'(victim_before)];
      plan_read[port] = 1'b1;
      plan_thread[port] = thread_t'(port);
      plan_touch[port] = 1'b1;
      run_cycle();
      if (!seen_result[port].hit || !seen_result[port].tag_error) begin
        fail($sformatf("port %0d: %s, tag error %0d", port, show(seen_result[port]),
                       seen_result[port].tag_error));
      end
    end
    lookup(CtrlPort, set, pool[int'(victim_before)]);
    if (seen_result[CtrlPort].read != '0) begin
      fail($sformatf("a load with a tag error set R %b", seen_result[CtrlPort].read));
    end
    if (seen_victim.way != victim_before) begin
      fail($sformatf("a load with a tag error touched way %0d, victim now %0d", victim_before,
                     seen_victim.way));
    end
    idle(2);
    reports_allowed = 1'b0;
    fill_set(set, MesiS);
    idle(1);
    finish_test("tag_error_unused", start_errors);
  endtask

  // The scrub's reads: a stolen load-port lookup and a control lookup give the corrected tag of
  // the chosen way from each copy and report nothing, while the same lookup by a load reports.
  task automatic test_scrub_read();
    int unsigned start_errors;
    set_t        set;
    start_errors = errors;
    set = set_t'(41);
    fill_set(set, MesiE);
    reports_allowed = 1'b1;

    // tag bit 4 flipped in way 6, and two check bits in way 1
    inject = '{valid: 1'b1, tag: 1'b1, two: 1'b0, first: CodeBitWidth'(4), second: '0};
    install(set, 6, pool[6], MesiE);
    idle(1);
    inject = '{
        valid: 1'b1,
        tag: 1'b1,
        two: 1'b1,
        first: CodeBitWidth'(TagWidth),
        second: CodeBitWidth'(TagWidth + 3)
    };
    install(set, 1, pool[1], MesiE);
    idle(1);
    for (int port = 0; port < Ports; port++) begin
      reports[port].delete();
    end

    for (int step = 0; step < 3; step++) begin
      int unsigned way;
      way = (step == 0) ? 6 : (step == 1) ? 1 : 3;
      if (step == 2) begin
        // an invalid way is not present
        plan_update = '0;
        plan_update.valid = 1'b1;
        plan_update.set = set;
        plan_update.way = 3'd3;
        plan_update.state_write = 1'b1;
        plan_update.state = MesiI;
        run_cycle();
      end
      plan_steal = 2'b01;
      scrub_set = set;
      plan_quiet = 1'b1;
      scrub_way = way_t'(way);
      plan_lookup[CtrlPort] = 1'b1;
      plan_set[CtrlPort] = set;
      plan_lookup[1] = 1'b1;
      plan_set[1] = set;
      run_cycle();

      // port 1's lookup is the scrub's in the C2 cycle of port 1's load
      plan_steal = 2'b10;
      plan_tag[1] = pool[10];
      run_cycle();
      if ((way == 6) && ((seen_scrub_tag[CtrlPort] != pool[way]) ||
                         (seen_scrub_tag[0] != pool[way]) || (seen_scrub_lost != '0) ||
                         (seen_scrub_present != '1))) begin
        fail($sformatf("way 6: tags %h %h, expected %h, lost %b, present %b", seen_scrub_tag[0],
                       seen_scrub_tag[CtrlPort], pool[way], seen_scrub_lost, seen_scrub_present));
      end
      if ((way == 1) && ((seen_scrub_lost != '1) || (seen_scrub_present != '1))) begin
        fail($sformatf("way 1: lost %b, present %b", seen_scrub_lost, seen_scrub_present));
      end
      if ((way == 3) && (seen_scrub_present != '0)) begin
        fail($sformatf("invalid way 3: present %b", seen_scrub_present));
      end

      run_cycle();
      if ((way == 6) && (seen_scrub_tag[1] != pool[way])) begin
        fail($sformatf("copy 1: corrected tag %h, expected %h", seen_scrub_tag[1], pool[way]));
      end
      idle(2);
      if ((reports[0].size() != 0) || (reports[CtrlPort].size() != 0) ||
          (reports[1].size() != 1)) begin
        fail($sformatf("way %0d: reports %0d %0d %0d, expected only the load's on port 1", way,
                       reports[0].size(), reports[1].size(), reports[CtrlPort].size()));
      end
      for (int port = 0; port < Ports; port++) begin
        reports[port].delete();
      end
    end
    reports_allowed = 1'b0;
    fill_set(set, MesiE);
    idle(1);
    finish_test("scrub_read", start_errors);
  endtask

  task automatic expect_control(string what, bit hit, bit tag_error);
    if ((seen_result[CtrlPort].hit != hit) || (seen_result[CtrlPort].tag_error != tag_error)) begin
      fail($sformatf("%s: control copy hit %0d tag error %0d, expected %0d %0d", what,
                     seen_result[CtrlPort].hit, seen_result[CtrlPort].tag_error, hit, tag_error));
    end
  endtask

  task automatic pin_way(set_t set, int unsigned way, tag_t tag, thread_t thread);
    plan_pin = '{valid: 1'b1, thread: thread, set: set, way: way_t'(way), tag: tag};
    run_cycle();
  endtask

  // A tag write still driven from the last cycle would take an injection armed now, so the
  // request is armed after a cycle without one.
  task automatic arm_injection(int unsigned bit_index);
    idle(1);
    inject = '{
        valid: 1'b1,
        tag: 1'b1,
        two: 1'b0,
        first: CodeBitWidth'(bit_index),
        second: '0
    };
  endtask

  // a way holding pool[3] under the given W bit, tag bit 5 inverted in all three copies
  task automatic install_stuck(set_t set, int unsigned way, threads_t write);
    arm_injection(5);
    install(set, way, pool[3], MesiM);
    bits_update(set, way, 2'b00, write);
    idle(1);
  endtask

  // A pinned way of the control copy is compared under the pinned tag and its check is not
  // counted, while the load copies and the other ways keep theirs.
  task automatic test_pinned_way();
    int unsigned start_errors;
    set_t        set;
    set_t        other_set;
    start_errors = errors;
    set = set_t'(50);
    other_set = set_t'(51);
    reports_allowed = 1'b1;
    fill_set(set, MesiE);
    fill_set(other_set, MesiE);
    install_stuck(set, 3, 2'b01);
    for (int port = 0; port < Ports; port++) begin
      reports[port].delete();
    end

    // C2 in the cycle of the pin reads the stored tag, C1 in that cycle the pinned one
    plan_lookup[CtrlPort] = 1'b1;
    plan_set[CtrlPort] = set;
    run_cycle();
    plan_tag[CtrlPort] = pool[3];
    plan_pin = '{valid: 1'b1, thread: 1'b0, set: set, way: 3'd3, tag: pool[3]};
    for (int port = 0; port < Ports; port++) begin
      plan_lookup[port] = 1'b1;
      plan_set[port] = set;
    end
    run_cycle();
    expect_control("lookup in C2 at the pin", 1'b0, 1'b1);
    for (int port = 0; port < Ports; port++) begin
      plan_tag[port] = pool[3];
    end
    run_cycle();
    expect_control("lookup in C1 at the pin", 1'b1, 1'b0);
    if ((seen_result[CtrlPort].way != 3'd3) || (seen_result[CtrlPort].write != 2'b01) ||
        (seen_result[CtrlPort].state != MesiM)) begin
      fail($sformatf("pinned way: %s", show(seen_result[CtrlPort])));
    end
    for (int port = 0; port < LoadPorts; port++) begin
      if (seen_result[port].hit || !seen_result[port].tag_error) begin
        fail($sformatf("load copy %0d took the pin", port));
      end
    end
    if (seen_ctrl_tags[3] != pool[3]) begin
      fail($sformatf("corrected control tag %h, expected %h", seen_ctrl_tags[3], pool[3]));
    end
    idle(2);
    if ((reports[CtrlPort].size() != 1) || (reports[0].size() != 1) || (reports[1].size() != 1)) begin
      fail($sformatf("reports %0d %0d %0d, expected one per copy before the pin",
                     reports[0].size(), reports[1].size(), reports[CtrlPort].size()));
    end
    for (int port = 0; port < Ports; port++) begin
      reports[port].delete();
    end

    // the release of the thread's W bits ends the pin
    plan_release = 2'b01;
    run_cycle();
    lookup(CtrlPort, set, pool[3]);
    expect_control("after the release", 1'b0, 1'b1);
    idle(2);
    if (reports[CtrlPort].size() != 1) begin
      fail("the error of the released way was not reported");
    end
    for (int port = 0; port < Ports; port++) begin
      reports[port].delete();
    end
    bits_update(set, 3, 2'b00, 2'b01);
    pin_way(set, 3, pool[3], 1'b0);

    // a check bit in error in another way still counts
    arm_injection(TagWidth + 1);
    install(set, 6, pool[6], MesiE);
    idle(1);
    lookup(CtrlPort, set, pool[3]);
    expect_control("error in way 6", 1'b1, 1'b1);
    idle(2);
    if ((reports[CtrlPort].size() != 1) || (reports[CtrlPort][0].way != 3'd6)) begin
      fail("the error of way 6 was not reported beside the pinned way");
    end
    reports[CtrlPort].delete();
    install(set, 6, pool[6], MesiE);

    // the scrub's write of the same tag keeps the pin
    arm_injection(5);
    plan_update = '0;
    plan_update.valid = 1'b1;
    plan_update.set = set;
    plan_update.way = 3'd3;
    plan_update.tag_write = 1'b1;
    plan_update.tag = pool[3];
    run_cycle();
    lookup(CtrlPort, set, pool[3]);
    expect_control("same tag written", 1'b1, 1'b0);

    // an invalidation ends the pin, so a new line under the same tag is checked again
    install_stuck(set, 3, 2'b01);
    pin_way(set, 3, pool[3], 1'b0);
    lookup(CtrlPort, set, pool[3]);
    expect_control("pinned again", 1'b1, 1'b0);
    plan_update = '0;
    plan_update.valid = 1'b1;
    plan_update.set = set;
    plan_update.way = 3'd3;
    plan_update.state_write = 1'b1;
    plan_update.state = MesiI;
    plan_update.write_clear = '1;
    run_cycle();
    install_stuck(set, 3, 2'b01);
    lookup(CtrlPort, set, pool[3]);
    expect_control("after an invalidation", 1'b0, 1'b1);

    // and so does an abort of the W holder
    install_stuck(set, 3, 2'b10);
    pin_way(set, 3, pool[3], 1'b1);
    lookup(CtrlPort, set, pool[3]);
    expect_control("pinned under thread 1", 1'b1, 1'b0);
    plan_abort = 2'b10;
    run_cycle();
    install_stuck(set, 3, 2'b01);
    lookup(CtrlPort, set, pool[3]);
    expect_control("after an abort", 1'b0, 1'b1);

    // a new pin replaces the old one
    pin_way(set, 3, pool[3], 1'b0);
    lookup(CtrlPort, set, pool[3]);
    expect_control("pinned before the replacement", 1'b1, 1'b0);
    install(other_set, 2, pool[2], MesiE);
    bits_update(other_set, 2, 2'b00, 2'b10);
    pin_way(other_set, 2, pool[2], 1'b1);
    lookup(CtrlPort, set, pool[3]);
    expect_control("after the replacement", 1'b0, 1'b1);

    // and reset clears it
    pin_way(set, 3, pool[3], 1'b0);
    lookup(CtrlPort, set, pool[3]);
    expect_control("pinned before reset", 1'b1, 1'b0);
    reset_dut(3);
    install_stuck(set, 3, 2'b01);
    lookup(CtrlPort, set, pool[3]);
    expect_control("after reset", 1'b0, 1'b1);

    idle(2);
    reports_allowed = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      reports[port].delete();
    end
    fill_set(set, MesiE);
    fill_set(other_set, MesiE);
    idle(1);
    finish_test("pinned_way", start_errors);
  endtask

  task automatic test_random(string name, int unsigned count, bit wide);
    int unsigned start_errors;
    start_errors = errors;
    for (int unsigned step = 0; step < count; step++) begin
      plan_random(wide);
      run_cycle();
    end
    idle(2);
    finish_test(name, start_errors);
  endtask

  // reset in the middle of traffic, then an access in the first cycle after it
  task automatic test_reset_mid_traffic();
    int unsigned start_errors;
    start_errors = errors;
    for (int step = 0; step < 200; step++) begin
      plan_random(1'b0);
      run_cycle();
    end
    reset_dut(3);
    for (int port = 0; port < Ports; port++) begin
      plan_lookup[port] = 1'b1;
      plan_set[port] = hot[port];
    end
    run_cycle();
    for (int port = 0; port < Ports; port++) begin
      if (seen_result[port].hit) begin
        fail($sformatf("port %0d answered a lookup from start_errors the reset", port));
      end
      plan_tag[port] = pick_lookup_tag(hot[port]);
    end
    run_cycle();
    for (int port = 0; port < Ports; port++) begin
      if (seen_result[port].hit) begin
        fail($sformatf("port %0d hit right after reset", port));
      end
    end
    test_random("random_after_reset", 2000, 1'b0);
    finish_test("reset_mid_traffic", start_errors);
  endtask

  initial begin
    errors = 0;
    cycles = 0;
    passed = 0;
    failed = 0;
    hits_seen = 0;
    victims_seen = 0;
    retired_seen = 0;
    tags_checked = 0;
    fallbacks_seen = 0;
    forwards_seen = 0;
    pins_made = 0;
    pins_hit = 0;
    pins_kept = 0;
    pins_dropped = 0;
    for (int index = 0; index < TagPool; index++) begin
      pool[index] = tag_t'({$urandom, $urandom});
    end
    hot[0] = set_t'(5);
    hot[1] = set_t'(6);
    hot[2] = set_t'(69);
    hot[3] = set_t'(127);
    for (int set = 0; set < NumSets; set++) begin
      for (int way = 0; way < NumWays; way++) begin
        model[set][way] = '0;
      end
    end
    load_lookup = '0;
    load_set = '0;
    load_tag = '0;
    load_read_set = '0;
    load_thread = '0;
    load_touch = '0;
    ctrl_lookup = 1'b0;
    ctrl_set = '0;
    ctrl_tag = '0;
    victim_thread = '0;
    victim_mask = '1;
    retired = '0;
    ctrl_update = '0;
    pin = '0;
    commit = '0;
    abort = '0;
    write_release = '0;
    inject = '0;
    scrub_steal = '0;
    scrub_set = '0;
    scrub_quiet = 1'b0;
    scrub_way = '0;
    clear_plan();
    rst_n = 1'b0;
    reset_dut(3);

    test_reset_state();
    test_tag_forwarding();
    test_inject_check_bits();
    test_abort_same_cycle();
    test_commit_release();
    test_victim_choice();
    test_plru_order();
    test_read_set_live();
    test_tag_error_unused();
    test_scrub_read();
    test_pinned_way();
    test_random("random_hot_sets", 20000, 1'b0);
    test_random("random_all_sets", 10000, 1'b1);
    test_reset_mid_traffic();

    if ((hits_seen < 1000) || (victims_seen < 1000) || (forwards_seen < Ports) ||
        (retired_seen < 100) || (fallbacks_seen < 10) || (tags_checked < 1000) ||
        (pins_made < 100) || (pins_hit < 20) || (pins_kept < 1) || (pins_dropped < 20)) begin
      $display(
          "FAIL coverage (hits %0d, victims %0d, forwards %0d, retired %0d, fallbacks %0d, pins %0d hit %0d kept %0d dropped %0d)",
          hits_seen, victims_seen, forwards_seen, retired_seen, fallbacks_seen, pins_made,
          pins_hit, pins_kept, pins_dropped);
      failed++;
    end else begin
      $display(
          "PASS coverage (hits %0d, victims %0d, retired %0d, fallbacks %0d, pins %0d hit %0d kept %0d dropped %0d)",
          hits_seen, victims_seen, retired_seen, fallbacks_seen, pins_made, pins_hit, pins_kept,
          pins_dropped);
      passed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

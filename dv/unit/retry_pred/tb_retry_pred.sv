module tb_retry_pred;
  import ewh_pkg::*;

  localparam core_id_t CoreId = 6'h00;
  localparam thread_t ThreadId = 1'b0;
  localparam int unsigned UnitReset = 64;
  localparam int unsigned UnitMin = 16;
  localparam int unsigned UnitMax = 1024;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // stimulus
  core_id_t core_id = CoreId;
  thread_t thread_id = ThreadId;
  mode_cfg_t mode;
  logic interrupt;
  tx_state_t tx_state;
  logic tx_begin;
  logic tx_commit;
  logic tx_abort;
  abort_cause_e tx_cause;
  logic tx_winner_tx;
  logic ack_abandon;
  logic begin_presented;

  logic begin_hold;
  logic [RunWidth-1:0] run;
  retry_hint_e hint;
  logic held_cycle;
  logic held_begin;

  ewh_retry_pred u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .core_id_i(core_id),
      .thread_i(thread_id),
      .mode_i(mode),
      .interrupt_i(interrupt),
      .tx_state_i(tx_state),
      .begin_i(tx_begin),
      .commit_i(tx_commit),
      .abort_i(tx_abort),
      .abort_cause_i(tx_cause),
      .abort_winner_tx_i(tx_winner_tx),
      .ack_abandon_i(ack_abandon),
      .begin_presented_i(begin_presented),
      .begin_hold_o(begin_hold),
      .run_o(run),
      .hint_o(hint),
      .held_cycle_o(held_cycle),
      .held_begin_o(held_begin)
  );

  // a transaction manager and its predictor, wired as in ewh_l1d
  mode_cfg_t pair_mode;
  logic pair_cmd_valid;
  logic pair_cmd_ready;
  tx_cmd_t pair_cmd;
  logic pair_rsp_valid;
  tx_rsp_t pair_rsp;
  logic pair_interrupt;
  abort_req_t [AbortSources-1:0] pair_abort_req;
  tx_state_t pair_state;
  logic pair_begin;
  logic pair_committing;
  logic pair_commit;
  logic pair_abort;
  logic pair_release;
  abort_cause_e pair_cause;
  logic pair_winner_tx;
  logic pair_ack;
  logic pair_abandon;
  logic pair_hold;
  logic [RunWidth-1:0] pair_run;
  retry_hint_e pair_hint;
  logic pair_held_cycle;
  logic pair_held_begin;
  logic pair_begin_presented;

  assign pair_begin_presented = pair_cmd_valid && pair_cmd.op == TxBegin;

  ewh_tx_mgr u_tx_mgr (
      .clk_i(clk),
      .rst_ni(rst_n),
      .thread_i(ThreadId),
      .cmd_valid_i(pair_cmd_valid),
      .cmd_ready_o(pair_cmd_ready),
      .cmd_i(pair_cmd),
      .rsp_valid_o(pair_rsp_valid),
      .rsp_o(pair_rsp),
      .interrupt_i(pair_interrupt),
      .abort_req_i(pair_abort_req),
      .sb_empty_i(1'b1),
      .sb_tx_owned_i(1'b1),
      .sb_committed_i(1'b0),
      .tx_loads_busy_i(1'b0),
      .pipe_loads_busy_i(1'b0),
      .load_presented_i(1'b0),
      .mode_write_i(1'b0),
      .consecutive_aborts_i('0),
      .begin_hold_i(pair_hold),
      .abort_run_i(pair_run),
      .retry_hint_i(pair_hint),
      .state_o(pair_state),
      .begin_o(pair_begin),
      .committing_o(pair_committing),
      .commit_o(pair_commit),
      .abort_o(pair_abort),
      .release_o(pair_release),
      .abort_cause_o(pair_cause),
      .abort_winner_tx_o(pair_winner_tx),
      .ack_o(pair_ack),
      .ack_abandon_o(pair_abandon)
  );

  ewh_retry_pred u_pair_pred (
      .clk_i(clk),
      .rst_ni(rst_n),
      .core_id_i(CoreId),
      .thread_i(ThreadId),
      .mode_i(pair_mode),
      .interrupt_i(pair_interrupt),
      .tx_state_i(pair_state),
      .begin_i(pair_begin),
      .commit_i(pair_commit),
      .abort_i(pair_abort),
      .abort_cause_i(pair_cause),
      .abort_winner_tx_i(pair_winner_tx),
      .ack_abandon_i(pair_abandon),
      .begin_presented_i(pair_begin_presented),
      .begin_hold_o(pair_hold),
      .run_o(pair_run),
      .hint_o(pair_hint),
      .held_cycle_o(pair_held_cycle),
      .held_begin_o(pair_held_begin)
  );

  // bookkeeping
  int passed = 0;
  int failed = 0;
  int test_errors;
  string test_name;

  task automatic begin_test(string name);
    test_name   = name;
    test_errors = 0;
  endtask

  task automatic check(bit condition, string message);
    if (!condition) begin
      test_errors++;
      if (test_errors <= 10) begin
        $display("  %s: %s (cycle %0d)", test_name, message, cycle);
      end
    end
  endtask

  task automatic end_test();
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, test_errors);
    end
  endtask

  // held counters as the register block would count them
  int unsigned dut_held_cycles;
  int unsigned dut_held_begins;

  // reference model, written from the specification's rules
  int unsigned model_run;
  int unsigned model_unit;
  int unsigned model_lfsr;
  bit model_seeded;
  int unsigned model_hold_left;
  longint unsigned model_begin_cycle;
  bit model_held_last;
  int unsigned model_held_cycles;
  int unsigned model_held_begins;

  // last draw, for the range and bound checks
  bit drawn;
  int unsigned drawn_units;
  int unsigned drawn_bits;
  int unsigned drawn_length;
  int unsigned drawn_bound;

  function automatic int unsigned seed_of(core_id_t core, thread_t thread);
    return 32'hACE1 ^ (32'(thread) << 14) ^ (32'(core) << 8);
  endfunction

  function automatic int unsigned lfsr_step(int unsigned state);
    if (state % 2 == 1) begin
      return (state / 2) ^ 32'hB400;
    end
    return state / 2;
  endfunction

  function automatic int unsigned min_of(longint unsigned a, longint unsigned b);
    return int'((a < b) ? a : b);
  endfunction

  function automatic int floor_eighth(int value);
    if (value >= 0) begin
      return value / 8;
    end
    return -((-value + 7) / 8);
  endfunction

  task automatic check_counters();
    check(dut_held_cycles == model_held_cycles, $sformatf(
          "held cycles %0d, expected %0d", dut_held_cycles, model_held_cycles));
    check(dut_held_begins == model_held_begins, $sformatf(
          "held BEGINs %0d, expected %0d", dut_held_begins, model_held_begins));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      dut_held_cycles <= 0;
      dut_held_begins <= 0;
    end else begin
      if (held_cycle) dut_held_cycles <= dut_held_cycles + 1;
      if (held_begin) dut_held_begins <= dut_held_begins + 1;
    end
  end

  task automatic model_reset();
    model_run = 0;
    model_unit = UnitReset;
    model_lfsr = 0;
    model_seeded = 0;
    model_hold_left = 0;
    model_begin_cycle = 0;
    model_held_last = 0;
    model_held_cycles = 0;
    model_held_begins = 0;
    drawn = 0;
  endtask

  function automatic bit model_hold_on();
    return model_hold_left != 0 && mode.predictor && !interrupt;
  endfunction

  function automatic bit model_held_cycle();
    return model_hold_on() && begin_presented && !tx_state.active && !tx_state.aborted;
  endfunction

  // compare the outputs of this cycle, then advance the model past its rising edge
  task automatic model_cycle();
    bit lost_to_tx;
    bit held_now;
    int unsigned next_run;
    #1;
    held_now = model_held_cycle();
    check(begin_hold == model_hold_on(), $sformatf(
          "hold %0d, expected %0d (%0d cycles left)", begin_hold, model_hold_on(), model_hold_left
          ));
    check(run == RunWidth'(model_run), $sformatf("run %0d, expected %0d", run, model_run));
    check(hint == ((model_run >= int'(mode.fallback_run)) ? HintFallBack : HintRetry), $sformatf(
          "hint %0d with run %0d and threshold %0d", hint, model_run, mode.fallback_run));
    check(held_cycle == held_now, $sformatf("held cycle %0d, expected %0d", held_cycle, held_now));
    check(held_begin == (held_now && !model_held_last), $sformatf("held BEGIN %0d", held_begin));
    check(u_dut.unit_q == 11'(model_unit), $sformatf(
          "unit %0d, expected %0d", u_dut.unit_q, model_unit));

    lost_to_tx = tx_abort && tx_cause == CauseConflict && tx_winner_tx;
    next_run   = (model_run == 255) ? 255 : model_run + 1;

    // hold
    if (lost_to_tx && mode.predictor) begin
      int unsigned limit;
      int unsigned bits;
      limit = mode.backoff_limit;
      bits = (next_run < limit) ? next_run : limit;
      drawn = 1;
      drawn_bits = bits;
      drawn_units = model_lfsr % (1 << bits);
      drawn_length = min_of(longint'(drawn_units) * model_unit, mode.hold_cap);
      drawn_bound = min_of(longint'((1 << bits) - 1) * model_unit, mode.hold_cap);
      model_hold_left = drawn_length;
    end else if (interrupt || !mode.predictor || ack_abandon) begin
      model_hold_left = 0;
    end else if (model_hold_left != 0) begin
      model_hold_left--;
    end

    // run
    if (tx_abort) begin
      if (tx_cause != CauseConflict) begin
        model_run = 0;
      end else if (tx_winner_tx) begin
        model_run = next_run;
      end
    end else if (tx_commit || ack_abandon) begin
      model_run = 0;
    end

    // unit
    if (tx_begin) begin
      model_begin_cycle = cycle;
    end
    if (tx_commit) begin
      longint unsigned length;
      int unsigned clamped;
      length = cycle - model_begin_cycle;
      clamped = (length < UnitMin) ? UnitMin : (length > UnitMax) ? UnitMax : int'(length);
      model_unit = int'(model_unit) + floor_eighth(int'(clamped) - int'(model_unit));
    end

    // generator and counters
    if (!model_seeded) begin
      model_lfsr   = seed_of(core_id, thread_id);
      model_seeded = 1;
    end else begin
      model_lfsr = lfsr_step(model_lfsr);
    end
    if (held_now) begin
      model_held_cycles++;
      if (!model_held_last) begin
        model_held_begins++;
      end
    end
    model_held_last = held_now;
    @(negedge clk);
  endtask

  task automatic clear_inputs();
    interrupt = 1'b0;
    tx_begin = 1'b0;
    tx_commit = 1'b0;
    tx_abort = 1'b0;
    tx_cause = CauseNone;
    tx_winner_tx = 1'b0;
    ack_abandon = 1'b0;
    begin_presented = 1'b0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    clear_inputs();
    tx_state = '0;
    mode = '0;
    mode.backoff_limit = 3'd5;
    mode.fallback_run = 8'd16;
    mode.hold_cap = 16'd4096;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    // the first rising edge after the release loads the seed
    model_cycle();
  endtask

  task automatic idle(int cycles);
    repeat (cycles) model_cycle();
  endtask

  // transaction steps of the thread, each one cycle
  task automatic step_begin();
    tx_begin = 1'b1;
    model_cycle();
    tx_begin = 1'b0;
    tx_state.active = 1'b1;
  endtask

  task automatic step_commit();
    tx_commit = 1'b1;
    model_cycle();
    tx_commit = 1'b0;
    tx_state.active = 1'b0;
  endtask

  task automatic step_abort(abort_cause_e cause, bit winner_tx);
    tx_abort = 1'b1;
    tx_cause = cause;
    tx_winner_tx = cause == CauseConflict && winner_tx;
    model_cycle();
    tx_abort = 1'b0;
    tx_cause = CauseNone;
    tx_winner_tx = 1'b0;
    tx_state.active = 1'b0;
    tx_state.aborted = 1'b1;
  endtask

  task automatic step_ack(bit abandon);
    ack_abandon = abandon;
    model_cycle();
    ack_abandon = 1'b0;
    tx_state.aborted = 1'b0;
  endtask

  task automatic transaction(int length);
    step_begin();
    idle(length - 1);
    step_commit();
  endtask

  // present a BEGIN until the hold lets it through, then take it
  task automatic held_begin_then_take(output int unsigned waited);
    waited = 0;
    begin_presented = 1'b1;
    #1;
    while (begin_hold) begin
      waited++;
      model_cycle();
      #1;
    end
    begin_presented = 1'b0;
    model_cycle();
    step_begin();
  endtask

  // a conflict abort lost to a transaction, then the measured hold
  task automatic lost_abort_measure(output int unsigned measured);
    step_abort(CauseConflict, 1'b1);
    measured = 0;
    #1;
    while (begin_hold) begin
      measured++;
      model_cycle();
      #1;
    end
  endtask

  task automatic test_reset_values();
    begin_test("reset_values");
    do_reset();
    check(u_dut.unit_q == 11'(UnitReset), "unit after reset");
    check(u_dut.lfsr_q == 16'(seed_of(core_id, thread_id)), $sformatf(
          "seed 0x%04h in the first cycle", u_dut.lfsr_q));
    check(u_dut.lfsr_q != '0, "seed of core 0 thread 0 is zero");
    idle(20);
    end_test();
  endtask

  task automatic test_average();
    int lengths[$] = '{100, 100, 100, 3, 5000, 16, 1024, 1025, 17, 64, 200, 700, 900, 15};
    begin_test("average");
    do_reset();
    foreach (lengths[i]) begin
      transaction(lengths[i]);
      idle(2);
    end
    repeat (60) begin
      transaction($urandom_range(2, 1400));
      idle($urandom_range(0, 3));
    end
    // the unit keeps its limits under long runs of either extreme
    repeat (80) transaction(2000);
    // a step below one eighth of the gap is floored to zero, so the rise stops within 7 of the top
    check(u_dut.unit_q >= 11'(UnitMax - 7) && u_dut.unit_q <= 11'(UnitMax), $sformatf(
          "unit %0d after long transactions", u_dut.unit_q));
    repeat (80) transaction(2);
    check(u_dut.unit_q == 11'(UnitMin), $sformatf("unit %0d after short transactions", u_dut.unit_q
          ));
    // aborted transactions leave the unit alone
    step_begin();
    idle(500);
    step_abort(CauseCapacity, 1'b0);
    step_ack(1'b0);
    idle(3);
    end_test();
  endtask

  task automatic test_run();
    begin_test("run");
    do_reset();
    mode.fallback_run = 8'd3;
    for (int i = 0; i < 5; i++) begin
      step_begin();
      idle(4);
      step_abort(CauseConflict, 1'b1);
      step_ack(1'b0);
    end
    check(run == 8'd5, "run after five conflict aborts lost to transactions");

    // a plain winner leaves the run
    step_begin();
    step_abort(CauseConflict, 1'b0);
    step_ack(1'b0);
    check(run == 8'd5, "run after a conflict abort lost to a plain store");

    // any other cause ends it
    step_begin();
    step_abort(CauseCapacity, 1'b0);
    check(run == 8'd0, "run after a capacity abort");
    step_ack(1'b0);
    step_begin();
    step_abort(CauseConflict, 1'b1);
    step_ack(1'b0);
    step_begin();
    step_commit();
    check(run == 8'd0, "run after a commit");
    step_begin();
    step_abort(CauseConflict, 1'b1);
    step_ack(1'b1);
    check(run == 8'd0, "run after an abandoning ACK");

    // an error abort ends it like every cause but conflict
    for (int i = 0; i < 3; i++) begin
      step_begin();
      step_abort(CauseConflict, 1'b1);
      step_ack(1'b0);
    end
    check(run == 8'd3, "run before an error abort");
    step_begin();
    step_abort(CauseError, 1'b0);
    check(run == 8'd0, "run after an error abort");
    step_ack(1'b0);

    // saturation
    for (int i = 0; i < 300; i++) begin
      step_begin();
      step_abort(CauseConflict, 1'b1);
      step_ack(1'b0);
    end
    check(run == 8'd255, "run saturates");
    for (int cause = CauseCapacity; cause <= CauseError; cause++) begin
      step_begin();
      step_abort(CauseConflict, 1'b1);
      step_ack(1'b0);
      step_begin();
      step_abort(abort_cause_e'(cause), 1'b1);
      step_ack(1'b0);
    end
    end_test();
  endtask

  // draws, their range and bound, and the cap
  task automatic test_draws();
    int unsigned maximum  [7];
    int unsigned minimum  [7];
    int unsigned measured;
    begin_test("draws");
    do_reset();
    mode.predictor = 1'b1;
    mode.hold_cap  = 16'hFFFF;
    foreach (maximum[i]) begin
      maximum[i] = 0;
      minimum[i] = 1000;
    end
    for (int limit = 1; limit <= 6; limit++) begin
      mode.backoff_limit = 3'(limit);
      repeat (120) begin
        step_begin();
        idle($urandom_range(0, 40));
        drawn = 0;
        step_abort(CauseConflict, 1'b1);
        #1;
        measured = begin_hold ? 1 : 0;
        step_ack(1'b0);
        #1;
        while (begin_hold) begin
          measured++;
          model_cycle();
          #1;
        end
        check(drawn, "no draw after a conflict abort lost to a transaction");
        check(measured == drawn_length, $sformatf(
              "hold of %0d cycles, drawn %0d units of %0d", measured, drawn_units, model_unit));
        check(drawn_length <= drawn_bound, "draw above the bound");
        check(drawn_units < (1 << drawn_bits), "draw out of range");
        if (drawn_units > maximum[drawn_bits]) maximum[drawn_bits] = drawn_units;
        if (drawn_units < minimum[drawn_bits]) minimum[drawn_bits] = drawn_units;
        if (run > 8'd7) begin
          step_begin();
          step_commit();
        end
      end
    end
    for (int bits = 1; bits <= 3; bits++) begin
      check(maximum[bits] == (1 << bits) - 1, $sformatf(
            "largest draw of %0d bits is %0d", bits, maximum[bits]));
      check(minimum[bits] == 0, $sformatf("smallest draw of %0d bits is %0d", bits, minimum[bits]));
    end

    // the cap ends long holds
    mode.backoff_limit = 3'd6;
    mode.hold_cap = 16'd100;
    repeat (30) begin
      step_begin();
      idle(900);
      step_commit();
      step_begin();
      lost_abort_measure(measured);
      check(measured <= 100, $sformatf("hold of %0d cycles over a cap of 100", measured));
      check(measured == drawn_length, "capped hold");
      step_ack(1'b0);
    end

    // a cap of zero holds nothing
    mode.hold_cap = 16'd0;
    repeat (5) begin
      step_begin();
      lost_abort_measure(measured);
      check(measured == 0, "hold with a cap of zero");
      step_ack(1'b0);
    end
    end_test();
  endtask

  // core 0 thread 0 must be held too
  task automatic test_core_zero();
    int unsigned holds;
    int unsigned measured;
    begin_test("core_zero_held");
    core_id   = 6'h00;
    thread_id = 1'b0;
    do_reset();
    mode.predictor = 1'b1;
    holds = 0;
    repeat (20) begin
      step_begin();
      idle($urandom_range(0, 30));
      lost_abort_measure(measured);
      if (measured != 0) holds++;
      step_ack(1'b0);
    end
    check(holds >= 10, $sformatf("only %0d of 20 aborts held", holds));
    end_test();
  endtask

  task automatic test_seeds();
    logic [15:0] seeds[$];
    begin_test("seeds");
    for (int core = 0; core < 64; core += 9) begin
      for (int thread = 0; thread < 2; thread++) begin
        core_id   = core_id_t'(core);
        thread_id = thread_t'(thread);
        do_reset();
        check(u_dut.lfsr_q != '0, "zero seed");
        foreach (seeds[i]) begin
          check(seeds[i] != u_dut.lfsr_q, $sformatf(
                "seed of core %0d thread %0d repeats", core, thread));
        end
        seeds.push_back(u_dut.lfsr_q);
        idle(5);
      end
    end
    core_id   = CoreId;
    thread_id = ThreadId;
    end_test();
  endtask

  // every end of a hold
  task automatic start_long_hold();
    int unsigned guard;
    guard = 0;
    do begin
      step_begin();
      idle(600);
      step_commit();
      step_begin();
      step_abort(CauseConflict, 1'b1);
      #1;
      guard++;
      if (!begin_hold) begin
        step_ack(1'b0);
      end
    end while (!begin_hold && guard < 50);
    check(begin_hold, "no hold could be started");
  endtask

  task automatic test_hold_ends();
    int unsigned waited;
    begin_test("hold_ends");
    do_reset();
    mode.predictor = 1'b1;
    mode.backoff_limit = 3'd6;
    mode.hold_cap = 16'hFFFF;

    // natural end, with the BEGIN presented after the ACK and counted
    start_long_hold();
    step_ack(1'b0);
    held_begin_then_take(waited);
    check(waited != 0, "BEGIN after the ACK was not held");
    check_counters();
    step_commit();

    // commands in the aborted state are not held: the hold is on but only a BEGIN presented
    // while idle counts
    start_long_hold();
    begin_presented = 1'b1;
    repeat (5) begin
      #1;
      check(!held_cycle, "held cycle in the aborted state");
      model_cycle();
    end
    begin_presented = 1'b0;
    step_ack(1'b0);

    // interrupt
    idle(3);
    check(begin_hold, "hold ended early");
    begin_presented = 1'b1;
    interrupt = 1'b1;
    #1;
    check(!begin_hold, "hold with the interrupt high");
    model_cycle();
    interrupt = 1'b0;
    begin_presented = 1'b0;
    #1;
    check(!begin_hold, "hold came back after the interrupt");
    step_begin();
    step_abort(CauseInterrupt, 1'b0);
    step_ack(1'b0);

    // predictor turned off
    start_long_hold();
    step_ack(1'b0);
    idle(10);
    mode.predictor = 1'b0;
    idle(2);
    mode.predictor = 1'b1;
    idle(2);
    check(!begin_hold, "hold resumed after the predictor was turned back on");

    // other mode writes keep the draw
    start_long_hold();
    mode.hold_cap = 16'd1;
    mode.backoff_limit = 3'd2;
    idle(3);
    check(begin_hold, "hold ended by a cap write");
    mode.hold_cap = 16'hFFFF;
    mode.backoff_limit = 3'd6;

    // abandon
    step_ack(1'b1);
    #1;
    check(!begin_hold, "hold after an abandoning ACK");
    idle(3);

    // reset
    start_long_hold();
    step_ack(1'b0);
    idle(4);
    rst_n = 1'b0;
    #1;
    check(!begin_hold, "hold in reset");
    do_reset();
    check(!begin_hold, "hold after reset");
    end_test();
  endtask

  // command of the pair: presented until accepted, then its response; returns the cycles waited
  tx_rsp_t pair_last_rsp;

  task automatic pair_command(tx_op_e op, bit abandon, output int unsigned waited);
    pair_cmd = '0;
    pair_cmd.thread = ThreadId;
    pair_cmd.op = op;
    pair_cmd.abandon = abandon;
    pair_cmd_valid = 1'b1;
    waited = 0;
    #1;
    while (!pair_cmd_ready) begin
      @(negedge clk);
      waited++;
      #1;
    end
    @(negedge clk);
    pair_cmd_valid = 1'b0;
    #1;
    while (!pair_rsp_valid) begin
      @(negedge clk);
      #1;
    end
    pair_last_rsp = pair_rsp;
    @(negedge clk);
  endtask

  // one-cycle conflict abort request against the active pair
  task automatic pair_conflict(bit winner_tx);
    pair_abort_req = '0;
    pair_abort_req[0].valid = 1'b1;
    pair_abort_req[0].cause = CauseConflict;
    pair_abort_req[0].line = line_addr_t'(34'h155);
    pair_abort_req[0].epoch = pair_state.epoch;
    pair_abort_req[0].winner_tx = winner_tx;
    @(negedge clk);
    pair_abort_req = '0;
    #1;
    check(pair_rsp_valid && pair_rsp.op == RspAbortEvent, "no abort event after a conflict");
    pair_last_rsp = pair_rsp;
    @(negedge clk);
  endtask

  task automatic pair_reset();
    pair_cmd_valid = 1'b0;
    pair_cmd = '0;
    pair_interrupt = 1'b0;
    pair_abort_req = '0;
    pair_mode = '0;
    pair_mode.backoff_limit = 3'd5;
    pair_mode.fallback_run = 8'd16;
    pair_mode.hold_cap = 16'd4096;
    do_reset();
  endtask

  // the response carries the run that counts its own abort, and the hint follows the threshold
  task automatic test_pair_response_run();
    int unsigned waited;
    begin_test("pair_response_run");
    pair_reset();
    pair_mode.fallback_run = 8'd3;
    for (int count = 1; count <= 4; count++) begin
      pair_command(TxBegin, 1'b0, waited);
      pair_conflict(1'b1);
      check(pair_last_rsp.run == 8'(count), $sformatf(
            "abort %0d: run %0d in the response", count, pair_last_rsp.run));
      check(pair_last_rsp.hint == ((count >= 3) ? HintFallBack : HintRetry), $sformatf(
            "abort %0d: hint %0d", count, pair_last_rsp.hint));
      pair_command(TxAck, 1'b0, waited);
    end

    // a plain winner leaves the run, an explicit abort ends it
    pair_command(TxBegin, 1'b0, waited);
    pair_conflict(1'b0);
    check(pair_last_rsp.run == 8'd4, "run changed by a conflict lost to a plain store");
    pair_command(TxAck, 1'b0, waited);
    pair_command(TxBegin, 1'b0, waited);
    pair_command(TxAbort, 1'b0, waited);
    check(pair_last_rsp.result == TxAborted && pair_last_rsp.run == 8'd0, $sformatf(
          "explicit abort: result %0d run %0d", pair_last_rsp.result, pair_last_rsp.run));
    check(pair_last_rsp.hint == HintRetry, "hint after the run ended");
    pair_command(TxAck, 1'b0, waited);

    // the abandon flag ends the run
    pair_command(TxBegin, 1'b0, waited);
    pair_conflict(1'b1);
    pair_command(TxAck, 1'b1, waited);
    check(pair_last_rsp.run == 8'd0, "run after an abandoning ACK");
    end_test();
  endtask

  // commands in the aborted state are answered at once, only the BEGIN after the ACK waits
  task automatic test_pair_hold();
    int unsigned waited;
    int unsigned held_begin;
    begin_test("pair_hold");
    pair_reset();
    pair_mode.predictor = 1'b1;
    pair_mode.backoff_limit = 3'd6;
    pair_mode.hold_cap = 16'hFFFF;
    held_begin = 0;
    repeat (12) begin
      pair_command(TxBegin, 1'b0, waited);
      pair_conflict(1'b1);
      #1;
      if (pair_hold) begin
        pair_command(TxBegin, 1'b0, waited);
        check(waited == 0, "BEGIN in the aborted state waited");
        check(pair_last_rsp.result == TxAborted, "BEGIN in the aborted state not answered aborted");
        pair_command(TxCommit, 1'b0, waited);
        check(waited == 0, "COMMIT in the aborted state waited");
        pair_command(TxAck, 1'b0, waited);
        check(waited == 0, "ACK waited");
        #1;
        if (pair_hold) begin
          pair_command(TxBegin, 1'b0, waited);
          check(waited != 0, "BEGIN after the ACK was not held");
          check(pair_last_rsp.result == TxOk, "held BEGIN not answered");
          held_begin++;
          pair_command(TxCommit, 1'b0, waited);
        end
      end else begin
        pair_command(TxAck, 1'b0, waited);
      end
    end
    check(held_begin != 0, "no BEGIN was held");

    // an interrupt lets the held BEGIN through and the transaction aborts with cause interrupt
    pair_command(TxBegin, 1'b0, waited);
    for (int tries = 0; tries < 40; tries++) begin
      pair_conflict(1'b1);
      pair_command(TxAck, 1'b0, waited);
      #1;
      if (pair_hold) break;
      pair_command(TxBegin, 1'b0, waited);
    end
    check(pair_hold, "no hold before the interrupt");
    pair_interrupt = 1'b1;
    pair_command(TxBegin, 1'b0, waited);
    check(waited == 0, "BEGIN held with the interrupt high");
    #1;
    while (!pair_rsp_valid) begin
      @(negedge clk);
      #1;
    end
    check(pair_rsp.cause == CauseInterrupt, $sformatf(
          "cause %0d after the interrupt", pair_rsp.cause));
    pair_interrupt = 1'b0;
    @(negedge clk);
    end_test();
  endtask

  // random traffic against the model, with mode writes outside transactions
  task automatic test_random();
    begin_test("random");
    do_reset();
    mode.hold_cap = 16'($urandom_range(0, 3000));
    repeat (3000) begin
      int choice;
      choice = $urandom_range(0, 99);
      if (tx_state.active) begin
        if (choice < 60) begin
          interrupt = $urandom_range(0, 9) == 0;
          model_cycle();
          interrupt = 1'b0;
        end else if (choice < 75) begin
          step_commit();
        end else begin
          abort_cause_e cause;
          cause = (choice < 92) ? CauseConflict : abort_cause_e'($urandom_range(2, 7));
          step_abort(cause, $urandom_range(0, 3) != 0);
        end
      end else if (tx_state.aborted) begin
        begin_presented = $urandom_range(0, 3) == 0;
        interrupt = $urandom_range(0, 30) == 0;
        if (choice < 30) begin
          begin_presented = 1'b0;
          step_ack($urandom_range(0, 5) == 0);
        end else begin
          model_cycle();
        end
        interrupt = 1'b0;
        begin_presented = 1'b0;
      end else begin
        if (choice < 5) begin
          mode.predictor = $urandom_range(0, 4) != 0;
          mode.backoff_limit = 3'($urandom_range(1, 6));
          mode.fallback_run = 8'($urandom_range(1, 6));
          mode.hold_cap = 16'($urandom_range(0, 3000));
          model_cycle();
        end else begin
          interrupt = $urandom_range(0, 50) == 0;
          begin_presented = 1'b1;
          #1;
          if (!begin_hold) begin
            begin_presented = 1'b0;
            model_cycle();
            interrupt = 1'b0;
            step_begin();
          end else begin
            model_cycle();
            interrupt = 1'b0;
            begin_presented = 1'b0;
          end
        end
      end
    end
    while (tx_state.active) step_commit();
    if (tx_state.aborted) step_ack(1'b0);
    idle(3);
    check(model_held_cycles != 0, "no held cycle in the random run");
    check_counters();
    end_test();
  endtask

  // cycle watchdog, so that a wait that never ends fails the run
  localparam longint unsigned WatchdogCycles = 64'd4_000_000;
  longint unsigned cycles_run = 0;

  always @(posedge clk) begin
    cycles_run <= cycles_run + 1;
    if (cycles_run == WatchdogCycles) begin
      $display("ERROR watchdog: no end after %0d cycles", WatchdogCycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $stop;
    end
  end

  initial begin
    clear_inputs();
    tx_state = '0;
    mode = '0;
    pair_cmd_valid = 1'b0;
    pair_cmd = '0;
    pair_interrupt = 1'b0;
    pair_abort_req = '0;
    pair_mode = '0;
    test_reset_values();
    test_average();
    test_run();
    test_draws();
    test_core_zero();
    test_seeds();
    test_hold_ends();
    test_random();
    test_pair_response_run();
    test_pair_hold();
    $display("cycles %0d", cycles_run);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $stop;
    end
    $finish;
  end

endmodule

module tb_tx_mgr;
  import ewh_pkg::*;

  localparam thread_t Thread = 1'b1;
  localparam int unsigned RandomCycles = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // stimulus
  logic cmd_valid;
  tx_cmd_t cmd;
  logic interrupt;
  abort_req_t [AbortSources-1:0] abort_req;
  logic sb_empty;
  logic sb_tx_owned;
  logic sb_committed;
  logic loads_busy;
  logic pipe_busy;
  logic load_presented;
  logic mode_write;
  logic [AbortCountWidth-1:0] consecutive_aborts;

  // design outputs
  logic cmd_ready;
  logic rsp_valid;
  tx_rsp_t rsp;
  tx_state_t state;
  logic begin_pulse;
  logic committing;
  logic commit_pulse;
  logic abort_pulse;
  logic release_pulse;
  abort_cause_e abort_cause;
  logic abort_winner_tx;

  ewh_tx_mgr u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .thread_i(Thread),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_o(cmd_ready),
      .cmd_i(cmd),
      .rsp_valid_o(rsp_valid),
      .rsp_o(rsp),
      .interrupt_i(interrupt),
      .abort_req_i(abort_req),
      .sb_empty_i(sb_empty),
      .sb_tx_owned_i(sb_tx_owned),
      .sb_committed_i(sb_committed),
      .tx_loads_busy_i(loads_busy),
      .pipe_loads_busy_i(pipe_busy),
      .load_presented_i(load_presented),
      .mode_write_i(mode_write),
      .consecutive_aborts_i(consecutive_aborts),
      .state_o(state),
      .begin_o(begin_pulse),
      .committing_o(committing),
      .commit_o(commit_pulse),
      .abort_o(abort_pulse),
      .release_o(release_pulse),
      .abort_cause_o(abort_cause),
      .abort_winner_tx_o(abort_winner_tx)
  );

  // reference model of one thread, from the command and abort tables of the specification
  typedef struct {
    tx_rsp_op_e op;
    tx_result_e result;
    abort_cause_e cause;
    logic [CodeWidth-1:0] code;
    line_addr_t line;
    logic [DepthWidth-1:0] depth;
    logic [AbortCountWidth-1:0] consecutive;
    longint due;
  } expect_t;

  int unsigned model_depth;
  bit model_aborted;
  bit model_draining;
  epoch_t model_epoch;
  abort_cause_e model_cause;
  line_addr_t model_line;
  logic [CodeWidth-1:0] model_code;
  int unsigned model_count;
  bit model_pending;
  tx_op_e model_pending_op;
  logic [CodeWidth-1:0] model_pending_code;
  longint model_pending_cycle;
  bit model_pipe_busy;
  // causes registered in the previous cycle by the interrupt input and by a command
  bit model_interrupt;
  epoch_t model_interrupt_epoch;
  bit model_command_abort;
  abort_cause_e model_command_cause;
  tx_op_e model_command_op;
  logic [CodeWidth-1:0] model_command_code;
  longint model_command_cycle;
  int unsigned committed_left;
  int unsigned cycles_out_of_reset;
  longint cycle;
  expect_t expected[$];

  int unsigned errors;
  int unsigned scenario_errors;
  int unsigned passed;
  int unsigned failed;

  // coverage of the interesting meetings
  int unsigned seen_nesting;
  int unsigned seen_aborted_answer;
  int unsigned seen_abort_cycle_command;
  int unsigned seen_commit_wait;
  int unsigned seen_commit;
  int unsigned seen_event;
  int unsigned seen_rank;
  int unsigned seen_error_rank;
  int unsigned seen_begin_held;
  int unsigned seen_begin_waited;
  int unsigned seen_commit_aborted;
  int unsigned seen_pipe_wait;
  int unsigned seen_stale;
  int unsigned seen_late_command;

  function automatic tx_rsp_op_e op_answer(tx_op_e op);
    case (op)
      TxBegin:  return RspBegin;
      TxCommit: return RspCommit;
      TxAbort:  return RspAbort;
      default:  return RspAck;
    endcase
  endfunction

  // the error cause goes ahead of every other, the rest rank by their code
  function automatic bit ranks_before(abort_cause_e first, abort_cause_e second);
    if (second == CauseNone) return first != CauseNone;
    if (first == CauseError) return second != CauseError;
    return second != CauseError && first < second;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  task automatic push_expect(tx_rsp_op_e op, tx_result_e result, abort_cause_e cause,
                             logic [CodeWidth-1:0] code, line_addr_t line, int unsigned depth,
                             longint accepted);
    expect_t item;
    item.op = op;
    item.result = result;
    item.cause = cause;
    item.code = code;
    item.line = line;
    item.depth = depth[DepthWidth-1:0];
    item.consecutive = model_count[AbortCountWidth-1:0];
    item.due = accepted + 4;
    expected.push_back(item);
  endtask

  // check and advance the model once per cycle, on values before the clock edge
  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_out_of_reset = 0;
    end else begin
      bit active;
      bit fire;
      bit ready_expected;
      abort_cause_e cause;
      line_addr_t line;
      logic [CodeWidth-1:0] code;
      bit abort_expected;
      bit commit_expected;
      bit begin_expected;
      bit release_expected;
      bit hold;
      bit execute;
      bit stale;
      bit winner;
      epoch_t epoch_now;
      abort_cause_e command_cause;
      int unsigned distinct;

      cycle++;
      active = model_depth != 0;
      epoch_now = model_epoch;
      stale = 0;

      // responses due from earlier cycles
      if (rsp_valid) begin
        if (expected.size() == 0) begin
          fail("response with nothing expected");
        end else begin
          expect_t item;
          item = expected.pop_front();
          if (rsp.thread != Thread || rsp.op != item.op || rsp.result != item.result ||
              rsp.cause != item.cause || rsp.code != item.code || rsp.line != item.line ||
              rsp.depth != item.depth || rsp.consecutive_aborts != item.consecutive) begin
            fail($sformatf(
                 "response %s/%s cause %0d code %0h depth %0d count %0d, expected %s/%s cause %0d code %0h depth %0d count %0d",
                 rsp.op.name(),
                 rsp.result.name(),
                 rsp.cause,
                 rsp.code,
                 rsp.depth,
                 rsp.consecutive_aborts,
                 item.op.name(),
                 item.result.name(),
                 item.cause,
                 item.code,
                 item.depth,
                 item.consecutive
                 ));
          end
          if (rsp.line != item.line) begin
            fail("response line");
          end
        end
      end
      if (expected.size() != 0 && expected[0].due < cycle) begin
        fail("response later than 4 cycles");
        void'(expected.pop_front());
      end

      // state seen by the other units
      if (state.active != active || state.aborted != model_aborted ||
          state.draining != model_draining || state.epoch != model_epoch ||
          state.depth != model_depth[DepthWidth-1:0]) begin
        fail($sformatf(
             "state a%0b x%0b d%0b e%0d n%0d, expected a%0b x%0b d%0b e%0d n%0d",
             state.active,
             state.aborted,
             state.draining,
             state.epoch,
             state.depth,
             active,
             model_aborted,
             model_draining,
             model_epoch,
             model_depth
             ));
      end

      // causes registered in the previous cycle, taken while the thread is active in their epoch
      cause = CauseNone;
      line = '0;
      code = '0;
      winner = 0;
      distinct = 0;
      if (active) begin
        for (int source = 0; source < AbortSources; source++) begin
          if (abort_req[source].valid && abort_req[source].cause != CauseNone) begin
            if (abort_req[source].epoch != model_epoch) begin
              stale = 1;
            end else begin
              if (cause != CauseNone && abort_req[source].cause != cause) distinct++;
              if (ranks_before(abort_req[source].cause, cause)) begin
                cause = abort_req[source].cause;
                line = abort_req[source].line;
                winner = abort_req[source].winner_tx;
              end
            end
          end
        end
        if (model_interrupt) begin
          if (model_interrupt_epoch != model_epoch) begin
            stale = 1;
          end else if (ranks_before(CauseInterrupt, cause)) begin
            if (cause != CauseNone) distinct++;
            cause = CauseInterrupt;
          end
        end
        if (model_command_abort && ranks_before(model_command_cause, cause)) begin
          if (cause != CauseNone) distinct++;
          cause = model_command_cause;
        end
      end
      if (cause == CauseExplicit) code = model_command_code;

      // readiness
      if (cycles_out_of_reset == 0 || model_pending || model_command_abort) begin
        ready_expected = 0;
      end else if (model_aborted) begin
        ready_expected = 1;
      end else if (active) begin
        // the load pipes count with their flags of the previous cycle
        ready_expected = !(cmd.op == TxCommit && model_depth == 1) ||
            (sb_tx_owned && !loads_busy && !model_pipe_busy && !load_presented) ||
            cause != CauseNone;
        if (cmd_valid && cmd.op == TxCommit && model_depth == 1 && sb_tx_owned && !loads_busy &&
            !load_presented && model_pipe_busy && !pipe_busy && cause == CauseNone) begin
          seen_pipe_wait++;
        end
      end else if (cmd.op == TxBegin) begin
        ready_expected = sb_empty && !model_draining && !sb_committed;
      end else begin
        ready_expected = 1;
      end
      if (cmd_ready != ready_expected) begin
        fail($sformatf("ready %0b for %s, expected %0b", cmd_ready, cmd.op.name(), ready_expected));
      end
      fire = cmd_valid && cmd_ready;
      if (cmd_valid && !cmd_ready && cmd.op == TxCommit && active) seen_commit_wait++;
      if (cmd_valid && !cmd_ready && cmd.op == TxBegin && !active) seen_begin_held++;

      // the command accepted in the previous cycle acts now, an outer BEGIN not beside a mode write
      hold = model_pending && model_pending_op == TxBegin && !active && !model_aborted &&
          mode_write;
      execute = model_pending && !hold;
      if (hold) seen_begin_waited++;

      if (!(cause inside {CauseConflict, CauseCapacity, CauseDisallowed, CauseError})) line = '0;

      abort_expected = active && cause != CauseNone;

      // ABORT and the eighth BEGIN decide an abort in their effect cycle, which lands in the next
      command_cause = CauseNone;
      if (execute && active && !abort_expected) begin
        if (model_pending_op == TxAbort) begin
          command_cause = CauseExplicit;
        end else if (model_pending_op == TxBegin && model_depth == 7) begin
          command_cause = CauseNesting;
        end
      end
      commit_expected = execute && active && model_pending_op == TxCommit && model_depth == 1 &&
          !abort_expected;
      begin_expected = execute && !active && !model_aborted && model_pending_op == TxBegin;
      release_expected = model_draining && !sb_committed;

      // the commit point itself
      if (committing != commit_expected) begin
        fail($sformatf("committing %0b", committing));
      end
      if (execute && active && model_pending_op == TxCommit && model_depth == 1 && abort_expected) begin
        seen_commit_aborted++;
      end
      if (abort_expected && abort_winner_tx != (cause == CauseConflict && winner)) begin
        fail($sformatf("winner flag %0b", abort_winner_tx));
      end
      if (stale && !abort_expected) seen_stale++;

      if (abort_pulse != abort_expected) fail($sformatf("abort %0b", abort_pulse));
      if (abort_expected && abort_cause != cause) begin
        fail($sformatf("abort cause %s, expected %s", abort_cause.name(), cause.name()));
      end
      if (commit_pulse != commit_expected) fail($sformatf("commit %0b", commit_pulse));
      if (begin_pulse != begin_expected) fail($sformatf("begin %0b", begin_pulse));
      if (release_pulse != release_expected) fail($sformatf("release %0b", release_pulse));
      if (abort_expected && distinct != 0) seen_rank++;
      if (abort_expected && distinct != 0 && cause == CauseError) seen_error_rank++;

      // effects and expected responses
      if (abort_expected) begin
        model_count++;
        if (model_command_abort) begin
          seen_late_command++;
          push_expect(op_answer(model_command_op), TxAborted, cause, code, line, 0,
                      model_command_cycle);
        end else if (execute) begin
          push_expect(op_answer(model_pending_op), TxAborted, cause, code, line, 0,
                      model_pending_cycle);
        end else if (fire) begin
          seen_abort_cycle_command++;
          push_expect(op_answer(cmd.op), TxAborted, cause, code, line, 0, cycle);
        end else begin
          seen_event++;
          push_expect(RspAbortEvent, TxAborted, cause, code, line, 0, cycle);
        end
        if (cause == CauseNesting) seen_nesting++;
        model_depth   = 0;
        model_aborted = 1;
        model_epoch++;
        model_cause = cause;
        model_line  = line;
        model_code  = code;
      end else if (execute && command_cause == CauseNone) begin
        longint accepted = model_pending_cycle;
        if (model_aborted) begin
          if (model_pending_op == TxAck) begin
            model_aborted = 0;
            push_expect(RspAck, TxOk, CauseNone, '0, '0, 0, accepted);
          end else begin
            seen_aborted_answer++;
            push_expect(op_answer(model_pending_op), TxAborted, model_cause, model_code, model_line,
                        0, accepted);
          end
        end else if (active) begin
          case (model_pending_op)
            TxBegin: begin
              model_depth++;
              push_expect(RspBegin, TxOk, CauseNone, '0, '0, model_depth, accepted);
            end
            TxCommit: begin
              model_depth--;
              if (model_depth == 0) begin
                seen_commit++;
                model_count = 0;
                model_draining = 1;
              end
              push_expect(RspCommit, TxOk, CauseNone, '0, '0, model_depth, accepted);
            end
            default:
            push_expect(op_answer(model_pending_op), TxError, CauseNone, '0, '0, model_depth,
                        accepted);
          endcase
        end else if (model_pending_op == TxBegin) begin
          model_depth = 1;
          push_expect(RspBegin, TxOk, CauseNone, '0, '0, 1, accepted);
        end else begin
          push_expect(op_answer(model_pending_op), TxError, CauseNone, '0, '0, 0, accepted);
        end
      end
      if (release_expected) model_draining = 0;
      model_pipe_busy = pipe_busy;

      // causes registered now, taken in the next cycle
      model_interrupt = interrupt && active;
      model_interrupt_epoch = epoch_now;
      model_command_abort = command_cause != CauseNone;
      if (model_command_abort) begin
        model_command_cause = command_cause;
        model_command_op = model_pending_op;
        model_command_code = model_pending_code;
        model_command_cycle = model_pending_cycle;
      end

      // command register
      if (fire && !abort_expected) begin
        model_pending = 1;
        model_pending_op = cmd.op;
        model_pending_code = cmd.code;
        model_pending_cycle = cycle;
      end else if (execute) begin
        model_pending = 0;
      end

      // the counter of the age unit as the design sees it
      if (abort_pulse) begin
        consecutive_aborts <= consecutive_aborts + 1'b1;
      end else if (commit_pulse) begin
        consecutive_aborts <= '0;
      end

      // committed stores of the store buffer
      if (commit_pulse) begin
        committed_left = $urandom_range(0, 6);
      end else if (committed_left != 0) begin
        committed_left--;
      end

      cycles_out_of_reset++;
    end
  end

  // stimulus, changed away from the clock edge
  int unsigned p_cmd;
  int unsigned p_cause;
  int unsigned p_interrupt;
  int unsigned p_owned;
  int unsigned p_begin;
  int unsigned p_ack;

  task automatic idle_inputs();
    cmd_valid = 0;
    cmd = '0;
    interrupt = 0;
    abort_req = '0;
    sb_empty = 1;
    sb_tx_owned = 1;
    loads_busy = 0;
    pipe_busy = 0;
    load_presented = 0;
    mode_write = 0;
  endtask

  task automatic random_inputs();
    int unsigned pick;
    cmd_valid = $urandom_range(0, 99) < p_cmd;
    cmd.thread = Thread;
    pick = $urandom_range(0, 99);
    if (pick < p_begin) cmd.op = TxBegin;
    else if (pick < p_begin + 30) cmd.op = TxCommit;
    else if (pick < p_begin + 30 + p_ack) cmd.op = TxAck;
    else cmd.op = TxAbort;
    cmd.code  = 8'($urandom);
    interrupt = $urandom_range(0, 999) < p_interrupt;
    for (int source = 0; source < AbortSources; source++) begin
      abort_req[source].valid = $urandom_range(0, 999) < p_cause;
      case ($urandom_range(
          0, 4
      ))
        0: abort_req[source].cause = CauseConflict;
        1: abort_req[source].cause = CauseCapacity;
        2: abort_req[source].cause = CauseDisallowed;
        3: abort_req[source].cause = CauseError;
        default: abort_req[source].cause = CauseNone;
      endcase
      abort_req[source].line = line_addr_t'({$urandom, $urandom});
      abort_req[source].epoch = ($urandom_range(0, 3) == 0) ? model_epoch - epoch_t'(1) : model_epoch;
      abort_req[source].winner_tx = 1'($urandom);
    end
    sb_tx_owned = $urandom_range(0, 99) < p_owned;
    loads_busy = $urandom_range(0, 99) < 20;
    pipe_busy = $urandom_range(0, 99) < 20;
    load_presented = $urandom_range(0, 99) < 20;
    sb_empty = committed_left == 0 && $urandom_range(0, 99) < 70;
    mode_write = !mode_write && $urandom_range(0, 99) < 5;

    // no load or store of the thread while its command awaits the response
    if (model_pending && model_pending_op == TxBegin) sb_empty = 1;
    if (model_pending && model_pending_op == TxCommit) begin
      sb_tx_owned = 1;
      loads_busy = 0;
      pipe_busy = 0;
      load_presented = 0;
    end
  endtask

  always @(negedge clk) begin
    sb_committed = committed_left != 0;
  end

  task automatic step(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // one command, held until accepted
  task automatic command(tx_op_e op, logic [CodeWidth-1:0] code = '0);
    @(negedge clk);
    cmd_valid = 1;
    cmd.thread = Thread;
    cmd.op = op;
    cmd.code = code;
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 0;
  endtask

  // a registered cause of the current transaction, as a source drives it
  function automatic abort_req_t cause_of(abort_cause_e cause, line_addr_t line,
                                          logic winner_tx = 1'b0);
    abort_req_t request;
    request.valid = 1'b1;
    request.cause = cause;
    request.line = line;
    request.epoch = model_epoch;
    request.winner_tx = winner_tx;
    return request;
  endfunction

  task automatic raise(abort_source_e source, abort_cause_e cause, line_addr_t line);
    abort_req[source] = cause_of(cause, line);
    @(negedge clk);
    abort_req[source] = '0;
  endtask

  task automatic finish_scenario(string name);
    step(8);
    if (expected.size() != 0) fail("responses missing at the end");
    if (errors == scenario_errors) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
    scenario_errors = errors;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 0;
    idle_inputs();
    step(3);
    if (cmd_ready || rsp_valid || abort_pulse || commit_pulse) fail("outputs active in reset");
    rst_n = 1;
    model_depth = 0;
    model_aborted = 0;
    model_draining = 0;
    model_epoch = '0;
    model_count = 0;
    model_pending = 0;
    model_pipe_busy = 0;
    model_interrupt = 0;
    model_command_abort = 0;
    committed_left = 0;
    consecutive_aborts = '0;
    expected.delete();
  endtask

  initial begin
    idle_inputs();
    consecutive_aborts = '0;
    cycle = 0;
    do_reset();

    // nesting to depth 7, then the eighth BEGIN
    for (int level = 0; level < 8; level++) command(TxBegin);
    step(2);
    command(TxAck);
    for (int level = 0; level < 3; level++) command(TxBegin);
    for (int level = 0; level < 3; level++) command(TxCommit);
    command(TxCommit);
    command(TxAbort, 8'h11);
    command(TxAck);
    finish_scenario("nesting and errors outside a transaction");

    // commands in every cycle between an abort and its ACK are answered aborted
    for (int gap = 0; gap < 6; gap++) begin
      command(TxBegin);
      command(TxBegin);
      step(1);
      abort_req[SourceSnoop] = cause_of(CauseConflict, 34'h12345);
      if (gap == 0) begin
        // in the abort cycle itself
        cmd_valid = 1;
        cmd.op = tx_op_e'(gap % 3);
        @(negedge clk);
        cmd_valid = 0;
        abort_req = '0;
      end else begin
        @(negedge clk);
        abort_req = '0;
        step(gap - 1);
        command(TxBegin);
        command(TxCommit);
        command(TxAbort, 8'h5a);
      end
      command(TxAck);
      command(TxAck);
    end
    finish_scenario("aborted state until ACK");

    // the outer COMMIT waits for ownership and loads, then drains
    command(TxBegin);
    sb_tx_owned = 0;
    loads_busy  = 1;
    fork
      command(TxCommit);
      begin
        step(5);
        sb_tx_owned = 1;
        step(3);
        loads_busy = 0;
      end
    join
    step(12);
    finish_scenario("commit waits for the store buffer");

    // a COMMIT held for ownership is answered by the abort that meets it
    command(TxBegin);
    sb_tx_owned = 0;
    fork
      command(TxCommit);
      begin
        step(3);
        raise(SourceMshr, CauseCapacity, 34'h3_0000_0001);
      end
    join
    sb_tx_owned = 1;
    command(TxAck);
    finish_scenario("abort meets a held commit");

    // the pipe flags count a cycle late, a presented load at once
    command(TxBegin);
    pipe_busy = 1;
    load_presented = 1;
    fork
      command(TxCommit);
      begin
        step(2);
        load_presented = 0;
        step(2);
        pipe_busy = 0;
      end
    join
    step(4);
    finish_scenario("commit waits for the load pipes");

    // A snoop's abort arrives a cycle after its decision. In the COMMIT's effect cycle it
    // wins over the commit point, and a second cause of that cycle ranks with it.
    command(TxBegin);
    command(TxCommit);
    if (!committing) fail("no committing flag in the commit effect cycle");
    abort_req[SourceSnoop] = cause_of(CauseConflict, 34'h5);
    @(negedge clk);
    abort_req = '0;
    command(TxAck);
    command(TxBegin);
    command(TxAbort, 8'h3c);
    abort_req[SourceSnoop] = cause_of(CauseConflict, 34'h6);
    abort_req[SourceLoad] = cause_of(CauseConflict, 34'h7);
    interrupt = 1;
    @(negedge clk);
    abort_req = '0;
    interrupt = 0;
    command(TxAck);
    command(TxBegin);
    command(TxAbort, 8'h3d);
    @(negedge clk);
    abort_req[SourceSnoop] = cause_of(CauseConflict, 34'h8);
    @(negedge clk);
    abort_req = '0;
    command(TxAck);
    finish_scenario("snoop abort after its decision");

    // ranking within one cycle and first cause across cycles
    command(TxBegin);
    @(negedge clk);
    abort_req[SourceStore] = cause_of(CauseDisallowed, 34'h1);
    abort_req[SourceLoad] = cause_of(CauseConflict, 34'h2);
    abort_req[SourceDrain] = cause_of(CauseConflict, 34'h3);
    interrupt = 1;
    @(negedge clk);
    abort_req = '0;
    abort_req[SourceSnoop] = cause_of(CauseConflict, 34'h4);
    @(negedge clk);
    abort_req = '0;
    interrupt = 0;
    command(TxAck);
    command(TxBegin);
    interrupt = 1;
    step(2);
    interrupt = 0;
    command(TxAck);
    finish_scenario("cause ranking");

    // an error cause goes ahead of a conflict, the interrupt and an explicit ABORT of the same
    // cycle, keeps its line and never reports a transactional winner
    command(TxBegin);
    @(negedge clk);
    abort_req[SourceLoad] = cause_of(CauseConflict, 34'h41, 1'b1);
    abort_req[SourceDrain] = cause_of(CauseError, 34'h2_0000_0042);
    interrupt = 1;
    @(negedge clk);
    abort_req = '0;
    interrupt = 0;
    command(TxAck);
    command(TxBegin);
    command(TxAbort, 8'h19);
    abort_req[SourceStore] = cause_of(CauseDisallowed, 34'h43);
    abort_req[SourceLoad] = cause_of(CauseError, 34'h44);
    @(negedge clk);
    abort_req = '0;
    command(TxAck);
    command(TxBegin);
    @(negedge clk);
    abort_req[SourceMshr] = cause_of(CauseError, 34'h45);
    @(negedge clk);
    abort_req = '0;
    abort_req[SourceSnoop] = cause_of(CauseConflict, 34'h46, 1'b1);
    @(negedge clk);
    abort_req = '0;
    command(TxAck);
    finish_scenario("error cause ranking");

    // causes in adjacent cycles: the second is decided in the abort cycle of the first and
    // carries the old epoch, so the reported cause is the first in both orders
    command(TxBegin);
    interrupt = 1;
    @(negedge clk);
    interrupt = 0;
    abort_req[SourceDrain] = cause_of(CauseConflict, 34'h21, 1'b1);
    @(negedge clk);
    abort_req = '0;
    command(TxAck);
    command(TxBegin);
    abort_req[SourceMshr] = cause_of(CauseCapacity, 34'h22);
    interrupt = 1;
    @(negedge clk);
    abort_req = '0;
    @(negedge clk);
    interrupt = 0;
    command(TxAck);
    finish_scenario("causes in adjacent cycles");

    // a cause of an earlier epoch never aborts, and the winner flag follows the reported cause
    command(TxBegin);
    abort_req[SourceMshr] = cause_of(CauseConflict, 34'h31, 1'b1);
    abort_req[SourceMshr].epoch = model_epoch - epoch_t'(1);
    step(1);
    abort_req = '0;
    step(2);
    if (!state.active) fail("a cause of an earlier epoch aborted the transaction");
    abort_req[SourceLoad] = cause_of(CauseConflict, 34'h32, 1'b0);
    abort_req[SourceMshr] = cause_of(CauseConflict, 34'h33, 1'b1);
    abort_req[SourceStore] = cause_of(CauseDisallowed, 34'h34);
    @(negedge clk);
    abort_req = '0;
    command(TxAck);
    command(TxBegin);
    abort_req[SourceSnoop] = cause_of(CauseCapacity, 34'h35, 1'b1);
    abort_req[SourceDrain] = cause_of(CauseConflict, 34'h36, 1'b1);
    @(negedge clk);
    abort_req = '0;
    command(TxAck);
    finish_scenario("epoch and winner flag");

    // BEGIN held by a committed drain and a busy store buffer, then delayed by mode writes
    command(TxBegin);
    command(TxCommit);
    fork
      command(TxBegin);
      begin
        sb_empty = 0;
        step(4);
        sb_empty = 1;
        repeat (4) begin
          mode_write = 1;
          step(1);
          mode_write = 0;
          step(1);
        end
      end
    join
    command(TxAbort, 8'h77);
    command(TxAck);
    finish_scenario("begin conditions");

    // reset in mid-transaction, then a BEGIN in the first cycle it can be taken
    command(TxBegin);
    command(TxBegin);
    do_reset();
    command(TxBegin);
    command(TxCommit);
    finish_scenario("reset");

    // random traffic with several mixes
    for (int mix = 0; mix < 4; mix++) begin
      p_cmd = 30 + 20 * mix;
      p_cause = (mix == 1) ? 40 : 6;
      p_interrupt = (mix == 2) ? 30 : 2;
      p_owned = (mix == 3) ? 30 : 80;
      p_begin = 40;
      p_ack = 15;
      repeat (RandomCycles / 4) begin
        @(negedge clk);
        random_inputs();
      end
      @(negedge clk);
      idle_inputs();
      finish_scenario($sformatf("random mix %0d", mix));
    end

    if (seen_nesting == 0 || seen_aborted_answer == 0 || seen_abort_cycle_command == 0 ||
        seen_commit_wait == 0 || seen_commit == 0 || seen_event == 0 || seen_rank == 0 ||
        seen_begin_held == 0 || seen_begin_waited == 0 || seen_commit_aborted == 0 ||
        seen_pipe_wait == 0 || seen_stale == 0 || seen_late_command == 0 ||
        seen_error_rank == 0) begin
      $display(
          "coverage hole: nesting %0d aborted %0d abort-cycle %0d commit-wait %0d commit %0d event %0d rank %0d begin-held %0d begin-waited %0d commit-aborted %0d pipe-wait %0d stale %0d late-command %0d error-rank %0d",
          seen_nesting, seen_aborted_answer, seen_abort_cycle_command, seen_commit_wait,
          seen_commit, seen_event, seen_rank, seen_begin_held, seen_begin_waited,
          seen_commit_aborted, seen_pipe_wait, seen_stale, seen_late_command, seen_error_rank);
      failed++;
    end else begin
      $display(
          "covered: nesting %0d aborted %0d abort-cycle %0d commit-wait %0d commit %0d event %0d rank %0d begin-held %0d begin-waited %0d commit-aborted %0d pipe-wait %0d stale %0d late-command %0d error-rank %0d",
          seen_nesting, seen_aborted_answer, seen_abort_cycle_command, seen_commit_wait,
          seen_commit, seen_event, seen_rank, seen_begin_held, seen_begin_waited,
          seen_commit_aborted, seen_pipe_wait, seen_stale, seen_late_command, seen_error_rank);
      passed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

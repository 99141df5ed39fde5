module ewh_tx_mgr
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type tx_cmd_t = ewh_pkg::tx_cmd_t,
    parameter type tx_rsp_t = ewh_pkg::tx_rsp_t
) (
    input logic    clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input thread_t thread_i,

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    input  tx_cmd_t cmd_i,
    output logic    rsp_valid_o,
    output tx_rsp_t rsp_o,

    input logic                          interrupt_i,
    input abort_req_t [AbortSources-1:0] abort_req_i,

    input logic                       sb_empty_i,
    input logic                       sb_tx_owned_i,
    input logic                       sb_committed_i,
    input logic                       tx_loads_busy_i,
    input logic                       pipe_loads_busy_i,
    input logic                       load_presented_i,
    input logic                       mode_write_i,
    input logic [AbortCountWidth-1:0] consecutive_aborts_i,
    input logic                       begin_hold_i,
    input logic [RunWidth-1:0]        abort_run_i,
    input retry_hint_e                retry_hint_i,

    output tx_state_t    state_o,
    output logic         begin_o,
    output logic         committing_o,
    output logic         commit_o,
    output logic         abort_o,
    output logic         release_o,
    output abort_cause_e abort_cause_o,
    output logic         abort_winner_tx_o,
    output logic         ack_o,
    output logic         ack_abandon_o
);

  typedef logic [DepthWidth-1:0] depth_t;
  typedef logic [CodeWidth-1:0] code_t;

  localparam int unsigned CauseCodes = int'(CauseError);

  localparam depth_t MaxDepth = depth_t'(Cfg.MaxNesting);

  logic running_q;
  depth_t depth_q;
  logic aborted_q;
  logic draining_q;
  epoch_t epoch_q;
  abort_cause_e cause_q;
  line_addr_t line_q;
  code_t code_q;
  logic rsp_valid_q;
  tx_rsp_t rsp_q;

  // accepted command, acted on in the next cycle
  logic pending_q;
  tx_op_e pending_op_q;
  code_t pending_code_q;
  logic pending_abandon_q;

  logic active;
  logic cmd_fire;
  logic cmd_hold;
  logic execute;
  logic answer;
  tx_op_e answer_op;
  logic is_begin;
  logic is_commit;
  logic is_abort;
  logic is_ack;
  logic outer_commit_presented;
  logic commit_ready;
  logic begin_ready;

  // registered causes of other units, the interrupt and the commands
  logic [CauseCodes:1] raised;
  line_addr_t [CauseCodes:1] raised_line;
  logic raised_winner_tx;
  abort_cause_e cause;
  line_addr_t cause_line;
  code_t cause_code;

  logic interrupt_q;
  epoch_t interrupt_epoch_q;
  logic command_abort;
  abort_cause_e command_cause;
  logic command_abort_q;
  abort_cause_e command_cause_q;
  tx_op_e command_op_q;
  code_t command_code_q;

  logic rsp_load;
  tx_rsp_t rsp_next;

  assign active = depth_q != '0;

  // The abort cycle takes only causes registered for the transaction of this epoch. A cause
  // decided in an abort cycle carries the old epoch and is dropped here.
  always_comb begin
    raised = '0;
    raised_line = '0;
    raised_winner_tx = 1'b0;
    for (int source = AbortSources - 1; source >= 0; source--) begin
      if (abort_req_i[source].valid && abort_req_i[source].cause != CauseNone &&
          abort_req_i[source].epoch == epoch_q) begin
        raised[abort_req_i[source].cause] = 1'b1;
        raised_line[abort_req_i[source].cause] = abort_req_i[source].line;
        if (abort_req_i[source].cause == CauseConflict) begin
          raised_winner_tx = abort_req_i[source].winner_tx;
        end
      end
    end
    if (interrupt_q && interrupt_epoch_q == epoch_q) begin
      raised[CauseInterrupt] = 1'b1;
    end
    if (command_abort_q) begin
      raised[command_cause_q] = 1'b1;
    end
  end

  assign abort_o = active && (raised != '0);

  // error first, then the lowest code
  always_comb begin
    cause = CauseNone;
    cause_line = '0;
    for (int code = CauseCodes - 1; code >= 1; code--) begin
      if (raised[code]) begin
        cause = abort_cause_e'(code);
        cause_line = raised_line[code];
      end
    end
    if (raised[CauseError]) begin
      cause = CauseError;
      cause_line = raised_line[CauseError];
    end
    if (!(cause inside {CauseConflict, CauseCapacity, CauseDisallowed, CauseError})) begin
      cause_line = '0;
    end
    cause_code = cause == CauseExplicit ? command_code_q : '0;
  end

  // The load pipes' busy flags are taken a cycle late, because this cycle's load acceptance
  // hangs on the macro scheduler. A load presented for the thread stands in for that acceptance.
  logic pipe_loads_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_loads_busy_q <= 1'b0;
    end else begin
      pipe_loads_busy_q <= pipe_loads_busy_i;
    end
  end

  // acceptance of the presented command
  logic loads_busy;

  assign loads_busy = tx_loads_busy_i || pipe_loads_busy_q || load_presented_i;
  assign outer_commit_presented = cmd_i.op == TxCommit && depth_q == depth_t'(1);
  assign commit_ready = !outer_commit_presented || (sb_tx_owned_i && !loads_busy) || abort_o;
  assign begin_ready = cmd_i.op != TxBegin ||
      (sb_empty_i && !draining_q && !sb_committed_i && !begin_hold_i);

  // a command that raised an abort waits for its answer in the abort cycle
  always_comb begin
    if (!running_q || pending_q || command_abort_q) begin
      cmd_ready_o = 1'b0;
    end else if (aborted_q) begin
      cmd_ready_o = 1'b1;
    end else if (active) begin
      cmd_ready_o = commit_ready;
    end else begin
      cmd_ready_o = begin_ready;
    end
  end

  assign cmd_fire = cmd_valid_i && cmd_ready_o;

  // decode of the accepted command
  assign is_begin = pending_op_q == TxBegin;
  assign is_commit = pending_op_q == TxCommit;
  assign is_abort = pending_op_q == TxAbort;
  assign is_ack = pending_op_q == TxAck;

  // An outer BEGIN waits out a mode write so that the write never meets a transaction start.
  // APB access phases are never back to back, so the wait is one cycle at most.
  assign cmd_hold = is_begin && !active && !aborted_q && mode_write_i;
  assign execute = pending_q && !cmd_hold;

  // ABORT and BEGIN at the deepest level decide an abort in their effect cycle, which lands in
  // the next cycle like any other cause. In an abort cycle the command is answered with that
  // abort instead.
  always_comb begin
    command_cause = CauseNone;
    if (execute && active && !abort_o) begin
      if (is_abort) begin
        command_cause = CauseExplicit;
      end else if (is_begin && depth_q == MaxDepth) begin
        command_cause = CauseNesting;
      end
    end
  end

  assign command_abort = command_cause != CauseNone;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interrupt_q <= 1'b0;
      interrupt_epoch_q <= '0;
      command_abort_q <= 1'b0;
      command_cause_q <= CauseNone;
      command_op_q <= TxBegin;
      command_code_q <= '0;
    end else begin
      interrupt_q <= interrupt_i && active;
      interrupt_epoch_q <= epoch_q;
      command_abort_q <= command_abort;
      if (command_abort) begin
        command_cause_q <= command_cause;
        command_op_q <= pending_op_q;
        command_code_q <= pending_code_q;
      end
    end
  end

  // the registered outer COMMIT reaches its commit point, unless an abort lands
  assign committing_o = pending_q && is_commit && depth_q == depth_t'(1) && !abort_o;

  assign abort_cause_o = cause;
  assign abort_winner_tx_o = cause == CauseConflict && raised_winner_tx;
  assign ack_o = execute && aborted_q && is_ack;
  assign ack_abandon_o = ack_o && pending_abandon_q;
  assign commit_o = execute && active && is_commit && depth_q == depth_t'(1) && !abort_o;
  assign begin_o = execute && !active && !aborted_q && is_begin;
  assign release_o = draining_q && !sb_committed_i;

  // A command that acts in an abort cycle, or is accepted in one, never reaches the register.
  // It is answered with that abort at once, which also stands for the abort event.
  assign answer = execute || (cmd_fire && abort_o) || command_abort_q;

  always_comb begin
    if (command_abort_q) begin
      answer_op = command_op_q;
    end else if (pending_q) begin
      answer_op = pending_op_q;
    end else begin
      answer_op = cmd_i.op;
    end
  end

  // response of this cycle, driven in the next
  always_comb begin
    rsp_load = 1'b0;
    rsp_next = rsp_q;
    rsp_next.thread = thread_i;
    rsp_next.op = tx_rsp_op_e'({1'b0, answer_op});
    rsp_next.result = TxOk;
    rsp_next.cause = CauseNone;
    rsp_next.code = '0;
    rsp_next.line = '0;
    rsp_next.depth = depth_q;
    rsp_next.consecutive_aborts = '0;

    if (abort_o) begin
      rsp_load = 1'b1;
      if (!answer) begin
        rsp_next.op = RspAbortEvent;
      end
      rsp_next.result = TxAborted;
      rsp_next.cause  = cause;
      rsp_next.code   = cause_code;
      rsp_next.line   = cause_line;
      rsp_next.depth  = '0;
    end else if (execute && !command_abort) begin
      rsp_load = 1'b1;
      if (aborted_q) begin
        rsp_next.depth = '0;
        if (!is_ack) begin
          rsp_next.result = TxAborted;
          rsp_next.cause  = cause_q;
          rsp_next.code   = code_q;
          rsp_next.line   = line_q;
        end
      end else if (active) begin
        if (is_begin) begin
          rsp_next.depth = depth_q + depth_t'(1);
        end else if (is_commit) begin
          rsp_next.depth = depth_q - depth_t'(1);
        end else begin
          rsp_next.result = TxError;
        end
      end else if (is_begin) begin
        rsp_next.depth = depth_t'(1);
      end else begin
        rsp_next.result = TxError;
      end
    end
  end

  // command register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_op_q <= TxBegin;
      pending_code_q <= '0;
      pending_abandon_q <= 1'b0;
    end else begin
      if (cmd_fire && !abort_o) begin
        pending_q <= 1'b1;
        pending_op_q <= cmd_i.op;
        pending_code_q <= cmd_i.code;
        pending_abandon_q <= cmd_i.abandon;
      end else if (execute) begin
        pending_q <= 1'b0;
      end
    end
  end

  // thread state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      depth_q <= '0;
      aborted_q <= 1'b0;
      draining_q <= 1'b0;
      epoch_q <= '0;
      cause_q <= CauseNone;
      line_q <= '0;
      code_q <= '0;
    end else begin
      running_q <= 1'b1;

      if (abort_o) begin
        depth_q <= '0;
        aborted_q <= 1'b1;
        epoch_q <= epoch_q + epoch_t'(1);
        cause_q <= cause;
        line_q <= cause_line;
        code_q <= cause_code;
      end else if (execute && !command_abort) begin
        if (aborted_q) begin
          if (is_ack) begin
            aborted_q <= 1'b0;
          end
        end else if (active) begin
          if (is_begin) begin
            depth_q <= depth_q + depth_t'(1);
          end else if (is_commit) begin
            depth_q <= depth_q - depth_t'(1);
          end
        end else if (is_begin) begin
          depth_q <= depth_t'(1);
        end
      end

      if (commit_o) begin
        draining_q <= 1'b1;
      end else if (release_o) begin
        draining_q <= 1'b0;
      end
    end
  end

  // response register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      rsp_valid_q <= rsp_load;
      if (rsp_load) begin
        rsp_q <= rsp_next;
      end
    end
  end

  // the abort counter has counted the abort by the response cycle
  always_comb begin
    rsp_o = rsp_q;
    rsp_o.consecutive_aborts = consecutive_aborts_i;
    rsp_o.run = abort_run_i;
    rsp_o.hint = retry_hint_i;
  end

  assign rsp_valid_o = rsp_valid_q;

  assign state_o.active = active;
  assign state_o.aborted = aborted_q;
  assign state_o.draining = draining_q;
  assign state_o.epoch = epoch_q;
  assign state_o.depth = depth_q;

  // verilator lint_off UNUSEDSIGNAL
  // commands reach this thread's manager already routed by their thread field
  logic unused_thread;
  assign unused_thread = ^cmd_i.thread;
  // verilator lint_on UNUSEDSIGNAL

  if ((Cfg.MaxNesting < 1) || (Cfg.MaxNesting >= 2 ** DepthWidth)) begin : g_depth_check
    $error("MaxNesting must lie between 1 and 7");
  end

  // the ranking takes error as the code above every other cause
  if (CauseCodes != AbortCauses) begin : g_cause_check
    $error("the error cause must follow the other abort causes");
  end

`ifndef SYNTHESIS
  // previous-cycle copies for the properties
  logic abort_d_q;
  epoch_t epoch_d_q;
  logic [2:0] rsp_wait_q;
  logic [2:0] event_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_d_q <= 1'b0;
      epoch_d_q <= '0;
      rsp_wait_q <= '0;
      event_wait_q <= '0;
    end else begin
      abort_d_q <= abort_o;
      epoch_d_q <= epoch_q;
      if (cmd_fire) begin
        rsp_wait_q <= 3'd1;
      end else if (rsp_valid_o && rsp_o.op != RspAbortEvent) begin
        rsp_wait_q <= '0;
      end else if (rsp_wait_q != '0 && rsp_wait_q != '1) begin
        rsp_wait_q <= rsp_wait_q + 3'd1;
      end
      if (abort_o && !answer) begin
        event_wait_q <= 3'd1;
      end else if (rsp_valid_o && rsp_o.op == RspAbortEvent) begin
        event_wait_q <= '0;
      end else if (event_wait_q != '0 && event_wait_q != '1) begin
        event_wait_q <= event_wait_q + 3'd1;
      end
    end
  end

  // abort cycle lasts one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(abort_o && abort_d_q));

  // epoch steps exactly after each abort cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   epoch_q == epoch_d_q + epoch_t'(abort_d_q));

  // no commit point while aborting or aborted
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_o && (aborted_q || abort_o)));

  // command and event responses within 4 cycles
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_wait_q <= 3'd4);
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_wait_q <= 3'd4);

  // a command is not accepted while another awaits its response
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(cmd_fire && rsp_wait_q != '0 && !(rsp_valid_o && rsp_o.op != RspAbortEvent)));

  // an accepted command acts in the next cycle, an outer BEGIN at most one cycle later
  logic hold_d_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_d_q <= 1'b0;
    end else begin
      hold_d_q <= pending_q && cmd_hold;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pending_q && cmd_hold && hold_d_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(begin_o && mode_write_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmd_fire && pending_q));

  // state encoding
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(active && (aborted_q || draining_q)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(aborted_q && draining_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(abort_o && !active));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(release_o && commit_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(begin_o && !sb_empty_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_o && !sb_tx_owned_i));

  // committing marks exactly the commit point
  assert property (@(posedge clk_i) disable iff (!rst_ni) committing_o == commit_o);

  // no commit point beside a registered cause of this transaction
  for (genvar source = 0; source < AbortSources; source++) begin : g_source_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     abort_req_i[source].valid && abort_req_i[source].cause != CauseNone &&
                     abort_req_i[source].epoch == epoch_q && active |-> abort_o && !commit_o);
  end

  // abort only from a source cause of this epoch or from the interrupt or a command a cycle ago
  logic source_live;

  always_comb begin
    source_live = 1'b0;
    for (int source = 0; source < AbortSources; source++) begin
      source_live = source_live || (abort_req_i[source].valid &&
          abort_req_i[source].cause != CauseNone && abort_req_i[source].epoch == epoch_q);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   abort_o |-> source_live || $past(interrupt_i || command_abort));
`endif

endmodule

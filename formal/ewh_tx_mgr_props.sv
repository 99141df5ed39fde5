module ewh_tx_mgr_props
  import ewh_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // taken for a uniform parameter list
    parameter ewh_cfg_t Cfg = DefaultCfg,
    // verilator lint_on UNUSEDPARAM
    parameter type tx_cmd_t = ewh_pkg::tx_cmd_t,
    parameter type tx_rsp_t = ewh_pkg::tx_rsp_t,
    parameter int unsigned ResponseBound = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // verilator lint_off UNUSEDSIGNAL
    // only the op, the state flags and the epoch are followed
    input logic      cmd_valid_i,
    input logic      cmd_ready_i,
    input tx_cmd_t   cmd_i,
    input logic      rsp_valid_i,
    input tx_rsp_t   rsp_i,
    input tx_state_t state_i,
    input logic      commit_i,
    input logic      abort_i,
    input logic      interrupt_i,
    input abort_req_t [AbortSources-1:0] abort_req_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned Slots = ResponseBound;
  localparam int unsigned CountWidth = $clog2(Slots + 1);
  localparam int unsigned AgeWidth = $clog2(ResponseBound + 2);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [AgeWidth-1:0] age_t;

  // an expected response: the answer to a command, or an abort event
  typedef struct packed {
    logic   event_only;
    tx_op_e op;
    age_t   age;
  } expect_t;

  logic    accepted;
  logic    accepted_q;
  tx_op_e  accepted_op_q;
  logic    expect_push;
  expect_t expect_new;
  logic    expect_pop;
  logic    response_matches;
  logic    command_open;

  expect_t [Slots-1:0] expect_q;
  count_t expect_count_q;

  assign accepted = cmd_valid_i && cmd_ready_i;

  // A command accepted in the abort cycle, acting in it, or whose own abort lands in it, is
  // answered with the abort, so no event follows. Such a command is still awaiting its answer.
  always_comb begin
    command_open = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      if ((count_t'(slot) < expect_count_q) && !expect_q[slot].event_only &&
          !((slot == 0) && expect_pop)) begin
        command_open = 1'b1;
      end
    end
  end

  assign expect_push = accepted || (abort_i && !command_open);
  assign expect_new = '{event_only: !accepted, op: cmd_i.op, age: age_t'(1)};
  assign expect_pop = rsp_valid_i && (expect_count_q != '0);

  always_comb begin
    if (expect_q[0].event_only) begin
      response_matches = rsp_i.op == RspAbortEvent;
    end else begin
      response_matches = rsp_i.op == tx_rsp_op_e'({1'b0, expect_q[0].op});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
      expect_count_q <= '0;
    end else begin
      expect_t [Slots-1:0] queue;
      count_t count;
      queue = expect_q;
      count = expect_count_q;

      // age, then retire the head, then append
      for (int slot = 0; slot < Slots; slot++) begin
        if (count_t'(slot) < count && queue[slot].age != '1) begin
          queue[slot].age = queue[slot].age + age_t'(1);
        end
      end
      if (expect_pop) begin
        for (int slot = 0; slot < Slots - 1; slot++) begin
          queue[slot] = queue[slot+1];
        end
        queue[Slots-1] = '0;
        count = count - count_t'(1);
      end
      if (expect_push && (count != count_t'(Slots))) begin
        queue[count] = expect_new;
        count = count + count_t'(1);
      end

      expect_q <= queue;
      expect_count_q <= count;
    end
  end

  // previous cycle
  logic   past_valid_q;
  logic   abort_q;
  epoch_t epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      abort_q <= 1'b0;
      epoch_q <= '0;
      accepted_q <= 1'b0;
      accepted_op_q <= TxBegin;
    end else begin
      past_valid_q <= 1'b1;
      abort_q <= abort_i;
      epoch_q <= state_i.epoch;
      accepted_q <= accepted && !abort_i;
      accepted_op_q <= cmd_i.op;
    end
  end

  // causes of this cycle as the sources registered them, and the interrupt and commands before
  logic source_live;
  logic interrupt_q;
  logic accepted_abort_q;
  logic accepted_abort_d_q;

  always_comb begin
    source_live = 1'b0;
    for (int source = 0; source < AbortSources; source++) begin
      if (abort_req_i[source].valid && (abort_req_i[source].cause != CauseNone) &&
          (abort_req_i[source].epoch == state_i.epoch)) begin
        source_live = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interrupt_q <= 1'b0;
      accepted_abort_q <= 1'b0;
      accepted_abort_d_q <= 1'b0;
    end else begin
      interrupt_q <= interrupt_i;
      accepted_abort_q <= accepted && !abort_i && (cmd_i.op inside {TxAbort, TxBegin});
      accepted_abort_d_q <= accepted_abort_q;
    end
  end

  // a registered cause of the current epoch aborts an active thread in the cycle it arrives
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(source_live && state_i.active) || abort_i);

  // an abort follows a cause: a source's of this epoch, the interrupt a cycle before, or an
  // ABORT or BEGIN accepted two cycles before
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !abort_i || source_live || interrupt_q || accepted_abort_d_q);

  // abort is a one-cycle pulse
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(abort_i && abort_q));

  // the epoch steps by one after each abort cycle and at no other time
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !past_valid_q || (state_i.epoch == epoch_q + epoch_t'(abort_q)));

  // no commit point in the abort cycle or the aborted state
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(commit_i && (abort_i || state_i.aborted)));

  // the commit point is the cycle after the COMMIT was accepted, never the cycle of acceptance
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !commit_i || (accepted_q && (accepted_op_q == TxCommit) && !accepted));

  // every command and abort event is answered one to four cycles later, in order, once
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (expect_count_q == '0) || (expect_q[0].age <= age_t'(ResponseBound)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rsp_valid_i && (expect_count_q == '0)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !expect_pop || response_matches);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(expect_push && !expect_pop && (expect_count_q == count_t'(Slots))));

endmodule

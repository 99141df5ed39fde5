module ewh_retry_pred_formal
  import ewh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input core_id_t  core_id_i,
    input thread_t   thread_i,
    input mode_cfg_t mode_i,
    input logic      interrupt_i,

    input tx_state_t    tx_state_i,
    input logic         begin_i,
    input logic         commit_i,
    input logic         abort_i,
    input abort_cause_e abort_cause_i,
    input logic         abort_winner_tx_i,
    input logic         ack_abandon_i,
    input logic         begin_presented_i
);

  // reset in the first cycle only, core and thread fixed, settings in the register ranges
  logic     started_q = 1'b0;
  core_id_t core_id_q;
  thread_t  thread_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    core_id_q <= core_id_i;
    thread_q  <= thread_i;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (started_q) begin
      assume (core_id_i == core_id_q);
      assume (thread_i == thread_q);
    end
    assume (mode_i.backoff_limit >= BackoffLimitWidth'(1));
    assume (mode_i.backoff_limit <= BackoffLimitWidth'(6));
    assume (mode_i.fallback_run != '0);
  end

  logic                       begin_hold;
  logic        [RunWidth-1:0] run;
  retry_hint_e                hint;
  logic                       held_cycle;
  logic                       held_begin;

  ewh_retry_pred u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .core_id_i        (core_id_i),
      .thread_i         (thread_i),
      .mode_i           (mode_i),
      .interrupt_i      (interrupt_i),
      .tx_state_i       (tx_state_i),
      .begin_i          (begin_i),
      .commit_i         (commit_i),
      .abort_i          (abort_i),
      .abort_cause_i    (abort_cause_i),
      .abort_winner_tx_i(abort_winner_tx_i),
      .ack_abandon_i    (ack_abandon_i),
      .begin_presented_i(begin_presented_i),
      .begin_hold_o     (begin_hold),
      .run_o            (run),
      .hint_o           (hint),
      .held_cycle_o     (held_cycle),
      .held_begin_o     (held_begin)
  );

  ewh_retry_pred_props u_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mode_i           (mode_i),
      .interrupt_i      (interrupt_i),
      .abort_i          (abort_i),
      .abort_cause_i    (abort_cause_i),
      .abort_winner_tx_i(abort_winner_tx_i),
      .begin_hold_i     (begin_hold),
      .run_i            (run)
  );

  // Strengthening for the induction: the hold counters against the cycles held since the draw.
  // A commit may change the unit during a hold here, so the remaining cycles are bounded with the
  // largest unit.
  localparam int unsigned SumWidth = 24;

  typedef logic [SumWidth-1:0] sum_t;

  logic hold_active;
  sum_t remaining;

  assign hold_active = (u_dut.units_left_q != '0) && (u_dut.cap_left_q != '0);
  assign remaining = (sum_t'(u_dut.units_left_q) - sum_t'(1)) * sum_t'(1024) +
      sum_t'(u_dut.unit_left_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !hold_active || u_props.drawn_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !hold_active ||
                   (sum_t'(u_props.held_q) + sum_t'(u_dut.cap_left_q) == sum_t'(u_props.cap_q)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !hold_active ||
                   ((u_dut.unit_left_q != '0) && (u_dut.unit_left_q <= 11'd1024)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !hold_active || (sum_t'(u_props.held_q) + remaining <= sum_t'(u_props.bound_q)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (u_dut.unit_q >= 11'd16) && (u_dut.unit_q <= 11'd1024));
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.length_q <= 11'd1024);
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_props.bound_q <= 17'd64512);

endmodule

module ewh_age_fair_formal
  import ewh_pkg::*;
#(
    localparam int unsigned NumThreads = Threads
) (
    input logic clk_i,
    input logic rst_ni,

    input core_id_t   core_id_i,
    input timestamp_t time_i,
    input mode_cfg_t  mode_i,

    input logic         [NumThreads-1:0] tx_begin_i,
    input logic         [NumThreads-1:0] tx_commit_i,
    input logic         [NumThreads-1:0] tx_abort_i,
    input abort_cause_e [NumThreads-1:0] tx_abort_cause_i,
    input logic         [NumThreads-1:0] tx_ack_abandon_i,

    input refuse_query_t [TrackerPorts-1:0] refuse_query_i,
    input logic          [TrackerPorts-1:0] refuse_take_i,
    input logic          [TrackerPorts-1:0] refuse_tx_i,
    input logic          [  NumThreads-1:0] snoop_refused_by_i,
    input refuse_query_t [TrackerPorts-1:0] refuse_release_i,

    input core_id_t   select_core_i,
    input thread_t    select_thread_i,
    input line_addr_t select_line_i
);

  // The tracker is proved at 4 entries, one per port, so that every port can still take a new
  // entry in one cycle. At the shipped 8 entries the induction runs two to four times longer.
  function automatic ewh_cfg_t proof_cfg();
    ewh_cfg_t cfg = DefaultCfg;
    cfg.TrackerEntries = 4;
    return cfg;
  endfunction

  localparam ewh_cfg_t Cfg = proof_cfg();

  // reset in the first cycle only, followed requester and budget fixed
  logic                         started_q = 1'b0;
  core_id_t                     select_core_q;
  thread_t                      select_thread_q;
  line_addr_t                   select_line_q;
  logic       [BudgetWidth-1:0] budget_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    select_core_q <= select_core_i;
    select_thread_q <= select_thread_i;
    select_line_q <= select_line_i;
    budget_q <= mode_i.budget;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (started_q) begin
      assume (select_core_i == select_core_q);
      assume (select_thread_i == select_thread_q);
      assume (select_line_i == select_line_q);
      assume (mode_i.budget == budget_q);
    end
  end

  age_t [  NumThreads-1:0]                      tx_age;
  logic                                         thread0_older;
  logic [  NumThreads-1:0][AbortCountWidth-1:0] consecutive_aborts;
  logic [TrackerPorts-1:0]                      refuse_allowed;

  ewh_age_fair #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .core_id_i           (core_id_i),
      .time_i              (time_i),
      .mode_i              (mode_i),
      .tx_begin_i          (tx_begin_i),
      .tx_commit_i         (tx_commit_i),
      .tx_abort_i          (tx_abort_i),
      .tx_abort_cause_i    (tx_abort_cause_i),
      .tx_ack_abandon_i    (tx_ack_abandon_i),
      .tx_age_o            (tx_age),
      .thread0_older_o     (thread0_older),
      .consecutive_aborts_o(consecutive_aborts),
      .refuse_query_i      (refuse_query_i),
      .refuse_allowed_o    (refuse_allowed),
      .refuse_take_i       (refuse_take_i),
      .refuse_tx_i         (refuse_tx_i),
      .snoop_refused_by_i  (snoop_refused_by_i),
      .refuse_release_i    (refuse_release_i)
  );

  ewh_age_fair_props #(
      .Cfg(Cfg)
  ) u_props (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .select_core_i     (select_core_i),
      .select_thread_i   (select_thread_i),
      .select_line_i     (select_line_i),
      .budget_i          (mode_i.budget),
      .tx_commit_i       (tx_commit_i),
      .tx_abort_i        (tx_abort_i),
      .refuse_query_i    (refuse_query_i),
      .refuse_allowed_i  (refuse_allowed),
      .refuse_take_i     (refuse_take_i),
      .refuse_tx_i       (refuse_tx_i),
      .snoop_refused_by_i(snoop_refused_by_i),
      .refuse_release_i  (refuse_release_i),
      .entry_valid_i     (u_dut.entry_valid_q),
      .entry_key_i       (u_dut.entry_key_q),
      .entry_elapsed_i   (u_dut.entry_elapsed_q),
      .entry_holder_i    (u_dut.entry_holder_q),
      .entry_tx_i        (u_dut.entry_tx_q),
      .requester_abort_i (u_dut.requester_abort_q),
      .stage_valid_i     (u_dut.stage_valid_q),
      .stage_key_i       (u_dut.stage_key_q),
      .stage_holder_i    (u_dut.stage_holder_q),
      .stage_hit_i       (u_dut.stage_hit_q),
      .stage_in_budget_i (u_dut.stage_in_budget_q),
      .stage_granted_i   (u_dut.stage_granted_q),
      .stage_reserved_i  (u_dut.stage_reserved_q),
      .late_valid_i      (u_dut.late_valid_q),
      .late_entry_i      (u_dut.late_entry_q),
      .late_live_i       (u_dut.late_live_q),
      .late_key_i        (u_dut.late_key_q)
  );

endmodule

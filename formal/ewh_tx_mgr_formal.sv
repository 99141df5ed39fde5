module ewh_tx_mgr_formal
  import ewh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input thread_t thread_i,

    input logic    cmd_valid_i,
    input tx_cmd_t cmd_i,

    input logic                          interrupt_i,
    input abort_req_t [AbortSources-1:0] abort_req_i,

    input logic                       sb_empty_i,
    input logic                       sb_tx_owned_i,
    input logic                       sb_committed_i,
    input logic                       tx_loads_busy_i,
    input logic                       pipe_loads_busy_i,
    input logic                       load_presented_i,
    input logic                       mode_write_i,
    input logic [AbortCountWidth-1:0] consecutive_aborts_i
);

  // reset in the first cycle only, thread fixed
  logic    started_q = 1'b0;
  thread_t thread_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    thread_q  <= thread_i;
  end

  // mode writes come from APB access phases, which are never back to back
  logic mode_write_q = 1'b0;

  always_ff @(posedge clk_i) begin
    mode_write_q <= mode_write_i;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (started_q) begin
      assume (thread_i == thread_q);
    end
    assume (!(mode_write_i && mode_write_q));
  end

  logic         cmd_ready;
  logic         rsp_valid;
  tx_rsp_t      rsp;
  tx_state_t    state;
  logic         begin_pulse;
  logic         committing;
  logic         commit_pulse;
  logic         abort_pulse;
  logic         release_pulse;
  abort_cause_e abort_cause;

  ewh_tx_mgr u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .thread_i            (thread_i),
      .cmd_valid_i         (cmd_valid_i),
      .cmd_ready_o         (cmd_ready),
      .cmd_i               (cmd_i),
      .rsp_valid_o         (rsp_valid),
      .rsp_o               (rsp),
      .interrupt_i         (interrupt_i),
      .abort_req_i         (abort_req_i),
      .sb_empty_i          (sb_empty_i),
      .sb_tx_owned_i       (sb_tx_owned_i),
      .sb_committed_i      (sb_committed_i),
      .tx_loads_busy_i     (tx_loads_busy_i),
      .pipe_loads_busy_i   (pipe_loads_busy_i),
      .load_presented_i    (load_presented_i),
      .mode_write_i        (mode_write_i),
      .consecutive_aborts_i(consecutive_aborts_i),
      .state_o             (state),
      .begin_o             (begin_pulse),
      .committing_o        (committing),
      .commit_o            (commit_pulse),
      .abort_o             (abort_pulse),
      .release_o           (release_pulse),
      .abort_cause_o       (abort_cause)
  );

  ewh_tx_mgr_props u_props (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_i(cmd_ready),
      .cmd_i      (cmd_i),
      .rsp_valid_i(rsp_valid),
      .rsp_i      (rsp),
      .state_i    (state),
      .commit_i   (commit_pulse),
      .abort_i    (abort_pulse),
      .interrupt_i(interrupt_i),
      .abort_req_i(abort_req_i)
  );

endmodule

module tb_tx_mgr_props;
  import ewh_pkg::*;

  int unsigned cycles = 200000;
  int unsigned seed = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                            cmd_valid;
  logic                            cmd_ready;
  tx_cmd_t                         cmd;
  logic                            rsp_valid;
  tx_rsp_t                         rsp;
  logic                            interrupt;
  abort_req_t   [AbortSources-1:0] abort_req;
  logic                            sb_empty;
  logic                            sb_tx_owned;
  logic                            sb_committed;
  logic                            tx_loads_busy;
  logic                            pipe_loads_busy;
  logic                            load_presented;
  logic                            mode_write;
  tx_state_t                       state;
  logic                            begin_pulse;
  logic                            committing;
  logic                            commit_pulse;
  logic                            abort_pulse;
  logic                            release_pulse;
  abort_cause_e                    abort_cause;

  ewh_tx_mgr u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .thread_i            (thread_t'(1)),
      .cmd_valid_i         (cmd_valid),
      .cmd_ready_o         (cmd_ready),
      .cmd_i               (cmd),
      .rsp_valid_o         (rsp_valid),
      .rsp_o               (rsp),
      .interrupt_i         (interrupt),
      .abort_req_i         (abort_req),
      .sb_empty_i          (sb_empty),
      .sb_tx_owned_i       (sb_tx_owned),
      .sb_committed_i      (sb_committed),
      .tx_loads_busy_i     (tx_loads_busy),
      .pipe_loads_busy_i   (pipe_loads_busy),
      .load_presented_i    (load_presented),
      .mode_write_i        (mode_write),
      .consecutive_aborts_i('0),
      .state_o             (state),
      .begin_o             (begin_pulse),
      .committing_o        (committing),
      .commit_o            (commit_pulse),
      .abort_o             (abort_pulse),
      .release_o           (release_pulse),
      .abort_cause_o       (abort_cause)
  );

  ewh_tx_mgr_props u_props (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_i      (cmd),
      .rsp_valid_i(rsp_valid),
      .rsp_i      (rsp),
      .state_i    (state),
      .commit_i   (commit_pulse),
      .abort_i    (abort_pulse),
      .interrupt_i(interrupt),
      .abort_req_i(abort_req)
  );

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  int unsigned commits;
  int unsigned aborts;
  int unsigned commands;
  int unsigned abort_commands;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      commits <= commits + 32'(commit_pulse);
      aborts <= aborts + 32'(abort_pulse);
      commands <= commands + 32'(cmd_valid && cmd_ready);
      abort_commands <= abort_commands + 32'(cmd_valid && cmd_ready && abort_pulse);
    end
  end

  logic awaiting_q = 1'b0;

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      awaiting_q <= 1'b1;
    end else if (rsp_valid && rsp.op != RspAbortEvent) begin
      awaiting_q <= 1'b0;
    end
  end

  // commands lean towards BEGIN and COMMIT so that transactions nest and commit
  task automatic drive();
    int unsigned pick;
    cmd_valid = chance(40);
    pick = $urandom % 10;
    cmd.thread = thread_t'(1);
    cmd.op = (pick < 4) ? TxBegin : (pick < 8) ? TxCommit : (pick < 9) ? TxAbort : TxAck;
    if (state.aborted && chance(50)) begin
      cmd.op = TxAck;
    end
    cmd.code  = CodeWidth'($urandom);
    interrupt = chance(1);
    for (int source = 0; source < AbortSources; source++) begin
      abort_req[source].valid = chance(1);
      abort_req[source].cause = abort_cause_e'($urandom % (int'(CauseError) + 1));
      abort_req[source].line  = line_addr_t'({$urandom, $urandom});
      abort_req[source].epoch = chance(75) ? state.epoch : epoch_t'($urandom);
      abort_req[source].winner_tx = 1'($urandom);
    end
    sb_empty = chance(70);
    sb_tx_owned = chance(70);
    sb_committed = chance(30);
    tx_loads_busy = chance(20);
    pipe_loads_busy = chance(20);
    load_presented = chance(20);
    mode_write = !mode_write && chance(5);

    // the core sends no load or store while its command awaits the response
    if (awaiting_q) begin
      sb_empty = 1'b1;
      sb_tx_owned = 1'b1;
      tx_loads_busy = 1'b0;
      pipe_loads_busy = 1'b0;
      load_presented = 1'b0;
    end
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cmd_valid = 1'b0;
    cmd = '0;
    interrupt = 1'b0;
    abort_req = '0;
    sb_empty = 1'b1;
    sb_tx_owned = 1'b1;
    sb_committed = 1'b0;
    tx_loads_busy = 1'b0;
    pipe_loads_busy = 1'b0;
    load_presented = 1'b0;
    mode_write = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    cmd_valid = 1'b0;
    interrupt = 1'b0;
    abort_req = '0;
    repeat (6) @(negedge clk);

    $display(
        "tx_mgr: %0d cycles, %0d commands, %0d commits, %0d aborts, %0d commands in an abort cycle",
        cycles, commands, commits, aborts, abort_commands);
    if (commits == 0 || aborts == 0 || abort_commands == 0) begin
      $display("tx_mgr: stimulus missed a case");
      $fatal(1);
    end
    $finish;
  end

endmodule

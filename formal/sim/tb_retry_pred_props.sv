module tb_retry_pred_props;
  import ewh_pkg::*;

  int unsigned cycles = 50000;
  int unsigned seed = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  mode_cfg_t                   mode;
  logic                        interrupt;
  tx_state_t                   tx_state;
  logic                        tx_begin;
  logic                        tx_commit;
  logic                        tx_abort;
  abort_cause_e                tx_cause;
  logic                        tx_winner_tx;
  logic                        ack_abandon;
  logic                        begin_presented;
  logic                        begin_hold;
  logic         [RunWidth-1:0] run;
  retry_hint_e                 hint;
  logic                        held_cycle;
  logic                        held_begin;

  ewh_retry_pred u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .core_id_i        (core_id_t'(0)),
      .thread_i         (thread_t'(0)),
      .mode_i           (mode),
      .interrupt_i      (interrupt),
      .tx_state_i       (tx_state),
      .begin_i          (tx_begin),
      .commit_i         (tx_commit),
      .abort_i          (tx_abort),
      .abort_cause_i    (tx_cause),
      .abort_winner_tx_i(tx_winner_tx),
      .ack_abandon_i    (ack_abandon),
      .begin_presented_i(begin_presented),
      .begin_hold_o     (begin_hold),
      .run_o            (run),
      .hint_o           (hint),
      .held_cycle_o     (held_cycle),
      .held_begin_o     (held_begin)
  );

  ewh_retry_pred_props u_props (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .mode_i           (mode),
      .interrupt_i      (interrupt),
      .abort_i          (tx_abort),
      .abort_cause_i    (tx_cause),
      .abort_winner_tx_i(tx_winner_tx),
      .begin_hold_i     (begin_hold),
      .run_i            (run)
  );

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // a thread that begins, commits or aborts, and acknowledges, with mode changes outside
  // transactions; short settings keep the holds within reach of the run
  int unsigned draws = 0;
  int unsigned held = 0;
  int unsigned cut = 0;
  logic hold_d = 1'b0;

  // a BEGIN takes effect in the cycle after its acceptance
  bit begin_q = 0;

  task automatic drive();
    if (begin_q) begin
      tx_state.active = 1'b1;
      begin_q = 0;
    end
    tx_begin = 1'b0;
    tx_commit = 1'b0;
    tx_abort = 1'b0;
    tx_cause = CauseNone;
    tx_winner_tx = 1'b0;
    ack_abandon = 1'b0;
    interrupt = chance(1);
    begin_presented = 1'b0;
    if (tx_state.active) begin
      if (chance(3)) begin
        tx_commit = 1'b1;
        tx_state.active = 1'b0;
      end else if (chance(4)) begin
        tx_abort = 1'b1;
        tx_cause = chance(80) ? CauseConflict : abort_cause_e'(2 + $urandom % 5);
        tx_winner_tx = chance(80);
        tx_state.active = 1'b0;
        tx_state.aborted = 1'b1;
      end
    end else if (tx_state.aborted) begin
      if (chance(10)) begin
        ack_abandon = chance(10);
        tx_state.aborted = 1'b0;
      end
    end else begin
      if (chance(2)) begin
        mode.predictor = chance(90);
        mode.backoff_limit = BackoffLimitWidth'(1 + $urandom % 6);
        mode.fallback_run = RunWidth'(1 + $urandom % 8);
        mode.hold_cap = HoldWidth'($urandom % 3000);
      end
      begin_presented = chance(50);
      #1;
      if (begin_presented && !begin_hold && chance(50)) begin
        tx_begin = 1'b1;
        begin_q  = 1;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (tx_abort && tx_cause == CauseConflict && tx_winner_tx && mode.predictor) draws++;
      if (held_cycle) held++;
      if (hold_d && interrupt) cut++;
      hold_d <= begin_hold;
    end
  end

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    mode = '0;
    mode.predictor = 1'b1;
    mode.backoff_limit = BackoffLimitWidth'(5);
    mode.fallback_run = RunWidth'(16);
    mode.hold_cap = HoldWidth'(4096);
    tx_state = '0;
    tx_begin = 1'b0;
    tx_commit = 1'b0;
    tx_abort = 1'b0;
    tx_cause = CauseNone;
    tx_winner_tx = 1'b0;
    ack_abandon = 1'b0;
    interrupt = 1'b0;
    begin_presented = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    $display("retry_pred: %0d cycles, %0d draws, %0d held cycles, %0d holds cut by an interrupt",
             cycles, draws, held, cut);
    if (draws == 0 || held == 0 || cut == 0) begin
      $display("retry_pred: stimulus missed a case");
      $fatal(1);
    end
    $finish;
  end

endmodule

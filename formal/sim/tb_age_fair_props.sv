module tb_age_fair_props;
  import ewh_pkg::*;

  localparam int unsigned Cores = 3;
  localparam int unsigned Lines = 3;
  localparam int unsigned Keys = Cores * Threads * Lines;
  localparam logic [BudgetWidth-1:0] Budget = BudgetWidth'(DefaultCfg.BudgetMin);

  typedef logic [Threads-1:0] threads_t;

  int unsigned cycles = 50000;
  int unsigned seed = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  timestamp_t                                            time_now;
  mode_cfg_t                                             mode;
  threads_t                                              tx_begin;
  threads_t                                              tx_commit;
  threads_t                                              tx_abort;
  abort_cause_e  [     Threads-1:0]                      tx_abort_cause;
  age_t          [     Threads-1:0]                      tx_age;
  logic          [     Threads-1:0][AbortCountWidth-1:0] consecutive_aborts;
  refuse_query_t [TrackerPorts-1:0]                      refuse_query;
  logic          [TrackerPorts-1:0]                      refuse_allowed;
  logic          [TrackerPorts-1:0]                      refuse_take;
  logic          [TrackerPorts-1:0]                      refuse_tx;
  logic                                                  thread0_older;
  threads_t                                              snoop_refused_by;
  refuse_query_t [TrackerPorts-1:0]                      refuse_release;

  ewh_age_fair u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .core_id_i           (core_id_t'(0)),
      .time_i              (time_now),
      .mode_i              (mode),
      .tx_begin_i          (tx_begin),
      .tx_commit_i         (tx_commit),
      .tx_abort_i          (tx_abort),
      .tx_abort_cause_i    (tx_abort_cause),
      .tx_ack_abandon_i    ('0),
      .tx_age_o            (tx_age),
      .thread0_older_o     (thread0_older),
      .consecutive_aborts_o(consecutive_aborts),
      .refuse_query_i      (refuse_query),
      .refuse_allowed_o    (refuse_allowed),
      .refuse_take_i       (refuse_take),
      .refuse_tx_i         (refuse_tx),
      .snoop_refused_by_i  (snoop_refused_by),
      .refuse_release_i    (refuse_release)
  );

  // every requester and line of the small key space is followed
  function automatic core_id_t key_core(int unsigned key);
    return core_id_t'(key / (Threads * Lines));
  endfunction

  function automatic thread_t key_thread(int unsigned key);
    return thread_t'((key / Lines) % Threads);
  endfunction

  function automatic line_addr_t key_line(int unsigned key);
    return line_addr_t'(34'h2_0000_0040 + 34'(key % Lines));
  endfunction

  for (genvar key = 0; key < Keys; key++) begin : g_key
    ewh_age_fair_props u_props (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .select_core_i     (key_core(key)),
        .select_thread_i   (key_thread(key)),
        .select_line_i     (key_line(key)),
        .budget_i          (mode.budget),
        .tx_commit_i       (tx_commit),
        .tx_abort_i        (tx_abort),
        .refuse_query_i    (refuse_query),
        .refuse_allowed_i  (refuse_allowed),
        .refuse_take_i     (refuse_take),
        .refuse_tx_i       (refuse_tx),
        .snoop_refused_by_i(snoop_refused_by),
        .refuse_release_i  (refuse_release),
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
  end

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic refuse_query_t random_query(int unsigned percent);
    refuse_query_t query;
    int unsigned   key;
    key = $urandom % Keys;
    query.valid = chance(percent);
    query.requester.timestamp = timestamp_t'({$urandom, $urandom});
    query.requester.core = key_core(key);
    query.requester.thread = key_thread(key);
    query.line = key_line(key);
    query.holder = thread_t'($urandom);
    return query;
  endfunction

  int unsigned refusals;
  int unsigned spent;
  int unsigned full;
  int unsigned aborted;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      refusals <= refusals + $countones(refuse_take);
      spent <= spent + $countones(u_dut.stage_valid_q & ~refuse_allowed);
      full <= full + 32'(&u_dut.entry_valid_q);
      aborted <= aborted + $countones(u_dut.entry_valid_q & u_dut.entry_requester_abort);
    end
  end

  // the snoop unit takes in the cycle after its allowed answer
  logic snoop_allowed_last = 1'b0;

  task automatic drive();
    snoop_refused_by = threads_t'(1 + ($urandom % ((1 << Threads) - 1)));
    for (int port = 0; port < TrackerPorts; port++) begin
      if (port == TrackerSnoop) begin
        refuse_take[port]  = snoop_allowed_last && chance(80);
        snoop_allowed_last = refuse_allowed[port];
      end else begin
        refuse_take[port] = refuse_allowed[port] && chance(80);
      end
      refuse_tx[port]      = chance(70);
      refuse_query[port]   = random_query(60);
      refuse_release[port] = random_query(5);
    end
    for (int thread = 0; thread < Threads; thread++) begin
      tx_begin[thread] = chance(5);
      tx_commit[thread] = chance(2);
      tx_abort[thread] = chance(5);
      tx_abort_cause[thread] = abort_cause_e'(1 + ($urandom % AbortCauses));
    end
    time_now = time_now + timestamp_t'(1);
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    mode = '0;
    mode.policy = PolicyOlderWins;
    mode.budget = Budget;
    time_now = '0;
    tx_begin = '0;
    tx_commit = '0;
    tx_abort = '0;
    tx_abort_cause = '0;
    refuse_query = '0;
    refuse_take = '0;
    refuse_tx = '0;
    snoop_refused_by = '0;
    refuse_release = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    refuse_query   = '0;
    refuse_take    = '0;
    refuse_release = '0;
    @(negedge clk);

    $display(
        "age_fair: %0d cycles, %0d refusals, %0d answered as budget spent, %0d cycles with the tracker full, %0d entries freed by a requester abort",
        cycles, refusals, spent, full, aborted);
    if (refusals == 0 || spent == 0 || full == 0 || aborted == 0) begin
      $display("age_fair: stimulus missed a case");
      $fatal(1);
    end
    $finish;
  end

endmodule

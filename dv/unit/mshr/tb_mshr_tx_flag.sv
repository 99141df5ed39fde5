module tb_mshr_tx_flag;
  import ewh_pkg::*;

  localparam ewh_cfg_t Cfg = DefaultCfg;
  localparam int LoadPorts = 2;
  localparam int NumThreads = 2;
  localparam core_id_t CoreId = 6'd9;
  localparam timestamp_t AgeThread0 = 48'h0000_1234_5678;
  localparam timestamp_t AgeThread1 = 48'h0000_0abc_0def;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  timestamp_t time_now;
  miss_req_t [LoadPorts-1:0] load_miss;
  logic [LoadPorts-1:0] load_miss_ack;
  logic mshr_req_valid;
  logic mshr_req_ready;
  fab_req_t mshr_req;
  logic fill_dat_valid;
  logic fill_dat_ready;
  fab_dat_in_t fill_dat;
  logic cancel_valid;
  logic [TxnIdWidth-1:0] cancel_txn;
  logic comp_ack_valid;
  logic comp_ack_ready;
  fab_rsp_out_t comp_ack;
  ctrl_req_t ctrl_req;
  state_update_t ctrl_update;
  line_access_t access;
  logic wb_push_valid;
  wb_push_t wb_push;
  logic [LoadPorts-1:0] fill_rsp_valid;
  load_rsp_t [LoadPorts-1:0] fill_rsp;
  tx_state_t [NumThreads-1:0] tx_state;
  logic [NumThreads-1:0] tx_abort;
  age_t [NumThreads-1:0] tx_age;
  abort_req_t [NumThreads-1:0] abort_req;

  logic fab_req_valid;
  logic fab_req_ready;
  fab_req_t fab_req;
  logic fab_rsp_out_valid;
  fab_rsp_out_t fab_rsp_out;
  logic fab_rsp_in_valid;
  fab_rsp_in_t fab_rsp_in;

  // verilator lint_off PINCONNECTEMPTY
  ewh_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i(clk),
      .rst_ni(rst_n),
      .core_id_i(CoreId),
      .time_i(time_now),
      .load_miss_i(load_miss),
      .load_miss_ack_o(load_miss_ack),
      .drain_miss_i('0),
      .drain_miss_ack_o(),
      .fab_req_valid_o(mshr_req_valid),
      .fab_req_ready_i(mshr_req_ready),
      .fab_req_o(mshr_req),
      .fill_dat_valid_i(fill_dat_valid),
      .fill_dat_ready_o(fill_dat_ready),
      .fill_dat_i(fill_dat),
      .cancel_valid_i(cancel_valid),
      .cancel_txn_i(cancel_txn),
      .comp_ack_valid_o(comp_ack_valid),
      .comp_ack_ready_i(comp_ack_ready),
      .comp_ack_o(comp_ack),
      .ctrl_req_o(ctrl_req),
      .ctrl_gnt_i(1'b0),
      .ctrl_lookup_o(),
      .ctrl_set_o(),
      .ctrl_tag_o(),
      .ctrl_result_i('0),
      .victim_thread_o(),
      .victim_mask_o(),
      .victim_i('0),
      .ctrl_update_o(ctrl_update),
      .access_o(access),
      .macro_rdata_i('0),
      .macro_rmeta_i('0),
      .wb_push_valid_o(wb_push_valid),
      .wb_push_ready_i(1'b1),
      .wb_push_o(wb_push),
      .wb_busy_i('0),
      .wb_line_i('0),
      .fill_rsp_valid_o(fill_rsp_valid),
      .fill_rsp_o(fill_rsp),
      .fill_rsp_tx_o(),
      .fill_rsp_ready_i('1),
      .own_grant_o(),
      .own_grant_line_o(),
      .tx_state_i(tx_state),
      .tx_abort_i(tx_abort),
      .committing_i('0),
      .tx_age_i(tx_age),
      .mode_i('0),
      .abort_o(abort_req),
      .reserve_o(),
      .drain_reserve_i('0),
      .sig_insert_o(),
      .sig_insert_line_o(),
      .sig_query_line_o(),
      .sig_query_hit_i('0),
      .candidate_write_i('0),
      .tx_loads_pending_o(),
      .probe_line_i('0),
      .probe_o(),
      .report_o()
  );

  ewh_fabric #(
      .Cfg(Cfg)
  ) u_fabric (
      .clk_i(clk),
      .rst_ni(rst_n),
      .mshr_req_valid_i(mshr_req_valid),
      .mshr_req_ready_o(mshr_req_ready),
      .mshr_req_i(mshr_req),
      .wb_req_valid_i(1'b0),
      .wb_req_ready_o(),
      .wb_req_i('0),
      .device_req_valid_i(1'b0),
      .device_req_ready_o(),
      .device_req_i('0),
      .snoop_rsp_valid_i(1'b0),
      .snoop_rsp_ready_o(),
      .snoop_rsp_i('0),
      .comp_ack_valid_i(comp_ack_valid),
      .comp_ack_ready_o(comp_ack_ready),
      .comp_ack_i(comp_ack),
      .wb_dat_valid_i(1'b0),
      .wb_dat_ready_o(),
      .wb_dat_i('0),
      .snoop_dat_valid_i(1'b0),
      .snoop_dat_ready_o(),
      .snoop_dat_i('0),
      .device_dat_valid_i(1'b0),
      .device_dat_ready_o(),
      .device_dat_i('0),
      .wb_ack_valid_o(),
      .wb_ack_txn_o(),
      .device_ack_valid_o(),
      .device_ack_txn_o(),
      .cancel_valid_o(cancel_valid),
      .cancel_txn_o(cancel_txn),
      .fill_dat_valid_o(fill_dat_valid),
      .fill_dat_ready_i(fill_dat_ready),
      .fill_dat_o(fill_dat),
      .snoop_valid_o(),
      .snoop_ready_i(1'b1),
      .snoop_o(),
      .fab_req_valid_o(fab_req_valid),
      .fab_req_ready_i(fab_req_ready),
      .fab_req_o(fab_req),
      .fab_snp_valid_i(1'b0),
      .fab_snp_ready_o(),
      .fab_snp_i('0),
      .fab_rsp_out_valid_o(fab_rsp_out_valid),
      .fab_rsp_out_ready_i(1'b1),
      .fab_rsp_out_o(fab_rsp_out),
      .fab_rsp_in_valid_i(fab_rsp_in_valid),
      .fab_rsp_in_ready_o(),
      .fab_rsp_in_i(fab_rsp_in),
      .fab_dat_out_valid_o(),
      .fab_dat_out_ready_i(1'b1),
      .fab_dat_out_o(),
      .fab_dat_in_valid_i(1'b0),
      .fab_dat_in_ready_o(),
      .fab_dat_in_i('0)
  );
  // verilator lint_on PINCONNECTEMPTY

  int errors;
  int checks;
  int cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    time_now <= time_now + 1'b1;
  end

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  // nothing may answer, abort or acknowledge an entry of an aborted transaction
  bit quiet_watch;

  always @(posedge clk) begin
    if (rst_n && quiet_watch) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (abort_req[thread].valid) begin
          errors++;
          $display("[%0d] ERROR abort of thread %0d raised by the MSHR file", cycle, thread);
        end
      end
      if (fill_rsp_valid != '0) begin
        errors++;
        $display("[%0d] ERROR load response without a fill", cycle);
      end
      if (fab_rsp_out_valid && (fab_rsp_out.op == RspCompAck)) begin
        errors++;
        $display("[%0d] ERROR CompAck without a fill", cycle);
      end
      if (ctrl_req.valid || wb_push_valid || access.valid || ctrl_update.valid) begin
        errors++;
        $display("[%0d] ERROR fill path active without a fill", cycle);
      end
    end
  end

  task automatic step(int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic begin_tx(int thread, timestamp_t age);
    tx_state[thread].active = 1'b1;
    tx_state[thread].aborted = 1'b0;
    tx_state[thread].depth = 1;
    tx_age[thread].timestamp = age;
    tx_age[thread].core = CoreId;
    tx_age[thread].thread = thread_t'(thread);
  endtask

  // the abort pulse, then the state the transaction manager shows after it
  task automatic abort_tx(int thread);
    tx_abort[thread] = 1'b1;
    step();
    tx_abort[thread] = 1'b0;
    tx_state[thread].active = 1'b0;
    tx_state[thread].aborted = 1'b1;
    tx_state[thread].depth = '0;
    tx_state[thread].epoch = tx_state[thread].epoch + 1'b1;
  endtask

  // a load miss on port 0; returns time_i of the accepting cycle
  task automatic miss(int thread, bit tx, line_addr_t line, int id, output timestamp_t taken,
                      output bit accepted);
    load_miss[0] = '0;
    load_miss[0].valid = 1'b1;
    load_miss[0].kind = MissLoad;
    load_miss[0].thread = thread_t'(thread);
    load_miss[0].tx = tx;
    load_miss[0].epoch = tx_state[thread].epoch;
    load_miss[0].id = load_id_t'(id);
    load_miss[0].addr = {line, 6'h08};
    load_miss[0].size = SizeDouble;
    #1;
    taken = time_now;
    accepted = load_miss_ack[0];
    step();
    load_miss[0] = '0;
  endtask

  task automatic expect_request(string name, line_addr_t line, int thread, bit tx, timestamp_t age,
                                output logic [TxnIdWidth-1:0] txn);
    int wait_cycles;
    wait_cycles   = 0;
    fab_req_ready = 1'b1;
    while (!fab_req_valid && (wait_cycles < 20)) begin
      step();
      wait_cycles++;
    end
    check(fab_req_valid, $sformatf("%s: no request", name));
    check(line_of(fab_req.addr) == line, $sformatf(
          "%s: request for line %h, expected %h", name, line_of(fab_req.addr), line));
    check(fab_req.op == ReqReadShared, $sformatf("%s: request op %s", name, fab_req.op.name()));
    check(fab_req.tx == tx, $sformatf("%s: tx %0d, expected %0d", name, fab_req.tx, tx));
    check(fab_req.age.timestamp == age, $sformatf(
          "%s: age %h, expected %h", name, fab_req.age.timestamp, age));
    check((fab_req.age.core == CoreId) && (fab_req.age.thread == thread_t'(thread)), $sformatf(
          "%s: age core %0d thread %0d", name, fab_req.age.core, fab_req.age.thread));
    check(fab_req.source == CoreId, $sformatf("%s: source %0d", name, fab_req.source));
    txn = fab_req.txn;
    step();
    fab_req_ready = 1'b0;
  endtask

  task automatic cancel(logic [TxnIdWidth-1:0] txn);
    fab_rsp_in_valid = 1'b1;
    fab_rsp_in.op = RspCancel;
    fab_rsp_in.txn = txn;
    step();
    fab_rsp_in_valid = 1'b0;
  endtask

  initial begin
    timestamp_t taken_a;
    timestamp_t taken_b;
    timestamp_t taken_c;
    timestamp_t taken_d;
    timestamp_t taken_e;
    timestamp_t taken_f;
    bit accepted;
    logic [TxnIdWidth-1:0] txn_a;
    logic [TxnIdWidth-1:0] txn_b;
    logic [TxnIdWidth-1:0] txn_c;
    logic [TxnIdWidth-1:0] txn_e;
    line_addr_t line_a;
    line_addr_t line_b;
    line_addr_t line_c;
    line_addr_t line_e;

    errors = 0;
    checks = 0;
    cycle = 0;
    time_now = 48'h100;
    quiet_watch = 1'b0;
    load_miss = '0;
    tx_state = '0;
    tx_abort = '0;
    tx_age = '0;
    fab_req_ready = 1'b0;
    fab_rsp_in_valid = 1'b0;
    fab_rsp_in = '0;
    line_a = 34'h0_1234_0040;
    line_b = 34'h0_1234_0081;
    line_c = 34'h0_1234_00c2;
    line_e = 34'h0_1234_0103;

    step(3);
    rst_n = 1'b1;
    step(3);
    quiet_watch = 1'b1;

    // Thread 0's first request is presented and stalls on the channel, its second waits in
    // the queue, and thread 1's plain miss waits in the MSHR output register.
    begin_tx(0, AgeThread0);
    step();
    miss(0, 1'b1, line_a, 1, taken_a, accepted);
    check(accepted, "miss A refused");
    miss(0, 1'b1, line_b, 2, taken_b, accepted);
    check(accepted, "miss B refused");
    miss(1, 1'b0, line_c, 3, taken_c, accepted);
    check(accepted, "miss C refused");
    step(4);
    check(fab_req_valid && (line_of(fab_req.addr) == line_a) && fab_req.tx,
          "request A is not presented with tx 1 before the abort");

    abort_tx(0);
    step(3);
    check(fab_req_valid && fab_req.tx, "request A changed its flag while stalled");

    // a plain miss never joins the dead entry of its line
    miss(1, 1'b0, line_a, 4, taken_d, accepted);
    check(!accepted, "plain miss joined the entry of an aborted transaction");

    expect_request("A, presented before the abort", line_a, 0, 1'b1, AgeThread0, txn_a);
    expect_request("B, queued across the abort", line_b, 0, 1'b1, AgeThread0, txn_b);
    expect_request("C, plain", line_c, 1, 1'b0, taken_c, txn_c);

    // the request presented in the abort cycle keeps tx 1
    begin_tx(1, AgeThread1);
    step();
    miss(1, 1'b1, line_e, 5, taken_e, accepted);
    check(accepted, "miss E refused");
    while (!fab_req_valid) step();
    tx_abort[1] = 1'b1;
    step();
    tx_abort[1] = 1'b0;
    tx_state[1].active = 1'b0;
    tx_state[1].aborted = 1'b1;
    tx_state[1].depth = '0;
    tx_state[1].epoch = tx_state[1].epoch + 1'b1;
    step(2);
    expect_request("E, presented in the abort cycle", line_e, 1, 1'b1, AgeThread1, txn_e);

    // The home node refuses A and E and cancels them. Each entry ends with no abort,
    // response or CompAck, and its line is free again.
    step(3);
    cancel(txn_a);
    cancel(txn_e);
    step(6);
    miss(1, 1'b0, line_a, 6, taken_d, accepted);
    check(accepted, "the line of cancelled entry A is still held");
    expect_request("plain miss of line A after the Cancel", line_a, 1, 1'b0, taken_d, txn_a);
    miss(1, 1'b0, line_e, 7, taken_f, accepted);
    check(accepted, "the line of cancelled entry E is still held");
    expect_request("plain miss of line E after the Cancel", line_e, 1, 1'b0, taken_f, txn_e);
    quiet_watch = 1'b0;
    step(2);

    $display("tx_flag: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule

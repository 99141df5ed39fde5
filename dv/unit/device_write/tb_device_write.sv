module tb_device_write;
  import ewh_pkg::*;

  localparam int unsigned NumThreads = Threads;
  localparam core_id_t CoreId = core_id_t'(37);
  localparam int unsigned Depth = 16;
  localparam int unsigned PhaseCycles = 20000;
  localparam int unsigned DrainLimit = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // stimulus
  sb_entry_t [NumThreads-1:0] sb_head;
  logic req_ready;
  logic dat_ready;
  logic ack_valid;
  logic [TxnIdWidth-1:0] ack_txn;

  // design outputs
  logic [NumThreads-1:0] sb_pop;
  logic req_valid;
  fab_req_t req;
  logic dat_valid;
  fab_dat_out_t dat;

  ewh_device_write u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .core_id_i(CoreId),
      .sb_head_i(sb_head),
      .sb_pop_o(sb_pop),
      .device_req_valid_o(req_valid),
      .device_req_ready_i(req_ready),
      .device_req_o(req),
      .device_dat_valid_o(dat_valid),
      .device_dat_ready_i(dat_ready),
      .device_dat_o(dat),
      .device_ack_valid_i(ack_valid),
      .device_ack_txn_i(ack_txn)
  );

  int unsigned errors;
  int unsigned passed;
  int unsigned failed;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at %0t: %s", $time, message);
    end
  endtask

  // store buffers of both threads, head first; the testbench pops plain heads as the drain
  sb_entry_t buffer[NumThreads][$];
  int unsigned next_index[NumThreads];

  // fabric and transfer model
  bit waiting[NumThreads];
  int ack_delay[NumThreads];
  bit active;
  int active_thread;
  bit req_done;
  bit dat_done;
  int last_thread;
  bit [NumThreads-1:0] eligible_before;
  bit idle_before;

  // phase settings, in percent
  int unsigned device_share;
  int unsigned push_chance;
  int unsigned ready_chance;
  int unsigned plain_pop_chance;
  bit pushing;

  // coverage
  int unsigned transfers[NumThreads];
  int unsigned turns;
  int unsigned req_first;
  int unsigned dat_first;
  int unsigned together;
  int unsigned held;
  int unsigned upper_half;
  int unsigned plain_pops;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic sb_entry_t random_entry(int thread);
    sb_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.index = SbIndexWidth'(next_index[thread]);
    entry.addr = {$urandom, $urandom};
    entry.addr[3:0] = '0;
    entry.data = {$urandom, $urandom, $urandom, $urandom};
    entry.mask = ChunkBytes'($urandom);
    if (entry.mask == '0) begin
      entry.mask = ChunkBytes'(1);
    end
    entry.device = chance(device_share);
    entry.owned = !entry.device;
    entry.committed = !entry.device && chance(50);
    next_index[thread]++;
    return entry;
  endfunction

  function automatic logic [TxnIdWidth-1:0] device_txn(int thread);
    return TxnIdWidth'(TxnDeviceBase + thread);
  endfunction

  // expected beat of a WriteDevice: the chunk in its half, zero mask elsewhere
  function automatic fab_dat_out_t expected_beat(int thread, sb_entry_t entry);
    fab_dat_out_t beat;
    int half;
    beat = '0;
    beat.snoop = 1'b0;
    beat.source = CoreId;
    beat.id = SnoopIdWidth'(TxnDeviceBase + thread);
    beat.beat = entry.addr[5];
    half = int'(entry.addr[4]);
    for (int byte_index = 0; byte_index < ChunkBytes; byte_index++) begin
      beat.data[8*(16*half+byte_index)+:8] = entry.data[8*byte_index+:8];
      beat.mask[16*half+byte_index] = entry.mask[byte_index];
    end
    return beat;
  endfunction

  function automatic bit [NumThreads-1:0] eligible();
    bit [NumThreads-1:0] ready;
    for (int thread = 0; thread < NumThreads; thread++) begin
      ready[thread] = buffer[thread].size() > 0 && buffer[thread][0].device && !waiting[thread];
    end
    return ready;
  endfunction

  task automatic drive();
    for (int thread = 0; thread < NumThreads; thread++) begin
      sb_head[thread] = buffer[thread].size() > 0 ? buffer[thread][0] : '0;
    end
    req_ready = chance(ready_chance);
    dat_ready = chance(ready_chance);

    // one DeviceAck a cycle, lower thread first when both are due
    ack_valid = 1'b0;
    ack_txn   = TxnIdWidth'($urandom);
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (waiting[thread] && ack_delay[thread] > 0) begin
        ack_delay[thread]--;
      end
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (!ack_valid && waiting[thread] && ack_delay[thread] == 0) begin
        ack_valid = 1'b1;
        ack_txn   = device_txn(thread);
      end
    end
  endtask

  // checks on the settled outputs, then the model steps as the clock edge will
  task automatic check_and_step();
    bit [NumThreads-1:0] ready_now;
    bit started;
    bit idle_now;
    ready_now = eligible();

    // pops only at the thread's own DeviceAck
    for (int thread = 0; thread < NumThreads; thread++) begin
      bit expect_pop;
      expect_pop = ack_valid && ack_txn == device_txn(thread) && waiting[thread];
      if (sb_pop[thread] != expect_pop) begin
        fail($sformatf("thread %0d pop %0d, expected %0d", thread, sb_pop[thread], expect_pop));
      end
    end

    // a transfer starts with both channels valid
    started = 1'b0;
    if (!active && (req_valid || dat_valid)) begin
      int thread;
      thread = int'(req.txn) - TxnDeviceBase;
      if (!(req_valid && dat_valid)) begin
        fail("a transfer started with only one channel valid");
      end
      if (thread < 0 || thread >= NumThreads || buffer[thread].size() == 0) begin
        fail($sformatf("WriteDevice with ID %0d and no store", req.txn));
        $finish;
      end
      if (!idle_before || !eligible_before[thread]) begin
        fail($sformatf("thread %0d sent a head that was not a waiting device store", thread));
      end
      if (eligible_before == '1 && thread == last_thread) begin
        fail($sformatf("thread %0d sent twice in a row while the other thread waited", thread));
      end
      if (eligible_before == '1) begin
        turns++;
      end
      active = 1'b1;
      active_thread = thread;
      last_thread = thread;
      req_done = 1'b0;
      dat_done = 1'b0;
      started = 1'b1;
      transfers[thread]++;
      if (buffer[thread][0].addr[4]) begin
        upper_half++;
      end
    end

    // a ready device head is taken in the next cycle
    if (!active && idle_before && eligible_before != '0) begin
      fail("a device head waited while no transfer was in flight");
    end
    idle_now = !active;

    if (active) begin
      sb_entry_t head;
      head = buffer[active_thread][0];
      if (req_valid == req_done) begin
        fail($sformatf("request valid %0d after %0d taken", req_valid, req_done));
      end
      if (dat_valid == dat_done) begin
        fail($sformatf("data valid %0d after %0d taken", dat_valid, dat_done));
      end
      if (req_valid) begin
        if (req.op != ReqWriteDevice || req.source != CoreId ||
            req.txn != device_txn(active_thread) || req.addr != head.addr || req.tx != 1'b0) begin
          fail($sformatf("request %p for head %p", req, head));
        end
      end
      if (dat_valid && dat != expected_beat(active_thread, head)) begin
        fail($sformatf("data beat %p, expected %p", dat, expected_beat(active_thread, head)));
      end
      if (!started && ((req_valid && !req_done) || (dat_valid && !dat_done))) begin
        held++;
      end
    end else if (req_valid || dat_valid) begin
      fail("a channel is valid with no transfer in flight");
    end

    // clock edge: handshakes, DeviceAck, the drain's pops of plain heads and new stores
    if (active) begin
      bit req_fire;
      bit dat_fire;
      req_fire = req_valid && req_ready;
      dat_fire = dat_valid && dat_ready;
      if (req_fire && dat_fire && !req_done && !dat_done) begin
        together++;
      end else if (req_fire && !dat_done) begin
        req_first++;
      end else if (dat_fire && !req_done) begin
        dat_first++;
      end
      req_done = req_done || req_fire;
      dat_done = dat_done || dat_fire;
    end

    for (int thread = 0; thread < NumThreads; thread++) begin
      if (sb_pop[thread]) begin
        void'(buffer[thread].pop_front());
        waiting[thread] = 1'b0;
      end else if (buffer[thread].size() > 0 && !buffer[thread][0].device &&
                   chance(plain_pop_chance)) begin
        void'(buffer[thread].pop_front());
        plain_pops++;
      end
    end

    if (active && req_done && dat_done) begin
      active = 1'b0;
      waiting[active_thread] = 1'b1;
      ack_delay[active_thread] = $urandom % 12;
    end

    for (int thread = 0; thread < NumThreads; thread++) begin
      if (pushing && buffer[thread].size() < Depth && chance(push_chance)) begin
        buffer[thread].push_back(random_entry(thread));
      end
    end

    // the design decides a start on this cycle's heads and wait flags
    idle_before = idle_now;
    eligible_before = ready_now;
  endtask

  task automatic run_phase(string name, int unsigned device_percent, int unsigned push_percent,
                           int unsigned ready_percent, int unsigned plain_pop_percent);
    int unsigned errors_before;
    int unsigned sent_before;
    int unsigned cycles;
    errors_before = errors;
    sent_before = transfers[0] + transfers[1];
    device_share = device_percent;
    push_chance = push_percent;
    ready_chance = ready_percent;
    plain_pop_chance = plain_pop_percent;
    pushing = 1'b1;
    for (int cycle = 0; cycle < PhaseCycles; cycle++) begin
      @(negedge clk);
      drive();
      #1;
      check_and_step();
    end

    // no new stores until every buffer is empty
    pushing = 1'b0;
    plain_pop_chance = 100;
    cycles = 0;
    while ((buffer[0].size() > 0 || buffer[1].size() > 0 || active) && cycles < DrainLimit) begin
      @(negedge clk);
      drive();
      #1;
      check_and_step();
      cycles++;
    end
    if (cycles == DrainLimit) begin
      fail($sformatf("%s: buffers not empty after %0d cycles", name, DrainLimit));
    end
    if (transfers[0] + transfers[1] == sent_before) begin
      fail($sformatf("%s: no WriteDevice sent", name));
    end

    if (errors == errors_before) begin
      passed++;
      $display("PASS %s: %0d transfers", name, transfers[0] + transfers[1] - sent_before);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    sb_head = '0;
    req_ready = 1'b0;
    dat_ready = 1'b0;
    ack_valid = 1'b0;
    ack_txn = '0;
    active = 1'b0;
    last_thread = 1;
    idle_before = 1'b1;
    eligible_before = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      waiting[thread] = 1'b0;
      ack_delay[thread] = 0;
      next_index[thread] = 0;
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_phase("mixed stores, random fabric", 40, 30, 50, 50);
    run_phase("device stores only, fabric always ready", 100, 80, 100, 100);
    run_phase("device stores only, slow fabric", 100, 50, 15, 100);

    $display(
        "covered: transfers %0d and %0d, turns %0d, request first %0d, data first %0d, together %0d, held %0d, upper half %0d, plain pops %0d",
        transfers[0], transfers[1], turns, req_first, dat_first, together, held, upper_half,
        plain_pops);
    if (transfers[0] == 0 || transfers[1] == 0 || turns == 0 || req_first == 0 ||
        dat_first == 0 || together == 0 || held == 0 || upper_half == 0 || plain_pops == 0) begin
      $display("FAIL coverage: a case was not reached");
      failed++;
    end else begin
      passed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

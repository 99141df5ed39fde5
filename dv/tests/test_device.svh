// device loads and stores of core 0 outside and inside transactions, with
// cached traffic beside them
class test_device extends ewh_test;
  int unsigned device_stores[2];
  int unsigned device_acks;
  int unsigned read_requests;
  int unsigned write_requests;
  line_addr_t  no_reads[$];
  line_addr_t  no_writes[$];
  bit          monitoring;

  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.make_pools(8, 32, 24);
    cfg.latency_max = 10;
  endfunction

  function paddr_t device_address(int index);
    return cfg.device_base + 64 * paddr_t'(index);
  endfunction

  function logic [63:0] device_value(paddr_t addr);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) value[8*i+:8] = env.home.device_byte(addr + paddr_t'(i));
    return value;
  endfunction

  // a store buffer holding a device store that has no DeviceAck is never empty,
  // and every ReadDevice names a device load of the core with its size
  function void check_cycle(longint now);
    virtual ewh_core_if core_vif = env.cores[0].vif;
    virtual ewh_fabric_if fabric_vif = env.home.vif[0];
    for (int t = 0; t < 2; t++) begin
      if (core_vif.store_buffer_empty[t] && device_stores[t] > device_acks)
        env.error("test", $sformatf(
                  "store buffer of thread %0d empty with %0d device stores accepted and %0d DeviceAcks",
                  t,
                  device_stores[t],
                  device_acks
                  ));
    end
    if (core_vif.store_req_valid && core_vif.store_req_ready[core_vif.store_req.thread] &&
        core_vif.store_req.device) begin
      ewh_thread_state st = env.cores[0].threads[core_vif.store_req.thread];
      if (st.state == ThreadIdle && !st.ack_needed) device_stores[core_vif.store_req.thread]++;
    end
    if (fabric_vif.rsp_in_valid && fabric_vif.rsp_in_ready && fabric_vif.rsp_in.op == RspDeviceAck)
      device_acks++;
    if (fabric_vif.req_valid && fabric_vif.req_ready) begin
      fab_req_t req = fabric_vif.req;
      if ((req.op == ReqReadDevice && line_of(req.addr) inside {no_reads}) ||
          (req.op == ReqWriteDevice && line_of(req.addr) inside {no_writes}))
        env.error("test", $sformatf(
                  "%s %h for a device access made inside a transaction", req.op.name(), req.addr));
      if (req.op == ReqReadDevice) begin
        bit found = 0;
        read_requests++;
        for (int t = 0; t < 2; t++)
        foreach (env.cores[0].threads[t].loads[id]) begin
          ewh_load_flight flight = env.cores[0].threads[t].loads[id];
          if (flight.op.kind == OpDeviceLoad && flight.accepted >= 0 && !flight.transactional &&
              flight.op.addr == req.addr && flight.op.size == req.size)
            found = 1;
        end
        if (!found)
          env.error("test", $sformatf(
                    "ReadDevice %h size %0d matches no device load in flight",
                    req.addr,
                    size_bytes(
                        req.size
                    )
                    ));
      end
      if (req.op == ReqWriteDevice) write_requests++;
    end
  endfunction

  task monitor();
    while (monitoring) begin
      @(env.cycle_done);
      check_cycle(env.cycle);
    end
  endtask

  virtual task body();
    ewh_script writer = script(0);
    ewh_script other = script(1);
    ewh_script observer = script(2);
    ewh_traffic traffic = new();
    ewh_abort_note notes[$];
    logic [127:0] data;
    int disallowed = 0;

    monitoring = 1;
    fork
      monitor();
    join_none

    // a device store after a cached store to a line that misses, seen by another core
    for (int round = 0; round < 8; round++) begin
      paddr_t cached = line_address(60 + round, 3800);
      paddr_t flag = device_address(round);
      data = {$urandom(), $urandom(), $urandom(), $urandom()};
      writer.store(cached, data);
      writer.store_random(flag, 16'h00FF);
      writer.signal(100 + round);
      observer.wait_for(200 + round);
      observer.load_expect(cached, SizeDouble, data[63:0]);
      observer.load_expect(cached + 8, SizeDouble, data[127:64]);
    end
    writer.fence();

    // a device load waits for the device store that covers it
    for (int round = 0; round < 8; round++) begin
      paddr_t target = device_address(16 + round) + 16 * (round % 4);
      data = {$urandom(), $urandom(), $urandom(), $urandom()};
      writer.store(target, data);
      writer.load_expect(target + 8, SizeDouble, data[127:64]);
      writer.load_expect(target + 4, SizeWord, 64'(data[63:32]));
      writer.store_random(line_address(70 + round, 3800), 16'hF0F0);
      writer.load(line_address(70 + round, 3800));
    end
    writer.fence();

    // device accesses inside a transaction abort it and leave no trace
    for (int round = 0; round < 4; round++) begin
      paddr_t quiet_load = device_address(32 + round);
      paddr_t quiet_store = device_address(40 + round);
      no_reads.push_back(line_of(quiet_load));
      no_writes.push_back(line_of(quiet_store));
      writer.tx_begin();
      writer.load(line_address(80 + round, 3800));
      writer.load(quiet_load + 8 * round);
      writer.delay(20);
      writer.tx_commit(1, 0);
      writer.tx_begin();
      writer.store_random(line_address(80 + round, 3800) + 16);
      writer.store_random(quiet_store, 16'hFFFF);
      writer.delay(20);
      writer.tx_commit(1, 0);
    end
    writer.fence();
    writer.signal(300);
    other.wait_for(300);
    for (int round = 0; round < 4; round++) begin
      paddr_t quiet_store = device_address(40 + round);
      other.load_expect(quiet_store + 8, SizeDouble, device_value(quiet_store + 8));
    end
    other.fence();
    other.signal(301);

    submit(writer);
    submit(other);
    submit(observer);

    // the observer reads the cached line once the device store reached the fabric
    for (int round = 0; round < 8; round++) begin
      paddr_t flag = device_address(round);
      wait_flag(100 + round);
      while (!env.home.device_memory.exists(flag) && !env.stopped) env.wait_cycles(1);
      env.flags[200 + round] = 1;
    end
    wait_flag(301);

    // both threads with device and cached traffic, other cores cached only
    traffic.device_percent = 20;
    traffic.tx_percent = 30;
    traffic.tx_device_percent = 10;
    traffic.interrupt_percent = 0;
    random_traffic(traffic, 6, 8'b0000_0011);
    traffic.device_percent = 0;
    traffic.tx_device_percent = 0;
    random_traffic(traffic, 4, 8'b0011_1100);
    run_programs(200000);
    finish();
    monitoring = 0;

    notes = env.cores[0].abort_log;
    foreach (notes[i]) if (notes[i].cause == CauseDisallowed && notes[i].line inside {no_reads, no_writes})
      disallowed++;
    if (disallowed != 8)
      env.error("test", $sformatf(
                "%0d of 8 directed device accesses inside transactions aborted with cause disallowed access",
                disallowed
                ));
    env.note($sformatf(
             "device stores %0d and %0d, DeviceAcks %0d, ReadDevice %0d, WriteDevice %0d",
             device_stores[0],
             device_stores[1],
             device_acks,
             read_requests,
             write_requests
             ));
    if (device_acks != device_stores[0] + device_stores[1] || write_requests != device_acks)
      env.error("test", "device stores, WriteDevice requests and DeviceAcks do not match");
  endtask
endclass

class test_coherence_random extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.make_pools(16, 96, 48);
  endfunction

  virtual task body();
    ewh_traffic traffic = new();
    traffic.device_percent = 3;
    traffic.blocks_min = 8;
    traffic.blocks_max = 14;
    random_traffic(traffic, 24, '1);
    run_programs(300000);
    finish();
  endtask
endclass

// transactions in requester-wins mode with conflicts, nesting, explicit aborts,
// interrupts, device accesses inside transactions and capacity overflows
class test_tx_random extends ewh_test;
  bit spill;

  function new(ewh_env env, bit spill = 0);
    super.new(env);
    this.spill = spill;
  endfunction

  virtual function void configure();
    cfg.make_pools(12, 64, 32);
  endfunction

  virtual task body();
    ewh_traffic traffic = new();
    if (spill) set_modes(0, 0, 1);
    traffic.tx_percent = 60;
    traffic.hot_percent = 25;
    traffic.shared_percent = 25;
    traffic.nest_percent = 25;
    traffic.explicit_abort_percent = 8;
    traffic.interrupt_percent = 6;
    traffic.overflow_percent = 6;
    traffic.nesting_overflow_percent = 3;
    traffic.tx_device_percent = 3;
    traffic.device_percent = 2;
    traffic.blocks_min = 6;
    traffic.blocks_max = 12;
    random_traffic(traffic, 20, '1);
    run_programs(400000);
    finish();
  endtask
endclass

// transactions that overflow one set, on their own and against other traffic
class test_tx_capacity extends ewh_test;
  bit spill;

  function new(ewh_env env, bit spill);
    super.new(env);
    this.spill = spill;
  endfunction

  virtual function void configure();
    cfg.make_pools(8, 32, 32);
  endfunction

  virtual task body();
    ewh_traffic traffic = new();
    set_modes(0, 0, spill);
    traffic.tx_percent = 80;
    traffic.overflow_percent = 45;
    traffic.overflow_writes_percent = spill ? 60 : 40;
    traffic.explicit_abort_percent = 0;
    traffic.interrupt_percent = 0;
    traffic.hot_percent = 10;
    traffic.shared_percent = 20;
    traffic.blocks_min = 4;
    traffic.blocks_max = 8;
    random_traffic(traffic, 10, '1);
    run_programs(400000);
    finish();
  endtask
endclass

class test_smoke extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    ewh_script thread0 = script(0);
    ewh_script thread2 = script(2);
    thread0.load(40'h00_0100_0040);
    thread0.store(40'h00_0100_0040, 128'h0123_4567_89ab_cdef_0011_2233_4455_6677, 16'h00FF);
    thread0.load(40'h00_0100_0040);
    thread0.tx_begin();
    thread0.store(40'h00_0100_0050, 128'h1);
    thread0.load(40'h00_0100_0050);
    thread0.tx_commit();
    thread0.fence();
    thread2.delay(100);
    thread2.load(40'h00_0100_0040);
    thread2.load(40'h00_0100_0048);
    thread2.load(40'h00_0100_0050);
    submit(thread0);
    submit(thread2);
    run_programs(5000);
    finish();
  endtask
endclass

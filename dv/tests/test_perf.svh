// loads per cycle on a random hit stream, with both ports offered a load every
// cycle and the store port a store one cycle in four
class test_perf_load_throughput extends ewh_test;
  int lines;

  function new(ewh_env env, int lines);
    super.new(env);
    this.lines = lines;
  endfunction

  virtual function void configure();
    cfg.fabric_random = 0;
    cfg.latency_min = 1;
    cfg.loads_in_flight = 40;
  endfunction

  function paddr_t working_line(int index);
    // spread evenly over the sets, so that the working set never evicts itself
    return line_address(index % 128, 2100 + index / 128);
  endfunction

  virtual task body();
    ewh_script warm = script(0);
    ewh_script loads = script(0);
    ewh_script stores = script(1);
    longint start, stop;
    longint unsigned hits_before, replays_before;
    int cycles = 12000;

    for (int i = 0; i < lines; i++) warm.store_random(working_line(i), 16'h0001);
    warm.fence();
    for (int i = 0; i < lines; i++) warm.load(working_line(i));
    submit(warm);
    run_programs(200000);
    env.wait_cycles(20);

    cfg.load_idle_percent  = 0;
    cfg.store_idle_percent = 75;
    for (int i = 0; i < 2 * cycles + 2000; i++)
      loads.load(working_line($urandom_range(lines - 1)) + 8 * $urandom_range(7));
    for (int i = 0; i < cycles / 4 + 500; i++)
      stores.store_random(working_line($urandom_range(lines - 1)) + 16 * $urandom_range(3),
                          16'($urandom()) | 16'h0100);
    env.cores[0].require_hits = 1;
    submit(loads);
    submit(stores);
    env.wait_cycles(200);
    start = env.cycle;
    hits_before = env.cores[0].hits;
    replays_before = env.cores[0].replays;
    env.wait_cycles(cycles);
    stop = env.cycle;
    begin
      real rate = real'(env.cores[0].hits - hits_before) / real'(stop - start);
      env.note($sformatf(
               "%0d hits and %0d replays in %0d cycles",
               env.cores[0].hits - hits_before,
               env.cores[0].replays - replays_before,
               stop - start
               ));
      figure($sformatf("loads per cycle, %0d-line working set", lines), rate, 1.8, 1);
    end
    run_programs(400000);
    env.cores[0].require_hits = 0;
    cfg.load_idle_percent = 20;
    cfg.store_idle_percent = 20;
    finish();
    figure("hit latency, every hit", real'(HitLatency), 4.0, 0, " cycles");
  endtask
endclass

// commit and abort latency over write-set sizes from 1 to 16 stores
class test_perf_tx_latency extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual task body();
    ewh_script core0 = script(0);
    for (int size = 1; size <= 16; size++) begin
      for (int i = 0; i < size; i++) core0.store_random(line_address(i * 5, 2200 + size));
      core0.fence();
      core0.tx_begin();
      for (int i = 0; i < size; i++)
      core0.store_random(line_address(i * 5, 2200 + size) + 16, 16'h0FF0);
      core0.tx_commit();
      core0.tx_begin();
      for (int i = 0; i < size; i++)
      core0.store_random(line_address(i * 5, 2200 + size) + 32, 16'hFFFF);
      core0.delay(30);
      core0.tx_abort(8'(size));
      core0.tx_begin();
      for (int i = 0; i < size; i++)
      core0.store_random(line_address(i * 5, 2200 + size) + 48, 16'hFFFF);
      core0.delay(30);
      core0.interrupt(4);
      core0.delay(10);
      core0.tx_commit(1, 0);
    end
    submit(core0);
    run_programs(100000);
    finish();
    figure("commit latency", real'(env.cores[0].commit_latency_max), 4.0, 0, " cycles");
    figure("explicit abort latency", real'(env.cores[0].abort_latency_max), 4.0, 0, " cycles");
    figure("interrupt abort latency", real'(env.cores[0].interrupt_latency_max), 4.0, 0, " cycles");
    if (env.cores[0].commits != 16)
      env.error("test", $sformatf("%0d of 16 commits", env.cores[0].commits));
    if (env.cores[0].thread_aborts[0][CauseExplicit] != 16 || env.cores[0].thread_aborts[0][CauseInterrupt] != 16)
      env.error("test", $sformatf(
                "%0d explicit and %0d interrupt aborts of 16 each",
                env.cores[0].thread_aborts[0][CauseExplicit],
                env.cores[0].thread_aborts[0][CauseInterrupt]
                ));
  endtask
endclass

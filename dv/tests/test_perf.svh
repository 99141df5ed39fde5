// loads per cycle on a random hit stream, with both ports offered a load every
// cycle and the store port a store one cycle in four
class test_perf_load_throughput extends ewh_test;
  int lines;
  int snoop_period;
  bit snooping;

  function new(ewh_env env, int lines, int snoop_period = 0);
    super.new(env);
    this.lines = lines;
    this.snoop_period = snoop_period;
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

  // every core is snooped for lines that no cache holds, one core a cycle in turn
  task snoop_misses();
    int next = 0;
    while (snooping) begin
      for (int c = 0; c < Cores && snooping; c++) begin
        env.home.probe(c, line_of(line_address(next % 128, 2600 + next / 128 % 4)), env.cycle);
        next++;
        env.wait_cycles(snoop_period / Cores);
      end
    end
  endtask

  task measure(int cycles, string name, output real rate);
    longint start, stop;
    longint unsigned hits_before, replays_before;
    start = env.cycle;
    hits_before = env.cores[0].hits;
    replays_before = env.cores[0].replays;
    env.wait_cycles(cycles);
    stop = env.cycle;
    rate = real'(env.cores[0].hits - hits_before) / real'(stop - start);
    env.note($sformatf(
             "%0d hits and %0d replays in %0d cycles",
             env.cores[0].hits - hits_before,
             env.cores[0].replays - replays_before,
             stop - start
             ));
    figure(name, rate, 1.8, 1);
  endtask

  virtual task body();
    ewh_script warm = script(0);
    ewh_script loads = script(0);
    ewh_script stores = script(1);
    int cycles = 12000;
    int windows = snoop_period > 0 ? 2 : 1;
    real rate;

    for (int i = 0; i < lines; i++) warm.store_random(working_line(i), 16'h0001);
    warm.fence();
    for (int i = 0; i < lines; i++) warm.load(working_line(i));
    submit(warm);
    run_programs(200000);
    env.wait_cycles(20);

    cfg.load_idle_percent  = 0;
    cfg.store_idle_percent = 75;
    for (int i = 0; i < 2 * windows * cycles + 2000; i++)
      loads.load(working_line($urandom_range(lines - 1)) + 8 * $urandom_range(7));
    for (int i = 0; i < windows * cycles / 4 + 500; i++)
      stores.store_random(working_line($urandom_range(lines - 1)) + 16 * $urandom_range(3),
                          16'($urandom()) | 16'h0100);
    env.cores[0].require_hits = 1;
    submit(loads);
    submit(stores);
    env.wait_cycles(200);
    measure(cycles, $sformatf("loads per cycle, %0d-line working set", lines), rate);
    if (snoop_period > 0) begin
      real snooped;
      // A snoop claims the 4 macros of its line's set for one cycle, 4 of the
      // 16 that the loads spread over. If every claim held off the loads to
      // its macros, a quarter of a cycle's loads would be lost per snoop. The
      // control port grants the snoop only in a cycle whose loads leave those
      // macros free, and holds loads off only once it has waited ReserveWait
      // cycles, so only the reserved grants cost loads.
      real per_port = rate / 2.0;
      real free = (1.0 - per_port / 4.0) ** 2;
      real reserved = (1.0 - free) ** real'(DefaultCfg.ReserveWait);
      real bound = rate * (1.0 - 1.0 / 4.0 / real'(snoop_period));
      real estimate = rate - reserved * rate / 4.0 / real'(snoop_period);
      snooping = 1;
      fork
        snoop_misses();
      join_none
      measure(cycles, $sformatf(
              "loads per cycle, %0d-line working set, a snoop every %0d cycles at each core",
              lines, snoop_period), snooped);
      snooping = 0;
      env.note($sformatf(
               "loads per cycle %0.3f without snoops, %0.3f with snoops, %0.3f expected from the reserved claims (%0.4f of the snoops), %0.3f if every claim held off loads",
               rate, snooped, estimate, reserved, bound));
      if (env.home.snoops_accepted < longint'(cycles / snoop_period))
        env.error("test", $sformatf("only %0d snoops were accepted", env.home.snoops_accepted));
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

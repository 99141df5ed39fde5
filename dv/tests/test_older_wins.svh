// four cores and eight threads increment 8 shared counters in older-wins mode
class test_fairness_older_wins extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.max_retries = 100000;
    cfg.latency_min = 2;
    cfg.latency_max = 10;
  endfunction

  virtual task body();
    int iterations = 40;
    int unsigned low = '1, high = 0;
    int worst = 0;
    set_modes(1, 0, 0);
    for (int agent = 0; agent < Agents; agent++) begin
      ewh_script thread = script(agent);
      for (int i = 0; i < iterations; i++) begin
        paddr_t counter = line_address(2 * $urandom_range(7), 2400);
        thread.tx_begin();
        thread.load(counter);
        thread.delay($urandom_range(6));
        thread.store_random(counter, 16'h00FF);
        thread.tx_commit();
        thread.delay($urandom_range(10));
      end
      submit(thread);
    end
    while (!env.stopped) begin
      bit any_done = 0;
      for (int agent = 0; agent < Agents; agent++)
      if (env.cores[agent/2].threads[agent%2].finished()) any_done = 1;
      if (any_done) break;
      env.wait_cycles(1);
    end
    for (int agent = 0; agent < Agents; agent++) begin
      int unsigned commits = env.cores[agent/2].thread_commits[agent%2];
      if (commits < low) low = commits;
      if (commits > high) high = commits;
    end
    for (int c = 0; c < Cores; c++)
      if (env.cores[c].conflict_run_max > worst) worst = env.cores[c].conflict_run_max;
    env.note($sformatf("commits when the first thread finished: lowest %0d, highest %0d", low, high
             ));
    figure("lowest over highest commit count", real'(low) / real'(high), 0.8, 1);
    run_programs(400000);
    finish();
    for (int c = 0; c < Cores; c++)
      if (env.cores[c].conflict_run_max > worst) worst = env.cores[c].conflict_run_max;
    figure("conflict aborts of one transaction", real'(worst), 16.0, 0);
  endtask
endclass

// an older holder that keeps aborting by conflict and reading the line again
// refuses a non-transactional store for at most the budget
class test_dr6_looping_holder extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.max_retries = 100000;
  endfunction

  virtual task body();
    ewh_script holder = script(0);
    ewh_script disturber = script(4);
    ewh_script requester = script(2);
    paddr_t x = line_address(33, 2500);
    paddr_t y = line_address(34, 2500);
    longint start;
    set_modes(1, 0, 0);
    for (int c = 0; c < Cores; c++) apb_write(c, 12'h00C, 32'd64);
    for (int i = 0; i < 30; i++) begin
      holder.tx_begin();
      holder.load(x);
      holder.load(y);
      holder.delay(120);
      holder.tx_commit();
      disturber.delay(90);
      disturber.store_random(y, 16'h0001);
      disturber.fence();
    end
    requester.delay(200);
    for (int i = 0; i < 8; i++) begin
      requester.store_random(x + 16, 16'h0010);
      requester.fence();
    end
    submit(holder);
    submit(disturber);
    submit(requester);
    start = env.cycle;
    while (!env.cores[1].threads[0].finished() && !env.stopped) env.wait_cycles(1);
    figure("cycles for 8 fenced stores against a looping older holder",
           real'(env.cycle - start - 200), 8.0 * (64 + 300), 0);
    run_programs(400000);
    finish();
  endtask
endclass

// more refused requesters than tracker entries
class test_dr7_tracker_full extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.max_retries = 100000;
  endfunction

  virtual task body();
    ewh_script holder = script(0);
    set_modes(1, 0, 0);
    for (int i = 0; i < 6; i++) begin
      holder.tx_begin();
      for (int line = 0; line < 12; line++) holder.load(line_address(line * 3, 2600));
      holder.delay(400);
      holder.tx_commit();
    end
    submit(holder);
    for (int agent = 1; agent < Agents; agent++) begin
      ewh_script thread = script(agent);
      thread.delay(100);
      for (int i = 0; i < 12; i++) begin
        thread.tx_begin();
        thread.store_random(line_address(((agent + i) % 12) * 3, 2600), 16'h0001 << agent);
        thread.tx_commit();
        thread.delay($urandom_range(40));
      end
      submit(thread);
    end
    run_programs(400000);
    finish();
    env.note($sformatf(
             "snoop retries %0d, refusals %0d", env.home.snoop_retries, env.home.snoop_refusals));
    begin
      int worst = 0;
      for (int c = 0; c < Cores; c++)
      if (env.cores[c].conflict_run_max > worst) worst = env.cores[c].conflict_run_max;
      figure("conflict aborts of one transaction", real'(worst), 16.0, 0);
    end
  endtask
endclass

// the two threads of one core write one line in transactions, older-wins mode
class test_older_wins_same_core extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.max_retries = 100000;
  endfunction

  virtual task body();
    set_modes(1, 0, 0);
    for (int t = 0; t < 2; t++) begin
      ewh_script thread = script(t);
      for (int i = 0; i < 10; i++) begin
        thread.tx_begin();
        thread.store_random(line_address(44, 2700), 16'h0001 << t);
        thread.delay(5);
        thread.tx_commit();
      end
      submit(thread);
    end
    run_programs(20000);
    finish();
    figure("conflict aborts of one transaction", real'(env.cores[0].conflict_run_max), 16.0, 0);
  endtask
endclass

// a miss of the oldest transaction meets a younger transaction's entry of the
// same line on its own core while a holder of middle age refuses that entry
class test_dr8_cross_thread_merge extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.max_retries = 100000;
    cfg.latency_min = 2;
    cfg.latency_max = 8;
  endfunction

  virtual task body();
    ewh_script oldest = script(1);
    ewh_script youngest = script(0);
    ewh_script holder = script(2);
    set_modes(1, 0, 0);
    for (int i = 0; i < 8; i++) begin
      paddr_t line = line_address(66 + i, 2800);
      oldest.tx_begin();
      oldest.signal(10 * i);
      oldest.delay(60);
      oldest.load(line + 8);
      oldest.tx_commit();
      oldest.wait_for(10 * i + 3);
      holder.wait_for(10 * i);
      holder.tx_begin();
      holder.store_random(line, 16'h00FF);
      holder.signal(10 * i + 1);
      holder.delay(150);
      holder.tx_commit();
      holder.fence();
      youngest.wait_for(10 * i + 1);
      youngest.tx_begin();
      youngest.load(line + 16);
      youngest.tx_commit();
      youngest.signal(10 * i + 3);
    end
    submit(oldest);
    submit(youngest);
    submit(holder);
    run_programs(100000);
    finish();
    begin
      int worst = 0;
      for (int c = 0; c < Cores; c++)
      if (env.cores[c].conflict_run_max > worst) worst = env.cores[c].conflict_run_max;
      figure("conflict aborts of one transaction", real'(worst), 16.0, 0);
    end
    if (env.cores[0].thread_commits[1] != 8)
      env.error("test", $sformatf(
                "the oldest thread committed %0d of 8 transactions", env.cores[0].thread_commits[1]
                ));
  endtask
endclass

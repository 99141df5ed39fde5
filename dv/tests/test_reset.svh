// reset in the middle of traffic, then traffic again on what the home node kept
class test_reset_mid_traffic extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.make_pools(12, 48, 32);
  endfunction

  virtual task body();
    ewh_traffic traffic = new();
    traffic.tx_percent = 40;
    traffic.interrupt_percent = 0;
    traffic.device_percent = 2;
    for (int round = 0; round < 3; round++) begin
      random_traffic(traffic, 8, '1);
      env.wait_cycles(1500 + $urandom_range(1500));
      env.poke_during_reset = 1;
      env.reset_system(3 + $urandom_range(5));
      env.poke_during_reset = 0;
      env.note($sformatf("reset %0d released", round));
    end
    random_traffic(traffic, 4, '1);
    run_programs(200000);
    finish();
    env.note($sformatf("reset cycles checked: %0d", env.reset_cycles_checked));
  endtask
endclass

// every input offered from the release on, nothing taken before the first cycle
// after reset and everything taken in it
class test_reset_first_cycle extends ewh_test;
  function new(ewh_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.fabric_random = 0;
    cfg.latency_min = 1;
    cfg.load_idle_percent = 0;
    cfg.store_idle_percent = 0;
  endfunction

  function void check_counts(string when, int loads, int stores, bit command, int snoops);
    if (env.cores[0].loads_accepted != loads || env.cores[0].stores_accepted != stores ||
        env.cores[0].threads[1].cmd_waiting != command || env.home.snoops_accepted != snoops)
      env.error("core 0 reset", $sformatf(
                "%s: %0d loads, %0d stores, command %0d and %0d snoops accepted, expected %0d, %0d, %0d and %0d",
                when,
                env.cores[0].loads_accepted,
                env.cores[0].stores_accepted,
                env.cores[0].threads[1].cmd_waiting,
                env.home.snoops_accepted,
                loads,
                stores,
                command,
                snoops
                ));
  endfunction

  virtual task body();
    for (int round = 0; round < 4; round++) begin
      ewh_script first = script(0);
      ewh_script second = script(1);
      ewh_apb_driver apb = env.apb[0];
      virtual ewh_apb_if apb_vif = apb.vif;
      virtual ewh_fabric_if fabric_vif = env.home.vif[0];
      longint released;
      first.load(line_address(7, 2300 + round));
      first.load(line_address(7, 2300 + round) + 16);
      first.store_random(line_address(8, 2300 + round));
      first.fence();
      second.tx_begin();
      second.load(line_address(7, 2300 + round) + 8);
      second.tx_commit();

      env.poke_during_reset = 1;
      env.reset_assert();
      env.wait_cycles(4 + round);
      submit(first);
      submit(second);
      env.home.probe(0, line_of(line_address(9, 2300 + round)), env.cycle);
      env.reset_release();
      env.poke_during_reset = 0;
      released = env.cycle;

      // rst_ni is sampled high first at the edge that ends cycle released + 1, so the
      // first cycle after reset is released + 4, and the APB access phase starts a cycle before it
      env.poke();
      env.wait_cycles(1);
      env.poke();
      apb_vif.psel <= 1'b1;
      apb_vif.penable <= 1'b0;
      apb_vif.pwrite <= 1'b0;
      apb_vif.paddr <= 12'h000;
      env.wait_cycles(1);
      apb_vif.penable <= 1'b1;

      // nothing taken in the cycle before
      env.wait_cycles(1);
      if (env.cycle != released + 3) env.error("test", "cycle count lost");
      env.check_reset_outputs();
      check_counts("cycle before the first cycle after reset", 0, 0, 0, 0);
      if (env.cores[0].vif.load_req_valid !== 2'b11 || env.cores[0].vif.store_req_valid !== 1'b1 ||
          env.cores[0].vif.tx_cmd_valid !== 1'b1 || fabric_vif.snp_valid !== 1'b1)
        env.error("test", "not every core and snoop input was offered before the first cycle");

      // the first cycle after reset
      env.wait_cycles(1);
      check_counts("first cycle after reset", 2, 1, 1, 1);
      if (fabric_vif.rsp_in_ready !== 1'b1 || fabric_vif.dat_in_ready !== 1'b1)
        env.error("core 0 reset", $sformatf(
                  "first cycle after reset: response ready %b, data ready %b",
                  fabric_vif.rsp_in_ready,
                  fabric_vif.dat_in_ready
                  ));
      if (apb_vif.pready !== 1'b1 || apb_vif.prdata !== 32'h4557_4801 || apb_vif.pslverr !== 1'b0)
        env.error("core 0 apb", $sformatf(
                  "first cycle after reset: ready %b data %h error %b",
                  apb_vif.pready,
                  apb_vif.prdata,
                  apb_vif.pslverr
                  ));
      apb.idle();
      run_programs(20000);
      env.wait_quiet(20000);
      env.cores[0].loads_accepted = 0;
      env.cores[0].stores_accepted = 0;
      env.home.snoops_accepted = 0;
    end
    finish();
  endtask
endclass

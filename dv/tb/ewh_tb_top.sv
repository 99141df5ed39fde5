module ewh_tb_top;
  import ewh_pkg::*;
  import ewh_tb_pkg::*;
  import ewh_tests_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  ewh_sys_if sys (.clk(clk));
  ewh_core_if core_if[Cores] (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  ewh_fabric_if fabric_if[Cores] (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  ewh_apb_if apb_if[Cores] (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  ewh_tracker_if tracker_if[Cores] ();
  ewh_retire_if retire_if[Cores] ();

  always_ff @(posedge clk) begin
    if (sys.time_load) sys.time_base <= sys.time_value;
    else sys.time_base <= sys.time_base + 1'b1;
  end

  for (genvar c = 0; c < Cores; c++) begin : gen_core
    ewh_l1d
`ifdef EWH_GATE_ONE
    #(
        .Gate(c == 0)
    )
`endif
    dut (
        .clk_i               (clk),
        .rst_ni              (sys.rst_n),
        .core_id_i           (core_id_t'(c)),
        .time_i              (sys.time_base),
        .load_req_valid_i    (core_if[c].load_req_valid),
        .load_req_ready_o    (core_if[c].load_req_ready),
        .load_req_i          (core_if[c].load_req),
        .load_rsp_valid_o    (core_if[c].load_rsp_valid),
        .load_rsp_o          (core_if[c].load_rsp),
        .store_req_valid_i   (core_if[c].store_req_valid),
        .store_req_ready_o   (core_if[c].store_req_ready),
        .store_req_i         (core_if[c].store_req),
        .store_buffer_empty_o(core_if[c].store_buffer_empty),
        .tx_cmd_valid_i      (core_if[c].tx_cmd_valid),
        .tx_cmd_ready_o      (core_if[c].tx_cmd_ready),
        .tx_cmd_i            (core_if[c].tx_cmd),
        .tx_rsp_valid_o      (core_if[c].tx_rsp_valid),
        .tx_rsp_o            (core_if[c].tx_rsp),
        .interrupt_i         (core_if[c].interrupt),
        .err_irq_o           (apb_if[c].err_irq),
        .apb_psel_i          (apb_if[c].psel),
        .apb_penable_i       (apb_if[c].penable),
        .apb_pwrite_i        (apb_if[c].pwrite),
        .apb_paddr_i         (apb_if[c].paddr),
        .apb_pwdata_i        (apb_if[c].pwdata),
        .apb_prdata_o        (apb_if[c].prdata),
        .apb_pready_o        (apb_if[c].pready),
        .apb_pslverr_o       (apb_if[c].pslverr),
        .fab_req_valid_o     (fabric_if[c].req_valid),
        .fab_req_ready_i     (fabric_if[c].req_ready),
        .fab_req_o           (fabric_if[c].req),
        .fab_snp_valid_i     (fabric_if[c].snp_valid),
        .fab_snp_ready_o     (fabric_if[c].snp_ready),
        .fab_snp_i           (fabric_if[c].snp),
        .fab_rsp_out_valid_o (fabric_if[c].rsp_out_valid),
        .fab_rsp_out_ready_i (fabric_if[c].rsp_out_ready),
        .fab_rsp_out_o       (fabric_if[c].rsp_out),
        .fab_rsp_in_valid_i  (fabric_if[c].rsp_in_valid),
        .fab_rsp_in_ready_o  (fabric_if[c].rsp_in_ready),
        .fab_rsp_in_i        (fabric_if[c].rsp_in),
        .fab_dat_out_valid_o (fabric_if[c].dat_out_valid),
        .fab_dat_out_ready_i (fabric_if[c].dat_out_ready),
        .fab_dat_out_o       (fabric_if[c].dat_out),
        .fab_dat_in_valid_i  (fabric_if[c].dat_in_valid),
        .fab_dat_in_ready_o  (fabric_if[c].dat_in_ready),
        .fab_dat_in_i        (fabric_if[c].dat_in)
    );
`ifndef EWH_GATE
    assign tracker_if[c].query = dut.u_age_fair.refuse_query_i;
    assign tracker_if[c].allowed = dut.u_age_fair.refuse_allowed_o;
    assign tracker_if[c].take = dut.u_age_fair.refuse_take_i;
    assign tracker_if[c].snoop_refused_by = dut.u_age_fair.snoop_refused_by_i;
    assign tracker_if[c].freed = dut.u_age_fair.refuse_release_i;
    assign retire_if[c].update = dut.retire_update;
`endif
  end

  // With EWH_GATE every ewh_l1d is the synthesized netlist (make -C syn gate-smoke), which
  // has none of the internal signals that the tracker checks, the cover points and the
  // probes read. With EWH_GATE_ONE as well, only core 0 is the netlist and the other cores
  // run the RTL, but the same checks stay out.
`ifndef EWH_GATE

  bind ewh_l1d ewh_cover #(
      .Cfg(Cfg)
  ) u_cover (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .core_id_i           (core_id_i),
      .mode_i              (mode),
      .tx_state_i          (tx_state),
      .tx_abort_i          (tx_abort),
      .tx_abort_cause_i    (tx_abort_cause),
      .tx_age_i            (tx_age),
      .abort_req_i         (abort_req),
      .snoop_in_valid_i    (snoop_in_valid),
      .snoop_in_ready_i    (snoop_in_ready),
      .snoop_in_i          (snoop_in),
      .snoop_rsp_valid_i   (snoop_rsp_valid),
      .snoop_rsp_ready_i   (snoop_rsp_ready),
      .snoop_rsp_i         (snoop_rsp),
      .refuse_query_i      (refuse_query),
      .refuse_take_i       (refuse_take),
      .load_miss_i         (load_miss),
      .load_miss_ack_i     (load_miss_ack),
      .drain_miss_i        (drain_miss),
      .drain_miss_ack_i    (drain_miss_ack),
      .mshr_fab_req_valid_i(mshr_fab_req_valid),
      .mshr_fab_req_ready_i(mshr_fab_req_ready),
      .mshr_fab_req_i      (mshr_fab_req),
      .fill_dat_valid_i    (fill_dat_valid),
      .fill_dat_ready_i    (fill_dat_ready),
      .fill_dat_i          (fill_dat),
      .cancel_valid_i      (cancel_valid),
      .cancel_txn_i        (cancel_txn),
      .comp_ack_valid_i    (comp_ack_valid),
      .comp_ack_ready_i    (comp_ack_ready),
      .comp_ack_i          (comp_ack),
      .store_req_valid_i   (store_req_valid_i),
      .store_req_i         (store_req_i),
      .store_req_ready_i   (store_req_ready_o),
      .wb_busy_i           (wb_busy),
      .wb_push_valid_i     (wb_push_valid),
      .wb_push_ready_i     (wb_push_ready),
      .agent_lookup_i      (agent_lookup),
      .ctrl_result_i       (ctrl_result),
      .victim_i            (victim),
      .victim_mask_i       (victim_mask),
      .sig_insert_i        (sig_insert),
      .sig_snoop_hit_i     (sig_snoop_hit),
      .sig_drain_hit_i     (sig_drain_hit),
      .wb_snoop_lookup_i   (wb_snoop_lookup),
      .begin_hold_i        ({g_thread[1].u_tx_mgr.begin_hold_i, g_thread[0].u_tx_mgr.begin_hold_i}),
      .interrupt_i         (interrupt_i),
      .ack_i               ({g_thread[1].u_tx_mgr.ack_o, g_thread[0].u_tx_mgr.ack_o}),
      .ack_abandon_i       ({g_thread[1].u_tx_mgr.ack_abandon_o, g_thread[0].u_tx_mgr.ack_abandon_o}),
      .load_result_i       (tag_load_result),
      .ecc_report_i        (ecc_reports),
      .install_i           (scrub_install),
      .tag_scrub_op_i      (scrub_tag),
      .tag_scrub_take_i    (scrub_tag_take),
      .tag_scrub_done_i    (scrub_tag_done),
      .tag_scrub_lost_i    (scrub_tag_lost),
      .tag_scrub_lookup_i  (tag_scrub_lookup),
      .tag_scrub_steal_i   (tag_scrub_steal),
      .tag_scrub_present_i (tag_scrub_present),
      .tag_scrub_update_i  (tag_scrub_update),
      .retire_set_i        (retire_set),
      .retire_way_i        (retire_way),
      .retire_enter_i      (retire_enter),
      .retire_refused_i    (retire_refused),
      .retire_full_i       (retire_full),
      .retire_fatal_i      (retire_fatal),
      .retire_update_i     (retire_update),
      .retire_probe_i      (scrub_probe),
      .retire_push_valid_i (retire_push_valid),
      .retire_abort_i      (retire_abort)
  );

  `include "ewh_probe.svh"
  `include "ewh_backdoor.svh"
`endif

`ifdef EWH_ERR_IRQ
  for (genvar c = 0; c < Cores; c++) begin : gen_err_irq
    always_comb err_irq[c] = gen_core[c].dut.err_irq_o;
  end
`endif

`ifdef EWH_BACKDOOR
`ifndef EWH_GATE
  `include "ewh_backdoor_access.svh"
  `include "ewh_backdoor_way.svh"
`endif
`endif

  initial begin
    string   name;
    ewh_env  env;
    ewh_test test;
    longint  limit;

    // a falling edge of the reset before the first clock edge resets every flop
    sys.rst_n = 1'b1;
    #1 sys.rst_n = 1'b0;
    sys.time_base  = '0;
    sys.time_load  = 1'b0;
    sys.time_value = '0;
    if (!$value$plusargs("test=%s", name)) name = "coherence_random";
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 400000;

    env = new();
    env.sys = sys;
    env.cores[0].vif = core_if[0];
    env.cores[1].vif = core_if[1];
    env.cores[2].vif = core_if[2];
    env.cores[3].vif = core_if[3];
    env.home.vif[0] = fabric_if[0];
    env.home.vif[1] = fabric_if[1];
    env.home.vif[2] = fabric_if[2];
    env.home.vif[3] = fabric_if[3];
    env.apb[0].vif = apb_if[0];
    env.apb[1].vif = apb_if[1];
    env.apb[2].vif = apb_if[2];
    env.apb[3].vif = apb_if[3];
`ifndef EWH_GATE
    env.refusal.tracker[0] = tracker_if[0];
    env.refusal.tracker[1] = tracker_if[1];
    env.refusal.tracker[2] = tracker_if[2];
    env.refusal.tracker[3] = tracker_if[3];
    env.retire[0] = retire_if[0];
    env.retire[1] = retire_if[1];
    env.retire[2] = retire_if[2];
    env.retire[3] = retire_if[3];
`endif
`ifdef EWH_BACKDOOR
`ifndef EWH_GATE
    env.backdoor = make_backdoor();
    way_backdoor = make_way_backdoor();
`endif
`endif
    for (int c = 0; c < Cores; c++) begin
      env.cores[c].idle();
      env.apb[c].idle();
    end
    env.home.idle();

    test = make_test(name, env);
    if (test == null) begin
      $display("TEST FAILED %s (no such test)", name);
      $finish;
    end
    env.test_name = name;
    $display("test %s", name);
    fork
      env.run();
      begin
        while (env.cycle < limit && !env.stopped) @(env.cycle_done);
        if (!env.stopped) env.error("test", $sformatf("cycle limit %0d reached", limit));
        env.report(name);
        $finish;
      end
    join_none
    test.run();
    env.report(name);
    $finish;
  end
endmodule

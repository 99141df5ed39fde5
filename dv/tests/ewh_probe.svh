  // internal ports copied for the hazard tests, which use them to confirm
  // that a case was reached
  for (genvar c = 0; c < Cores; c++) begin : gen_probe
    always_comb begin
      probe_snoop_grant[c] = gen_core[c].dut.u_snoop.ctrl_gnt_i;
      probe_snoop_set[c] = gen_core[c].dut.u_snoop.ctrl_set_o;
      probe_snoop_abort[c][0] = gen_core[c].dut.u_snoop.abort_o[0].valid;
      probe_snoop_abort[c][1] = gen_core[c].dut.u_snoop.abort_o[1].valid;
      probe_commit[c][0] = gen_core[c].dut.g_thread[0].u_tx_mgr.commit_o;
      probe_commit[c][1] = gen_core[c].dut.g_thread[1].u_tx_mgr.commit_o;
      probe_abort[c][0] = gen_core[c].dut.g_thread[0].u_tx_mgr.abort_o;
      probe_abort[c][1] = gen_core[c].dut.g_thread[1].u_tx_mgr.abort_o;
      probe_refuse_take[c] = gen_core[c].dut.u_age_fair.refuse_take_i;
      for (int p = 0; p < TrackerPorts; p++)
        probe_refuse_query[c][p] = gen_core[c].dut.u_age_fair.refuse_query_i[p];
      probe_mshr_valid[c] = gen_core[c].dut.u_fabric.mshr_req_valid_i;
      probe_mshr_ready[c] = gen_core[c].dut.u_fabric.mshr_req_ready_o;
      probe_mshr_req[c] = gen_core[c].dut.u_fabric.mshr_req_i;
      probe_fill_install[c] = gen_core[c].dut.u_mshr.u_fill.install_valid_i &&
          gen_core[c].dut.u_mshr.u_fill.install_ready_o;
      probe_fill_line[c] = gen_core[c].dut.u_mshr.u_fill.install_line_i;
      probe_fill_thread[c] = gen_core[c].dut.u_mshr.u_fill.install_thread_i;
      probe_fill_tx[c] = gen_core[c].dut.u_mshr.u_fill.install_tx_i;
      probe_fill_grant_state[c] = gen_core[c].dut.u_mshr.u_fill.install_grant_i;
      probe_fill_grant[c] = gen_core[c].dut.u_mshr.u_fill.ctrl_gnt_i;
      probe_fill_hit[c] = gen_core[c].dut.u_mshr.u_fill.ctrl_result_i.hit;
      probe_fill_sig_line[c] = gen_core[c].dut.u_mshr.u_fill.sig_query_line_o;
      probe_fill_sig_hit[c] = gen_core[c].dut.u_mshr.u_fill.sig_query_hit_i;
      probe_fill_abort[c][0] = gen_core[c].dut.u_mshr.u_fill.abort_o[0].valid;
      probe_fill_abort[c][1] = gen_core[c].dut.u_mshr.u_fill.abort_o[1].valid;
      probe_tx_interrupt[c][0] = gen_core[c].dut.g_thread[0].u_tx_mgr.interrupt_i;
      probe_tx_interrupt[c][1] = gen_core[c].dut.g_thread[1].u_tx_mgr.interrupt_i;
      for (int s = 0; s < AbortSources; s++) begin
        probe_abort_req[c][0][s] = gen_core[c].dut.g_thread[0].u_tx_mgr.abort_req_i[s];
        probe_abort_req[c][1][s] = gen_core[c].dut.g_thread[1].u_tx_mgr.abort_req_i[s];
      end
      probe_drain_grant[c] = gen_core[c].dut.u_drain.ctrl_gnt_i;
      probe_drain_thread[c] = gen_core[c].dut.u_drain.request_op.thread;
      probe_drain_req[c] = gen_core[c].dut.u_drain.ctrl_req_o;
      probe_drain_set[c] = gen_core[c].dut.u_drain.ctrl_set_o;
      probe_drain_tag[c] = gen_core[c].dut.u_drain.ctrl_tag_o;
      probe_drain_miss[c] = gen_core[c].dut.u_drain.miss_req_o;
      probe_drain_miss_ack[c] = gen_core[c].dut.u_drain.miss_ack_i;
      probe_tag_entry[c] = gen_core[c].dut.scrub_tag;
      probe_tag_take[c] = gen_core[c].dut.scrub_tag_take;
      probe_tag_done[c] = gen_core[c].dut.scrub_tag_done;
      probe_scrub_install[c] = gen_core[c].dut.scrub_install;
      probe_ecc_reports[c] = gen_core[c].dut.ecc_reports;
    end
  end

module ewh_l1d
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type load_req_t = ewh_pkg::load_req_t,
    parameter type load_rsp_t = ewh_pkg::load_rsp_t,
    parameter type store_req_t = ewh_pkg::store_req_t,
    parameter type tx_cmd_t = ewh_pkg::tx_cmd_t,
    parameter type tx_rsp_t = ewh_pkg::tx_rsp_t,
    parameter type fab_req_t = ewh_pkg::fab_req_t,
    parameter type fab_snp_t = ewh_pkg::fab_snp_t,
    parameter type fab_rsp_out_t = ewh_pkg::fab_rsp_out_t,
    parameter type fab_rsp_in_t = ewh_pkg::fab_rsp_in_t,
    parameter type fab_dat_out_t = ewh_pkg::fab_dat_out_t,
    parameter type fab_dat_in_t = ewh_pkg::fab_dat_in_t,
    localparam int unsigned LoadPorts = 2,
    localparam int unsigned NumThreads = Threads
) (
    input logic clk_i,
    input logic rst_ni,

    input core_id_t   core_id_i,
    input timestamp_t time_i,

    input  logic      [LoadPorts-1:0] load_req_valid_i,
    output logic      [LoadPorts-1:0] load_req_ready_o,
    input  load_req_t [LoadPorts-1:0] load_req_i,
    output logic      [LoadPorts-1:0] load_rsp_valid_o,
    output load_rsp_t [LoadPorts-1:0] load_rsp_o,

    input  logic                        store_req_valid_i,
    output logic       [NumThreads-1:0] store_req_ready_o,
    input  store_req_t                  store_req_i,
    output logic       [NumThreads-1:0] store_buffer_empty_o,

    input  logic                     tx_cmd_valid_i,
    output logic    [NumThreads-1:0] tx_cmd_ready_o,
    input  tx_cmd_t                  tx_cmd_i,
    output logic    [NumThreads-1:0] tx_rsp_valid_o,
    output tx_rsp_t [NumThreads-1:0] tx_rsp_o,
    input  logic    [NumThreads-1:0] interrupt_i,
    output logic                     err_irq_o,

    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [11:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pready_o,
    output logic        apb_pslverr_o,

    output logic     fab_req_valid_o,
    input  logic     fab_req_ready_i,
    output fab_req_t fab_req_o,

    input  logic     fab_snp_valid_i,
    output logic     fab_snp_ready_o,
    input  fab_snp_t fab_snp_i,

    output logic         fab_rsp_out_valid_o,
    input  logic         fab_rsp_out_ready_i,
    output fab_rsp_out_t fab_rsp_out_o,

    input  logic        fab_rsp_in_valid_i,
    output logic        fab_rsp_in_ready_o,
    input  fab_rsp_in_t fab_rsp_in_i,

    output logic         fab_dat_out_valid_o,
    input  logic         fab_dat_out_ready_i,
    output fab_dat_out_t fab_dat_out_o,

    input  logic        fab_dat_in_valid_i,
    output logic        fab_dat_in_ready_o,
    input  fab_dat_in_t fab_dat_in_i
);

  // reset
  logic rst_n;

  ewh_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // transaction state
  tx_state_t [NumThreads-1:0] tx_state;
  logic [NumThreads-1:0] tx_begin;
  logic [NumThreads-1:0] tx_commit;
  logic [NumThreads-1:0] tx_committing;
  logic [NumThreads-1:0] load_presented;
  logic [NumThreads-1:0] tx_abort;
  logic [NumThreads-1:0] tx_release;
  abort_cause_e [NumThreads-1:0] tx_abort_cause;
  logic [NumThreads-1:0] tx_abort_winner_tx;
  logic [NumThreads-1:0] tx_ack;
  logic [NumThreads-1:0] tx_ack_abandon;
  logic [NumThreads-1:0] begin_hold;
  logic [NumThreads-1:0] held_cycle;
  logic [NumThreads-1:0] held_begin;
  logic [NumThreads-1:0][RunWidth-1:0] abort_run;
  retry_hint_e [NumThreads-1:0] retry_hint;
  age_t [NumThreads-1:0] tx_age;
  logic thread0_older;
  logic [NumThreads-1:0][AbortCountWidth-1:0] consecutive_aborts;
  abort_req_t [NumThreads-1:0][AbortSources-1:0] abort_req;
  abort_req_t [NumThreads-1:0] snoop_abort;
  abort_req_t [NumThreads-1:0] lsu_abort;
  abort_req_t [NumThreads-1:0] drain_abort;
  abort_req_t [NumThreads-1:0] mshr_abort;
  abort_req_t [NumThreads-1:0] store_abort;
  abort_req_t [NumThreads-1:0] scrub_abort;
  abort_req_t [NumThreads-1:0] data_abort;
  abort_req_t [NumThreads-1:0] retire_abort;
  reserve_t [ReserveSources-1:0][NumThreads-1:0] reserve;
  mode_cfg_t mode;
  logic mode_write;

  // tag array ports
  logic [LoadPorts-1:0] tag_load_lookup;
  set_t [LoadPorts-1:0] tag_load_set;
  tag_t [LoadPorts-1:0] tag_load_tag;
  lookup_result_t [LoadPorts-1:0] tag_load_result;
  logic [LoadPorts-1:0] tag_load_read_set;
  thread_t [LoadPorts-1:0] tag_load_thread;
  logic [LoadPorts-1:0] tag_load_touch;

  logic ctrl_lookup;
  set_t ctrl_set;
  tag_t ctrl_tag;
  lookup_result_t ctrl_result;
  state_update_t ctrl_update;
  thread_t victim_thread;
  logic [Ways-1:0] victim_mask;
  victim_t victim;
  logic [NumThreads-1:0] candidate_write;
  set_t scrub_probe_set;
  way_t scrub_probe_way;
  lookup_result_t scrub_probe;
  logic [LoadPorts-1:0] tag_scrub_steal;
  set_t tag_scrub_set;
  logic tag_scrub_quiet;
  way_t tag_scrub_way;
  tag_t [LoadPorts:0] tag_scrub_tag;
  logic [LoadPorts:0] tag_scrub_lost;
  logic [LoadPorts:0] tag_scrub_present;
  logic [LoadPorts-1:0] tag_scrub_block;
  logic tag_scrub_busy;
  logic [LoadPorts-1:0] retire_block;
  logic [LoadPorts-1:0] retire_steal;
  set_t retire_steal_set;
  logic retire_load_read;
  way_t retire_load_way;

  // Stolen load-port lookups of the tag scrub and of the retire operation. The retire takes
  // none while the tag scrub has an operation, and the tag scrub reads no copy in the retire's
  // C2, so the two never meet.
  logic [LoadPorts-1:0] load_block;
  logic [LoadPorts-1:0] copy_steal;
  set_t copy_steal_set;
  way_t copy_read_way;

  assign load_block = tag_scrub_block | retire_block;
  assign copy_steal = tag_scrub_steal | retire_steal;
  assign copy_steal_set = (retire_steal != '0) ? retire_steal_set : tag_scrub_set;
  assign copy_read_way = retire_load_read ? retire_load_way : tag_scrub_way;

  // retired-way table
  logic [Ways-1:0] retired;
  set_t retire_set;
  way_t retire_way;
  logic retire_room;
  logic retire_known;
  // verilator lint_off UNUSEDSIGNAL
  // the count serves the registers, and a full table refuses by room
  logic retire_full;
  // verilator lint_on UNUSEDSIGNAL
  logic retire_enter;
  tag_t [Ways-1:0] ctrl_tags;
  logic [Ways-1:0] ctrl_tags_lost;
  tag_pin_t tag_pin;
  logic retire_refused;
  logic retire_fatal;
  logic [$clog2(RetiredWays+1)-1:0] retired_count;
  retired_way_t [RetiredWays-1:0] retired_ways;

  // control-port agents drive zero outside their own granted stages
  ctrl_req_t [CtrlAgents-1:0] ctrl_req;
  logic [CtrlAgents-1:0] ctrl_gnt;
  logic [CtrlAgents-1:0] agent_lookup;
  set_t [CtrlAgents-1:0] agent_set;
  tag_t [CtrlAgents-1:0] agent_tag;
  state_update_t [CtrlAgents-1:0] agent_update;
  line_access_t [CtrlAgents-1:0] agent_access;

  // data macros
  logic [Macros-1:0] macro_req;
  logic [Macros-1:0] macro_write;
  macro_row_t [Macros-1:0] macro_row;
  logic [Macros-1:0][ChunkWidth-1:0] macro_wdata;
  logic [Macros-1:0][ChunkWidth-1:0] macro_rdata;
  chunk_meta_t [Macros-1:0] macro_wmeta;
  chunk_meta_t [Macros-1:0] macro_rmeta;

  // error reports, one index per reporter, and injection
  ecc_report_t [EccReporters-1:0] ecc_reports;
  ecc_report_t [LoadPorts-1:0] ecc_report_load;
  ecc_report_t ecc_report_drain;
  logic ecc_report_copy;
  ecc_inject_t data_inject;
  ecc_inject_t tag_inject;
  logic data_inject_done;
  logic tag_inject_done;

  // misses
  miss_req_t [LoadPorts-1:0] load_miss;
  logic [LoadPorts-1:0] load_miss_ack;
  miss_req_t drain_miss;
  logic drain_miss_ack;
  logic [LoadPorts-1:0] fill_rsp_valid;
  load_rsp_t [LoadPorts-1:0] fill_rsp;
  logic [LoadPorts-1:0] fill_rsp_tx;
  logic [LoadPorts-1:0] fill_rsp_ready;
  logic [NumThreads-1:0] own_grant;
  line_addr_t own_grant_line;
  logic [NumThreads-1:0] tx_loads_in_pipe;
  logic [NumThreads-1:0] tx_loads_pending;
  line_addr_t snoop_probe_line;
  mshr_probe_t mshr_probe;

  // store buffers
  paddr_t [LoadPorts-1:0] forward_addr;
  forward_t [NumThreads-1:0][LoadPorts-1:0] forward;
  sb_entry_t [NumThreads-1:0] sb_head;
  logic [NumThreads-1:0] sb_pop;
  sb_entry_t [NumThreads-1:0] sb_lookup;
  logic [NumThreads-1:0][SbEntries-1:0] sb_tx_waiting;
  sb_mark_t [NumThreads-1:0] sb_mark;
  logic [NumThreads-1:0][2:0] sb_hold_valid;
  line_addr_t [2:0] sb_hold_line;
  logic [NumThreads-1:0] sb_empty;
  logic [NumThreads-1:0] sb_tx_owned;
  logic [NumThreads-1:0] sb_committed;
  logic [NumThreads-1:0] sb_store_ready;

  // write-back buffer; the fill path and the retire operation share push port 0
  logic fill_push_valid;
  wb_push_t fill_push;
  logic retire_push_valid;
  wb_push_t retire_push;
  logic retire_wb_hold;
  logic [1:0] wb_push_valid;
  logic [1:0] wb_push_ready;
  logic wb_push_room;
  wb_push_t [1:0] wb_push;
  logic [Cfg.WbEntries-1:0] wb_busy;
  line_addr_t [Cfg.WbEntries-1:0] wb_line;
  logic wb_snoop_lookup;
  logic wb_snoop_cached;
  line_addr_t wb_snoop_line;
  logic wb_snoop_hit;
  logic [LineWidth-1:0] wb_snoop_data;
  logic [WordsPerLine-1:0] wb_snoop_poison;

  // signatures
  line_addr_t sig_snoop_line;
  line_addr_t sig_drain_line;
  logic [NumThreads-1:0] sig_snoop_hit;
  logic [NumThreads-1:0] sig_drain_hit;
  logic [NumThreads-1:0] sig_insert;
  line_addr_t sig_insert_line;
  line_addr_t sig_fill_line;
  logic [NumThreads-1:0] sig_fill_hit;

  // refusal tracker
  refuse_query_t [TrackerPorts-1:0] refuse_query;
  logic [TrackerPorts-1:0] refuse_allowed;
  logic [TrackerPorts-1:0] refuse_take;
  logic [TrackerPorts-1:0] refuse_tx;
  logic [NumThreads-1:0] snoop_refused_by;
  refuse_query_t [TrackerPorts-1:0] refuse_release;

  // fabric engine internal channels
  logic mshr_fab_req_valid;
  logic mshr_fab_req_ready;
  fab_req_t mshr_fab_req;
  logic wb_fab_req_valid;
  logic wb_fab_req_ready;
  fab_req_t wb_fab_req;
  logic device_fab_req_valid;
  logic device_fab_req_ready;
  fab_req_t device_fab_req;
  logic snoop_rsp_valid;
  logic snoop_rsp_ready;
  fab_rsp_out_t snoop_rsp;
  logic comp_ack_valid;
  logic comp_ack_ready;
  fab_rsp_out_t comp_ack;
  logic wb_dat_valid;
  logic wb_dat_ready;
  fab_dat_out_t wb_dat;
  logic snoop_dat_valid;
  logic snoop_dat_ready;
  fab_dat_out_t snoop_dat;
  logic device_dat_valid;
  logic device_dat_ready;
  fab_dat_out_t device_dat;
  logic wb_ack_valid;
  logic [TxnIdWidth-1:0] wb_ack_txn;
  logic device_ack_valid;
  logic [TxnIdWidth-1:0] device_ack_txn;
  logic cancel_valid;
  logic [TxnIdWidth-1:0] cancel_txn;
  logic fill_dat_valid;
  logic fill_dat_ready;
  fab_dat_in_t fill_dat;
  logic snoop_in_valid;
  logic snoop_in_ready;
  fab_snp_t snoop_in;

  // control port merge
  always_comb begin
    ctrl_lookup = 1'b0;
    ctrl_set = '0;
    ctrl_tag = '0;
    ctrl_update = '0;
    for (int agent = 0; agent < CtrlAgents; agent++) begin
      ctrl_lookup = ctrl_lookup | agent_lookup[agent];
      ctrl_set = ctrl_set | agent_set[agent];
      ctrl_tag = ctrl_tag | agent_tag[agent];
      ctrl_update = ctrl_update | agent_update[agent];
    end
  end

  // abort sources per thread
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      abort_req[thread][SourceSnoop] = snoop_abort[thread];
      abort_req[thread][SourceLoad]  = lsu_abort[thread];
      abort_req[thread][SourceDrain] = drain_abort[thread];
      abort_req[thread][SourceMshr]  = mshr_abort[thread];
      abort_req[thread][SourceStore] = store_abort[thread];
      abort_req[thread][SourceScrub] = scrub_abort[thread];
    end
  end

  // loads presented per thread, for the COMMIT condition
  always_comb begin
    load_presented = '0;
    for (int port = 0; port < LoadPorts; port++) begin
      if (load_req_valid_i[port]) begin
        load_presented[load_req_i[port].thread] = 1'b1;
      end
    end
  end

  // load/store pipeline
  ewh_lsu #(
      .Cfg(Cfg),
      .load_req_t(load_req_t),
      .load_rsp_t(load_rsp_t)
  ) u_lsu (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .core_id_i(core_id_i),
      .time_i(time_i),
      .load_req_valid_i(load_req_valid_i),
      .load_req_ready_o(load_req_ready_o),
      .load_block_i(load_block),
      .load_req_i(load_req_i),
      .load_rsp_valid_o(load_rsp_valid_o),
      .load_rsp_o(load_rsp_o),
      .tag_lookup_o(tag_load_lookup),
      .tag_set_o(tag_load_set),
      .tag_tag_o(tag_load_tag),
      .tag_result_i(tag_load_result),
      .tag_read_set_o(tag_load_read_set),
      .tag_thread_o(tag_load_thread),
      .tag_touch_o(tag_load_touch),
      .ctrl_req_i(ctrl_req),
      .ctrl_gnt_o(ctrl_gnt),
      .ctrl_update_i(ctrl_update),
      .ctrl_lookup_i(ctrl_lookup),
      .ctrl_set_i(ctrl_set),
      .ctrl_tag_i(ctrl_tag),
      .agent_access_i(agent_access),
      .macro_req_o(macro_req),
      .macro_write_o(macro_write),
      .macro_row_o(macro_row),
      .macro_wdata_o(macro_wdata),
      .macro_wmeta_o(macro_wmeta),
      .macro_rdata_i(macro_rdata),
      .macro_rmeta_i(macro_rmeta),
      .forward_addr_o(forward_addr),
      .forward_i(forward),
      .miss_req_o(load_miss),
      .miss_ack_i(load_miss_ack),
      .fill_rsp_valid_i(fill_rsp_valid),
      .fill_rsp_i(fill_rsp),
      .fill_rsp_tx_i(fill_rsp_tx),
      .fill_rsp_ready_o(fill_rsp_ready),
      .tx_state_i(tx_state),
      .tx_abort_i(tx_abort),
      .committing_i(tx_committing),
      .tx_age_i(tx_age),
      .thread0_older_i(thread0_older),
      .mode_i(mode),
      .abort_o(lsu_abort),
      .tx_loads_busy_o(tx_loads_in_pipe),
      .reserve_i(reserve),
      .reserve_o(reserve[ReserveLoad1:ReserveLoad0]),
      .refuse_query_o(refuse_query[TrackerLoad1:TrackerLoad0]),
      .refuse_allowed_i(refuse_allowed[TrackerLoad1:TrackerLoad0]),
      .refuse_take_o(refuse_take[TrackerLoad1:TrackerLoad0]),
      .refuse_tx_o(refuse_tx[TrackerLoad1:TrackerLoad0]),
      .refuse_release_o(refuse_release[TrackerLoad1:TrackerLoad0]),
      .ecc_report_o(ecc_report_load)
  );

  // tag and state arrays
  ewh_tag_array #(
      .Cfg(Cfg)
  ) u_tag_array (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .load_lookup_i(tag_load_lookup),
      .load_set_i(tag_load_set),
      .load_tag_i(tag_load_tag),
      .load_result_o(tag_load_result),
      .load_read_set_i(tag_load_read_set),
      .load_thread_i(tag_load_thread),
      .load_touch_i(tag_load_touch),
      .ctrl_lookup_i(ctrl_lookup),
      .ctrl_set_i(ctrl_set),
      .ctrl_tag_i(ctrl_tag),
      .ctrl_result_o(ctrl_result),
      .ctrl_tags_o(ctrl_tags),
      .ctrl_tags_lost_o(ctrl_tags_lost),
      .pin_i(tag_pin),
      .victim_thread_i(victim_thread),
      .victim_mask_i(victim_mask),
      .retired_i(retired),
      .victim_o(victim),
      .candidate_write_o(candidate_write),
      .ctrl_update_i(ctrl_update),
      .probe_set_i(scrub_probe_set),
      .probe_way_i(scrub_probe_way),
      .probe_o(scrub_probe),
      .scrub_steal_i(copy_steal),
      .scrub_set_i(copy_steal_set),
      .scrub_quiet_i(tag_scrub_quiet),
      .scrub_way_i(copy_read_way),
      .scrub_tag_o(tag_scrub_tag),
      .scrub_lost_o(tag_scrub_lost),
      .scrub_present_o(tag_scrub_present),
      .commit_i(tx_commit),
      .abort_i(tx_abort),
      .release_i(tx_release),
      .inject_i(tag_inject),
      .inject_done_o(tag_inject_done),
      .report_o(ecc_reports[ReportTagControl:ReportTag0])
  );

  // data arrays
  ewh_data_array #(
      .Cfg(Cfg)
  ) u_data_array (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .macro_req_i(macro_req),
      .macro_write_i(macro_write),
      .macro_row_i(macro_row),
      .macro_wdata_i(macro_wdata),
      .macro_wmeta_i(macro_wmeta),
      .macro_rdata_o(macro_rdata),
      .macro_rmeta_o(macro_rmeta),
      .inject_i(data_inject),
      .inject_done_o(data_inject_done)
  );

  // load pipe and drain reports
  assign ecc_reports[ReportLoad0] = ecc_report_load[0];
  assign ecc_reports[ReportLoad1] = ecc_report_load[1];
  assign ecc_reports[ReportDrain] = ecc_report_drain;

  // MSHR file and fill path
  ewh_mshr #(
      .Cfg(Cfg),
      .load_rsp_t(load_rsp_t),
      .fab_req_t(fab_req_t),
      .fab_rsp_out_t(fab_rsp_out_t),
      .fab_dat_in_t(fab_dat_in_t)
  ) u_mshr (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .core_id_i(core_id_i),
      .time_i(time_i),
      .load_miss_i(load_miss),
      .load_miss_ack_o(load_miss_ack),
      .drain_miss_i(drain_miss),
      .drain_miss_ack_o(drain_miss_ack),
      .fab_req_valid_o(mshr_fab_req_valid),
      .fab_req_ready_i(mshr_fab_req_ready),
      .fab_req_o(mshr_fab_req),
      .fill_dat_valid_i(fill_dat_valid),
      .fill_dat_ready_o(fill_dat_ready),
      .fill_dat_i(fill_dat),
      .cancel_valid_i(cancel_valid),
      .cancel_txn_i(cancel_txn),
      .comp_ack_valid_o(comp_ack_valid),
      .comp_ack_ready_i(comp_ack_ready),
      .comp_ack_o(comp_ack),
      .ctrl_req_o(ctrl_req[AgentFill]),
      .ctrl_gnt_i(ctrl_gnt[AgentFill]),
      .ctrl_lookup_o(agent_lookup[AgentFill]),
      .ctrl_set_o(agent_set[AgentFill]),
      .ctrl_tag_o(agent_tag[AgentFill]),
      .ctrl_result_i(ctrl_result),
      .victim_thread_o(victim_thread),
      .victim_mask_o(victim_mask),
      .victim_i(victim),
      .candidate_write_i(candidate_write),
      .ctrl_update_o(agent_update[AgentFill]),
      .access_o(agent_access[AgentFill]),
      .macro_rdata_i(macro_rdata),
      .macro_rmeta_i(macro_rmeta),
      .wb_push_valid_o(fill_push_valid),
      .wb_push_ready_i(wb_push_ready[0]),
      .wb_push_o(fill_push),
      .wb_busy_i(wb_busy),
      .wb_line_i(wb_line),
      .fill_rsp_valid_o(fill_rsp_valid),
      .fill_rsp_o(fill_rsp),
      .fill_rsp_tx_o(fill_rsp_tx),
      .fill_rsp_ready_i(fill_rsp_ready),
      .own_grant_o(own_grant),
      .own_grant_line_o(own_grant_line),
      .tx_state_i(tx_state),
      .tx_abort_i(tx_abort),
      .committing_i(tx_committing),
      .tx_age_i(tx_age),
      .thread0_older_i(thread0_older),
      .mode_i(mode),
      .abort_o(mshr_abort),
      .reserve_o(reserve[ReserveFill]),
      .drain_reserve_i(reserve[ReserveDrain]),
      .sig_insert_o(sig_insert),
      .sig_insert_line_o(sig_insert_line),
      .sig_query_line_o(sig_fill_line),
      .sig_query_hit_i(sig_fill_hit),
      .tx_loads_pending_o(tx_loads_pending),
      .probe_line_i(snoop_probe_line),
      .probe_o(mshr_probe),
      .report_o(ecc_reports[ReportFill])
  );

  // write-back buffer
  assign wb_push_valid[0] = fill_push_valid || retire_push_valid;
  assign wb_push[0] = retire_push_valid ? retire_push : fill_push;

  ewh_wb_buffer #(
      .Cfg(Cfg),
      .fab_req_t(fab_req_t),
      .fab_dat_out_t(fab_dat_out_t)
  ) u_wb_buffer (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .core_id_i(core_id_i),
      .push_valid_i(wb_push_valid),
      .push_ready_o(wb_push_ready),
      .push_i(wb_push),
      .push_room_o(wb_push_room),
      .fab_req_valid_o(wb_fab_req_valid),
      .fab_req_ready_i(wb_fab_req_ready),
      .fab_req_o(wb_fab_req),
      .fab_dat_valid_o(wb_dat_valid),
      .fab_dat_ready_i(wb_dat_ready),
      .fab_dat_o(wb_dat),
      .wb_ack_valid_i(wb_ack_valid),
      .wb_ack_txn_i(wb_ack_txn),
      .snoop_lookup_i(wb_snoop_lookup),
      .snoop_cached_i(wb_snoop_cached),
      .snoop_line_i(wb_snoop_line),
      .snoop_hit_o(wb_snoop_hit),
      .snoop_data_o(wb_snoop_data),
      .snoop_poison_o(wb_snoop_poison),
      .busy_o(wb_busy),
      .line_o(wb_line)
  );

  // retry predictors
  // verilator lint_off UNUSEDSIGNAL
  // an ACK without the abandon flag changes nothing in the predictor
  logic unused_ack;
  assign unused_ack = ^tx_ack;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_retry_pred
    logic begin_presented;

    assign begin_presented = tx_cmd_valid_i && (tx_cmd_i.thread == thread_t'(thread)) &&
        (tx_cmd_i.op == TxBegin);

    ewh_retry_pred #(
        .Cfg(Cfg)
    ) u_retry_pred (
        .clk_i(clk_i),
        .rst_ni(rst_n),
        .core_id_i(core_id_i),
        .thread_i(thread_t'(thread)),
        .mode_i(mode),
        .interrupt_i(interrupt_i[thread]),
        .tx_state_i(tx_state[thread]),
        .begin_i(tx_begin[thread]),
        .commit_i(tx_commit[thread]),
        .abort_i(tx_abort[thread]),
        .abort_cause_i(tx_abort_cause[thread]),
        .abort_winner_tx_i(tx_abort_winner_tx[thread]),
        .ack_abandon_i(tx_ack_abandon[thread]),
        .begin_presented_i(begin_presented),
        .begin_hold_o(begin_hold[thread]),
        .run_o(abort_run[thread]),
        .hint_o(retry_hint[thread]),
        .held_cycle_o(held_cycle[thread]),
        .held_begin_o(held_begin[thread])
    );
  end

  // store buffers and transaction managers
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread
    logic store_valid;
    logic cmd_valid;

    assign store_valid = store_req_valid_i && (store_req_i.thread == thread_t'(thread));
    assign cmd_valid = tx_cmd_valid_i && (tx_cmd_i.thread == thread_t'(thread));
    assign store_req_ready_o[thread] = sb_store_ready[thread];
    assign store_buffer_empty_o[thread] = sb_empty[thread];

    ewh_store_buffer #(
        .Cfg(Cfg),
        .store_req_t(store_req_t)
    ) u_store_buffer (
        .clk_i(clk_i),
        .rst_ni(rst_n),
        .store_valid_i(store_valid),
        .store_ready_o(sb_store_ready[thread]),
        .store_i(store_req_i),
        .tx_state_i(tx_state[thread]),
        .tx_commit_i(tx_commit[thread]),
        .tx_abort_i(tx_abort[thread]),
        .head_o(sb_head[thread]),
        .pop_i(sb_pop[thread]),
        .lookup_o(sb_lookup[thread]),
        .mark_i(sb_mark[thread]),
        .hold_valid_i(sb_hold_valid[thread]),
        .hold_line_i(sb_hold_line),
        .own_grant_i(own_grant[thread]),
        .own_grant_line_i(own_grant_line),
        .forward_addr_i(forward_addr),
        .forward_o(forward[thread]),
        .tx_waiting_o(sb_tx_waiting[thread]),
        .empty_o(sb_empty[thread]),
        .tx_owned_o(sb_tx_owned[thread]),
        .committed_o(sb_committed[thread]),
        .abort_o(store_abort[thread])
    );

    ewh_tx_mgr #(
        .Cfg(Cfg),
        .tx_cmd_t(tx_cmd_t),
        .tx_rsp_t(tx_rsp_t)
    ) u_tx_mgr (
        .clk_i(clk_i),
        .rst_ni(rst_n),
        .thread_i(thread_t'(thread)),
        .cmd_valid_i(cmd_valid),
        .cmd_ready_o(tx_cmd_ready_o[thread]),
        .cmd_i(tx_cmd_i),
        .rsp_valid_o(tx_rsp_valid_o[thread]),
        .rsp_o(tx_rsp_o[thread]),
        .interrupt_i(interrupt_i[thread]),
        .abort_req_i(abort_req[thread]),
        .sb_empty_i(sb_empty[thread]),
        .sb_tx_owned_i(sb_tx_owned[thread]),
        .sb_committed_i(sb_committed[thread]),
        .tx_loads_busy_i(tx_loads_pending[thread]),
        .pipe_loads_busy_i(tx_loads_in_pipe[thread]),
        .load_presented_i(load_presented[thread]),
        .mode_write_i(mode_write),
        .consecutive_aborts_i(consecutive_aborts[thread]),
        .begin_hold_i(begin_hold[thread]),
        .abort_run_i(abort_run[thread]),
        .retry_hint_i(retry_hint[thread]),
        .state_o(tx_state[thread]),
        .begin_o(tx_begin[thread]),
        .committing_o(tx_committing[thread]),
        .commit_o(tx_commit[thread]),
        .abort_o(tx_abort[thread]),
        .release_o(tx_release[thread]),
        .abort_cause_o(tx_abort_cause[thread]),
        .abort_winner_tx_o(tx_abort_winner_tx[thread]),
        .ack_o(tx_ack[thread]),
        .ack_abandon_o(tx_ack_abandon[thread])
    );

    ewh_signature #(
        .Cfg(Cfg),
        .Queries(3)
    ) u_signature (
        .clk_i(clk_i),
        .rst_ni(rst_n),
        .insert_i(sig_insert[thread]),
        .insert_line_i(sig_insert_line),
        .clear_i(tx_commit[thread] | tx_abort[thread]),
        .query_line_i({sig_fill_line, sig_drain_line, sig_snoop_line}),
        .query_hit_o({sig_fill_hit[thread], sig_drain_hit[thread], sig_snoop_hit[thread]})
    );
  end

  // store drain and ownership lookups
  ewh_drain #(
      .Cfg(Cfg),
      .fab_req_t(fab_req_t),
      .fab_dat_out_t(fab_dat_out_t)
  ) u_drain (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .core_id_i(core_id_i),
      .time_i(time_i),
      .sb_head_i(sb_head),
      .sb_pop_o(sb_pop),
      .sb_lookup_i(sb_lookup),
      .sb_tx_waiting_i(sb_tx_waiting),
      .sb_mark_o(sb_mark),
      .sb_hold_valid_o(sb_hold_valid),
      .sb_hold_line_o(sb_hold_line),
      .ctrl_req_o(ctrl_req[AgentDrain]),
      .ctrl_gnt_i(ctrl_gnt[AgentDrain]),
      .ctrl_lookup_o(agent_lookup[AgentDrain]),
      .ctrl_set_o(agent_set[AgentDrain]),
      .ctrl_tag_o(agent_tag[AgentDrain]),
      .ctrl_result_i(ctrl_result),
      .ctrl_update_o(agent_update[AgentDrain]),
      .access_o(agent_access[AgentDrain]),
      .macro_rdata_i(macro_rdata),
      .macro_rmeta_i(macro_rmeta),
      .wb_push_valid_o(wb_push_valid[1]),
      .wb_push_ready_i(wb_push_ready[1]),
      .wb_push_room_i(wb_push_room && !retire_wb_hold),
      .wb_push_o(wb_push[1]),
      .miss_req_o(drain_miss),
      .miss_ack_i(drain_miss_ack),
      .sig_query_line_o(sig_drain_line),
      .sig_query_hit_i(sig_drain_hit),
      .tx_state_i(tx_state),
      .tx_abort_i(tx_abort),
      .committing_i(tx_committing),
      .tx_age_i(tx_age),
      .thread0_older_i(thread0_older),
      .mode_i(mode),
      .abort_o(drain_abort),
      .reserve_i(reserve),
      .reserve_o(reserve[ReserveDrain]),
      .refuse_query_o(refuse_query[TrackerDrain]),
      .refuse_allowed_i(refuse_allowed[TrackerDrain]),
      .refuse_take_o(refuse_take[TrackerDrain]),
      .refuse_tx_o(refuse_tx[TrackerDrain]),
      .refuse_release_o(refuse_release[TrackerDrain]),
      .device_req_valid_o(device_fab_req_valid),
      .device_req_ready_i(device_fab_req_ready),
      .device_req_o(device_fab_req),
      .device_dat_valid_o(device_dat_valid),
      .device_dat_ready_i(device_dat_ready),
      .device_dat_o(device_dat),
      .device_ack_valid_i(device_ack_valid),
      .device_ack_txn_i(device_ack_txn),
      .ecc_report_o(ecc_report_drain),
      .ecc_report_copy_o(ecc_report_copy)
  );

  // data scrub: loads, WriteClean copies and snoop data queue the rows they correct
  ecc_report_t [ScrubSources-1:0] scrub_reports;
  scrub_op_t scrub_op;
  logic scrub_op_lost;
  logic [ScrubEntryWidth-1:0] scrub_op_entry;
  logic scrub_op_busy;
  logic scrub_take;
  scrub_done_t scrub_done;
  scrub_op_t data_op;
  scrub_op_t retire_op;
  logic data_take;
  scrub_done_t data_done;
  logic retire_take;
  scrub_done_t retire_done;
  ctrl_req_t data_req;
  ctrl_req_t retire_req;
  state_update_t retire_update;
  line_access_t data_access;
  line_access_t retire_access;
  set_t data_probe_set;
  way_t data_probe_way;
  set_t retire_probe_set;
  way_t retire_probe_way;
  logic retire_lookup;
  set_t retire_lookup_set;
  logic tag_scrub_lookup;
  set_t tag_scrub_lookup_set;
  scrub_op_t scrub_tag;
  logic scrub_tag_take;
  logic scrub_tag_done;
  // a way whose three tag copies are lost, for the retire operation
  scrub_op_t scrub_tag_lost;
  logic retire_busy;
  logic retire_wb_room;

  // only a fill installs, and the tag scrub's write drops no data scrub
  state_update_t scrub_install;

  assign scrub_install = agent_update[AgentFill];

  // the tag and data scrubs share the scrub agent's slot, the tag scrub first
  ctrl_req_t data_scrub_req;
  ctrl_req_t tag_scrub_req;
  logic tag_scrub_first;
  state_update_t data_scrub_update;
  state_update_t tag_scrub_update;

  assign tag_scrub_first = tag_scrub_req.valid;
  assign ctrl_req[AgentScrub] = tag_scrub_first ? tag_scrub_req : data_scrub_req;
  assign agent_update[AgentScrub] = data_scrub_update | tag_scrub_update | retire_update;

  always_comb begin
    scrub_reports[0] = ecc_report_load[0];
    scrub_reports[1] = ecc_report_load[1];
    scrub_reports[2] = ecc_report_copy ? ecc_report_drain : '0;
    scrub_reports[3] = ecc_reports[ReportSnoop];
  end

  ewh_scrub_queue #(
      .Sources(ScrubSources)
  ) u_scrub_queue (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .report_i(scrub_reports),
      .install_i(scrub_install),
      .retire_room_i(retire_wb_room),
      .op_o(scrub_op),
      .op_lost_o(scrub_op_lost),
      .op_entry_o(scrub_op_entry),
      .op_busy_o(scrub_op_busy),
      .take_i(scrub_take),
      .done_i(scrub_done),
      .tag_report_i(ecc_reports[ReportTagControl:ReportTag0]),
      .tag_o(scrub_tag),
      .tag_take_i(scrub_tag_take),
      .tag_done_i(scrub_tag_done),
      .tag_lost_i(scrub_tag_lost.valid)
  );

  // The data scrub and the retire operation share the scrub agent, and each is offered the
  // queue's op only while neither has a pass in flight.
  assign data_op = (scrub_op.kind == ScrubData && !scrub_op_busy && !retire_busy) ? scrub_op : '0;
  assign retire_op = (scrub_op.kind == ScrubRetire && !scrub_op_busy && !tag_scrub_busy) ?
      scrub_op : '0;
  assign scrub_take = data_take || retire_take;
  assign scrub_done = data_done | retire_done;

  ewh_scrub u_scrub (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .op_i(data_op),
      .op_lost_i(scrub_op_lost),
      .op_entry_i(scrub_op_entry),
      .take_o(data_take),
      .done_o(data_done),
      .ctrl_req_o(data_req),
      .ctrl_gnt_i(ctrl_gnt[AgentScrub] && !tag_scrub_first && data_req.valid),
      .probe_set_o(data_probe_set),
      .probe_way_o(data_probe_way),
      .probe_i(scrub_probe),
      .install_i(scrub_install),
      .tx_state_i(tx_state),
      .committing_i(tx_committing),
      .ctrl_update_o(data_scrub_update),
      .access_o(data_access),
      .macro_rdata_i(macro_rdata),
      .macro_rmeta_i(macro_rmeta),
      .abort_o(data_abort)
  );

  // tag scrub
  ewh_tag_scrub u_tag_scrub (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .op_i(scrub_tag),
      .take_o(scrub_tag_take),
      .done_o(scrub_tag_done),
      .busy_o(tag_scrub_busy),
      .lost_o(scrub_tag_lost),
      .ctrl_req_o(tag_scrub_req),
      .ctrl_gnt_i(ctrl_gnt[AgentScrub] && tag_scrub_first),
      .ctrl_lookup_o(tag_scrub_lookup),
      .ctrl_set_o(tag_scrub_lookup_set),
      .ctrl_quiet_o(tag_scrub_quiet),
      .ctrl_update_o(tag_scrub_update),
      .load_block_o(tag_scrub_block),
      .steal_o(tag_scrub_steal),
      .steal_set_o(tag_scrub_set),
      .way_o(tag_scrub_way),
      .tag_i(tag_scrub_tag),
      .lost_i(tag_scrub_lost),
      .present_i(tag_scrub_present),
      .install_i(scrub_install)
  );

  // retire of a way whose error recurs
  ewh_retire #(
      .Cfg(Cfg)
  ) u_retire (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .op_i(retire_op),
      .op_entry_i(scrub_op_entry),
      .take_o(retire_take),
      .done_o(retire_done),
      .lost_i(scrub_tag_lost),
      .others_busy_i(scrub_op_busy),
      .busy_o(retire_busy),
      .room_o(retire_wb_room),
      .fatal_o(retire_fatal),
      .ctrl_req_o(retire_req),
      .ctrl_gnt_i(ctrl_gnt[AgentScrub] && !tag_scrub_first && retire_req.valid),
      .ctrl_lookup_o(retire_lookup),
      .ctrl_set_o(retire_lookup_set),
      .ctrl_tags_i(ctrl_tags),
      .ctrl_tags_lost_i(ctrl_tags_lost),
      .pin_o(tag_pin),
      .load_block_o(retire_block),
      .steal_o(retire_steal),
      .steal_set_o(retire_steal_set),
      .load_read_o(retire_load_read),
      .load_way_o(retire_load_way),
      .load_tags_i(tag_scrub_tag[LoadPorts-1:0]),
      .load_tags_lost_i(tag_scrub_lost[LoadPorts-1:0]),
      .probe_set_o(retire_probe_set),
      .probe_way_o(retire_probe_way),
      .probe_i(scrub_probe),
      .tx_state_i(tx_state),
      .committing_i(tx_committing),
      .table_set_o(retire_set),
      .table_way_o(retire_way),
      .table_room_i(retire_room),
      .table_known_i(retire_known),
      .table_enter_o(retire_enter),
      .refused_o(retire_refused),
      .ctrl_update_o(retire_update),
      .access_o(retire_access),
      .macro_rdata_i(macro_rdata),
      .macro_rmeta_i(macro_rmeta),
      .wb_busy_i(wb_busy),
      .wb_hold_o(retire_wb_hold),
      .wb_push_valid_o(retire_push_valid),
      .wb_push_ready_i(wb_push_ready[0]),
      .wb_push_o(retire_push),
      .abort_o(retire_abort)
  );

  // the two are never in flight together, so their aborts share one source
  assign scrub_abort = data_abort | retire_abort;
  assign data_scrub_req = data_req | retire_req;
  assign agent_access[AgentScrub] = data_access | retire_access;
  assign scrub_probe_set = data_probe_set | retire_probe_set;
  assign scrub_probe_way = data_probe_way | retire_probe_way;

  // retired ways, looked up with the control port for its victim in C2
  ewh_retire_table u_retire_table (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .set_i(retire_set),
      .way_i(retire_way),
      .room_o(retire_room),
      .known_o(retire_known),
      .enter_i(retire_enter),
      .lookup_i(ctrl_lookup),
      .lookup_set_i(ctrl_set),
      .retired_o(retired),
      .full_o(retire_full),
      .count_o(retired_count),
      .entries_o(retired_ways)
  );


  assign agent_lookup[AgentScrub] = tag_scrub_lookup || retire_lookup;
  assign agent_set[AgentScrub] = tag_scrub_lookup_set | retire_lookup_set;
  assign agent_tag[AgentScrub] = '0;

  // snoop unit
  ewh_snoop #(
      .Cfg(Cfg),
      .fab_snp_t(fab_snp_t),
      .fab_rsp_out_t(fab_rsp_out_t),
      .fab_dat_out_t(fab_dat_out_t)
  ) u_snoop (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .core_id_i(core_id_i),
      .snp_valid_i(snoop_in_valid),
      .snp_ready_o(snoop_in_ready),
      .snp_i(snoop_in),
      .rsp_valid_o(snoop_rsp_valid),
      .rsp_ready_i(snoop_rsp_ready),
      .rsp_o(snoop_rsp),
      .dat_valid_o(snoop_dat_valid),
      .dat_ready_i(snoop_dat_ready),
      .dat_o(snoop_dat),
      .ctrl_req_o(ctrl_req[AgentSnoop]),
      .ctrl_gnt_i(ctrl_gnt[AgentSnoop]),
      .ctrl_lookup_o(agent_lookup[AgentSnoop]),
      .ctrl_set_o(agent_set[AgentSnoop]),
      .ctrl_tag_o(agent_tag[AgentSnoop]),
      .ctrl_result_i(ctrl_result),
      .ctrl_update_o(agent_update[AgentSnoop]),
      .access_o(agent_access[AgentSnoop]),
      .macro_rdata_i(macro_rdata),
      .macro_rmeta_i(macro_rmeta),
      .wb_lookup_o(wb_snoop_lookup),
      .wb_cached_o(wb_snoop_cached),
      .wb_line_o(wb_snoop_line),
      .wb_hit_i(wb_snoop_hit),
      .wb_data_i(wb_snoop_data),
      .wb_poison_i(wb_snoop_poison),
      .probe_line_o(snoop_probe_line),
      .probe_i(mshr_probe),
      .sig_query_line_o(sig_snoop_line),
      .sig_query_hit_i(sig_snoop_hit),
      .tx_state_i(tx_state),
      .committing_i(tx_committing),
      .tx_age_i(tx_age),
      .mode_i(mode),
      .abort_o(snoop_abort),
      .refuse_query_o(refuse_query[TrackerSnoop]),
      .refuse_allowed_i(refuse_allowed[TrackerSnoop]),
      .refuse_take_o(refuse_take[TrackerSnoop]),
      .refused_by_o(snoop_refused_by),
      .refuse_release_o(refuse_release[TrackerSnoop]),
      .report_o(ecc_reports[ReportSnoop])
  );

  // snoop requesters are remote, and their entries outlive any abort
  assign refuse_tx[TrackerSnoop] = 1'b0;

  // age and fairness
  ewh_age_fair #(
      .Cfg(Cfg)
  ) u_age_fair (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .core_id_i(core_id_i),
      .time_i(time_i),
      .mode_i(mode),
      .tx_begin_i(tx_begin),
      .tx_commit_i(tx_commit),
      .tx_abort_i(tx_abort),
      .tx_abort_cause_i(tx_abort_cause),
      .tx_ack_abandon_i(tx_ack_abandon),
      .tx_age_o(tx_age),
      .thread0_older_o(thread0_older),
      .consecutive_aborts_o(consecutive_aborts),
      .refuse_query_i(refuse_query),
      .refuse_allowed_o(refuse_allowed),
      .refuse_take_i(refuse_take),
      .refuse_tx_i(refuse_tx),
      .snoop_refused_by_i(snoop_refused_by),
      .refuse_release_i(refuse_release)
  );

  // fabric protocol engine
  ewh_fabric #(
      .Cfg(Cfg),
      .fab_req_t(fab_req_t),
      .fab_snp_t(fab_snp_t),
      .fab_rsp_out_t(fab_rsp_out_t),
      .fab_rsp_in_t(fab_rsp_in_t),
      .fab_dat_out_t(fab_dat_out_t),
      .fab_dat_in_t(fab_dat_in_t)
  ) u_fabric (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .mshr_req_valid_i(mshr_fab_req_valid),
      .mshr_req_ready_o(mshr_fab_req_ready),
      .mshr_req_i(mshr_fab_req),
      .wb_req_valid_i(wb_fab_req_valid),
      .wb_req_ready_o(wb_fab_req_ready),
      .wb_req_i(wb_fab_req),
      .device_req_valid_i(device_fab_req_valid),
      .device_req_ready_o(device_fab_req_ready),
      .device_req_i(device_fab_req),
      .snoop_rsp_valid_i(snoop_rsp_valid),
      .snoop_rsp_ready_o(snoop_rsp_ready),
      .snoop_rsp_i(snoop_rsp),
      .comp_ack_valid_i(comp_ack_valid),
      .comp_ack_ready_o(comp_ack_ready),
      .comp_ack_i(comp_ack),
      .wb_dat_valid_i(wb_dat_valid),
      .wb_dat_ready_o(wb_dat_ready),
      .wb_dat_i(wb_dat),
      .snoop_dat_valid_i(snoop_dat_valid),
      .snoop_dat_ready_o(snoop_dat_ready),
      .snoop_dat_i(snoop_dat),
      .device_dat_valid_i(device_dat_valid),
      .device_dat_ready_o(device_dat_ready),
      .device_dat_i(device_dat),
      .wb_ack_valid_o(wb_ack_valid),
      .wb_ack_txn_o(wb_ack_txn),
      .device_ack_valid_o(device_ack_valid),
      .device_ack_txn_o(device_ack_txn),
      .cancel_valid_o(cancel_valid),
      .cancel_txn_o(cancel_txn),
      .fill_dat_valid_o(fill_dat_valid),
      .fill_dat_ready_i(fill_dat_ready),
      .fill_dat_o(fill_dat),
      .snoop_valid_o(snoop_in_valid),
      .snoop_ready_i(snoop_in_ready),
      .snoop_o(snoop_in),
      .fab_req_valid_o(fab_req_valid_o),
      .fab_req_ready_i(fab_req_ready_i),
      .fab_req_o(fab_req_o),
      .fab_snp_valid_i(fab_snp_valid_i),
      .fab_snp_ready_o(fab_snp_ready_o),
      .fab_snp_i(fab_snp_i),
      .fab_rsp_out_valid_o(fab_rsp_out_valid_o),
      .fab_rsp_out_ready_i(fab_rsp_out_ready_i),
      .fab_rsp_out_o(fab_rsp_out_o),
      .fab_rsp_in_valid_i(fab_rsp_in_valid_i),
      .fab_rsp_in_ready_o(fab_rsp_in_ready_o),
      .fab_rsp_in_i(fab_rsp_in_i),
      .fab_dat_out_valid_o(fab_dat_out_valid_o),
      .fab_dat_out_ready_i(fab_dat_out_ready_i),
      .fab_dat_out_o(fab_dat_out_o),
      .fab_dat_in_valid_i(fab_dat_in_valid_i),
      .fab_dat_in_ready_o(fab_dat_in_ready_o),
      .fab_dat_in_i(fab_dat_in_i)
  );

  // registers and counters
  ewh_apb_regs #(
      .Cfg(Cfg)
  ) u_apb_regs (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .psel_i(apb_psel_i),
      .penable_i(apb_penable_i),
      .pwrite_i(apb_pwrite_i),
      .paddr_i(apb_paddr_i),
      .pwdata_i(apb_pwdata_i),
      .prdata_o(apb_prdata_o),
      .pready_o(apb_pready_o),
      .pslverr_o(apb_pslverr_o),
      .tx_state_i(tx_state),
      .tx_commit_i(tx_commit),
      .tx_abort_i(tx_abort),
      .tx_abort_cause_i(tx_abort_cause),
      .consecutive_aborts_i(consecutive_aborts),
      .retry_run_i(abort_run),
      .held_cycle_i(held_cycle),
      .held_begin_i(held_begin),
      .ecc_report_i(ecc_reports),
      .data_inject_done_i(data_inject_done),
      .tag_inject_done_i(tag_inject_done),
      .fatal_i(retire_fatal),
      .retire_full_i(retire_refused),
      .retired_count_i(retired_count),
      .retired_way_i(retired_ways),
      .mode_o(mode),
      .mode_write_o(mode_write),
      .data_inject_o(data_inject),
      .tag_inject_o(tag_inject),
      .err_irq_o(err_irq_o)
  );

`ifndef SYNTHESIS
  // control-port agents are granted one at a time
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(agent_lookup));
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(
      {agent_update[2].valid, agent_update[1].valid, agent_update[0].valid}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(ctrl_gnt));

  // the tag scrub and the retire operation never take the load ports' copies together
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   retire_steal != '0 |-> tag_scrub_steal == '0 && !tag_scrub_busy);
`endif

endmodule

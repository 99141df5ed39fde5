module ewh_mshr
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type load_rsp_t = ewh_pkg::load_rsp_t,
    parameter type fab_req_t = ewh_pkg::fab_req_t,
    parameter type fab_rsp_out_t = ewh_pkg::fab_rsp_out_t,
    parameter type fab_dat_in_t = ewh_pkg::fab_dat_in_t,
    localparam int unsigned LoadPorts = 2,
    localparam int unsigned NumThreads = Threads
) (
    input logic clk_i,
    input logic rst_ni,

    input core_id_t   core_id_i,
    input timestamp_t time_i,

    input  miss_req_t [LoadPorts-1:0] load_miss_i,
    output logic      [LoadPorts-1:0] load_miss_ack_o,
    input  miss_req_t                 drain_miss_i,
    output logic                      drain_miss_ack_o,

    output logic     fab_req_valid_o,
    input  logic     fab_req_ready_i,
    output fab_req_t fab_req_o,

    input  logic        fill_dat_valid_i,
    output logic        fill_dat_ready_o,
    input  fab_dat_in_t fill_dat_i,

    input logic                  cancel_valid_i,
    input logic [TxnIdWidth-1:0] cancel_txn_i,

    output logic         comp_ack_valid_o,
    input  logic         comp_ack_ready_i,
    output fab_rsp_out_t comp_ack_o,

    output ctrl_req_t                                   ctrl_req_o,
    input  logic                                        ctrl_gnt_i,
    output logic                                        ctrl_lookup_o,
    output set_t                                        ctrl_set_o,
    output tag_t                                        ctrl_tag_o,
    input  lookup_result_t                              ctrl_result_i,
    output thread_t                                     victim_thread_o,
    output logic           [  Ways-1:0]                 victim_mask_o,
    input  victim_t                                     victim_i,
    output state_update_t                               ctrl_update_o,
    output line_access_t                                access_o,
    input  logic           [Macros-1:0][ChunkWidth-1:0] macro_rdata_i,
    input  chunk_meta_t    [Macros-1:0]                 macro_rmeta_i,

    output logic                           wb_push_valid_o,
    input  logic                           wb_push_ready_i,
    output wb_push_t                       wb_push_o,
    input  logic       [Cfg.WbEntries-1:0] wb_busy_i,
    input  line_addr_t [Cfg.WbEntries-1:0] wb_line_i,

    output logic      [LoadPorts-1:0] fill_rsp_valid_o,
    output load_rsp_t [LoadPorts-1:0] fill_rsp_o,
    output logic      [LoadPorts-1:0] fill_rsp_tx_o,
    input  logic      [LoadPorts-1:0] fill_rsp_ready_i,

    output logic       [NumThreads-1:0] own_grant_o,
    output line_addr_t                  own_grant_line_o,

    input tx_state_t [NumThreads-1:0] tx_state_i,
    input logic      [NumThreads-1:0] tx_abort_i,
    input logic      [NumThreads-1:0] committing_i,
    input age_t      [NumThreads-1:0] tx_age_i,
    input logic                       thread0_older_i,
    input mode_cfg_t                  mode_i,

    output abort_req_t [NumThreads-1:0] abort_o,
    output reserve_t   [NumThreads-1:0] reserve_o,
    input  reserve_t   [NumThreads-1:0] drain_reserve_i,
    output logic       [NumThreads-1:0] sig_insert_o,
    output line_addr_t                  sig_insert_line_o,
    output line_addr_t                  sig_query_line_o,
    input  logic       [NumThreads-1:0] sig_query_hit_i,
    input  logic       [NumThreads-1:0] candidate_write_i,
    output logic       [NumThreads-1:0] tx_loads_pending_o,

    input  line_addr_t  probe_line_i,
    output mshr_probe_t probe_o,

    output ecc_report_t report_o
);

  localparam int unsigned Requests = LoadPorts + 1;
  localparam int unsigned Entries = Cfg.MshrEntries;
  localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned Targets = Cfg.MshrTargets;
  localparam int unsigned Slots = Cfg.FillBuffers;
  localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1;

  // entry views
  logic [Entries-1:0] entry_valid;
  logic [Entries-1:0] entry_open;
  logic [Entries-1:0] entry_full;
  logic [Entries-1:0] entry_unique;
  logic [Entries-1:0] entry_device;
  logic [Entries-1:0] entry_request;
  logic [Entries-1:0] entry_wait;
  logic [Entries-1:0] entry_filled;
  logic [Entries-1:0] entry_has_slot;
  logic [Entries-1:0] entry_ack_pending;
  logic [Entries-1:0] entry_tx;
  logic [Entries-1:0] entry_dead;
  logic [Entries-1:0] entry_current;
  logic [Entries-1:0] entry_live;
  logic [Entries-1:0] entry_load;
  line_addr_t [Entries-1:0] entry_line;
  thread_t [Entries-1:0] entry_thread;
  epoch_t [Entries-1:0] entry_epoch;
  timestamp_t [Entries-1:0] entry_timestamp;
  logic [Entries-1:0][SlotWidth-1:0] entry_slot;
  logic [Entries-1:0][NumThreads-1:0] entry_own;
  logic [Entries-1:0][OffsetWidth-1:0] device_offset;
  access_size_e [Entries-1:0] device_size;
  logic [Entries-1:0][Targets-1:0] target_valid;
  thread_t [Entries-1:0][Targets-1:0] target_thread;
  load_id_t [Entries-1:0][Targets-1:0] target_id;
  logic [Entries-1:0][Targets-1:0][OffsetWidth-1:0] target_offset;
  access_size_e [Entries-1:0][Targets-1:0] target_size;

  // miss requests
  miss_req_t [Requests-1:0] request;
  logic [Requests-1:0] request_merge;
  logic [Requests-1:0] request_alloc;
  logic [Requests-1:0][EntryWidth-1:0] merge_index;
  logic [Requests-1:0][EntryWidth-1:0] alloc_index;

  always_comb begin
    for (int port = 0; port < LoadPorts; port++) begin
      request[port] = load_miss_i[port];
    end
    request[LoadPorts] = drain_miss_i;
  end

  ewh_mshr_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(request),
      .entry_valid_i(entry_valid),
      .entry_open_i(entry_open),
      .entry_full_i(entry_full),
      .entry_unique_i(entry_unique),
      .entry_tx_i(entry_tx),
      .entry_dead_i(entry_dead),
      .entry_line_i(entry_line),
      .entry_thread_i(entry_thread),
      .entry_epoch_i(entry_epoch),
      .tx_state_i(tx_state_i),
      .merge_o(request_merge),
      .merge_index_o(merge_index),
      .alloc_o(request_alloc),
      .alloc_index_o(alloc_index)
  );

  always_comb begin
    for (int port = 0; port < LoadPorts; port++) begin
      load_miss_ack_o[port] = request_merge[port] || request_alloc[port];
    end
    drain_miss_ack_o = request_merge[LoadPorts] || request_alloc[LoadPorts];
  end

  // request channel
  logic send_done;
  logic [EntryWidth-1:0] out_entry;

  ewh_mshr_request #(
      .Cfg(Cfg),
      .fab_req_t(fab_req_t)
  ) u_request (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .core_id_i(core_id_i),
      .entry_request_i(entry_request),
      .entry_unique_i(entry_unique),
      .entry_device_i(entry_device),
      .entry_tx_i(entry_tx),
      .entry_line_i(entry_line),
      .entry_thread_i(entry_thread),
      .entry_timestamp_i(entry_timestamp),
      .device_offset_i(device_offset),
      .device_size_i(device_size),
      .wb_busy_i(wb_busy_i),
      .wb_line_i(wb_line_i),
      .wb_push_valid_i(wb_push_valid_o),
      .wb_push_line_i(wb_push_o.line),
      .fab_req_valid_o(fab_req_valid_o),
      .fab_req_ready_i(fab_req_ready_i),
      .fab_req_o(fab_req_o),
      .sent_o(send_done),
      .sent_entry_o(out_entry)
  );

  // fill beats and install of complete fills
  logic beat_accept;
  logic [EntryWidth-1:0] beat_entry;
  logic [SlotWidth-1:0] beat_slot;
  logic beat_complete;
  logic [Slots-1:0] slot_valid;
  logic [Slots-1:0][EntryWidth-1:0] slot_entry;
  logic [Slots-1:0][LineWidth-1:0] slot_data;
  logic [Slots-1:0][WordsPerLine-1:0] slot_poison;
  logic [Slots-1:0] slot_release;
  logic install_valid;
  logic install_ready;
  logic install_take;
  logic [SlotWidth-1:0] install_slot;
  logic [EntryWidth-1:0] install_entry;
  mesi_e install_grant;
  logic done_valid;
  logic [EntryWidth-1:0] done_entry;
  logic done_retry;
  abort_req_t [NumThreads-1:0] fill_abort;

  ewh_mshr_fill_buffer #(
      .Cfg(Cfg),
      .fab_dat_in_t(fab_dat_in_t)
  ) u_fill_buffer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .fill_dat_valid_i(fill_dat_valid_i),
      .fill_dat_ready_o(fill_dat_ready_o),
      .fill_dat_i(fill_dat_i),
      .entry_has_slot_i(entry_has_slot),
      .entry_slot_i(entry_slot),
      .entry_device_i(entry_device),
      .entry_filled_i(entry_filled),
      .beat_accept_o(beat_accept),
      .beat_entry_o(beat_entry),
      .beat_slot_o(beat_slot),
      .beat_complete_o(beat_complete),
      .slot_valid_o(slot_valid),
      .slot_entry_o(slot_entry),
      .slot_data_o(slot_data),
      .slot_poison_o(slot_poison),
      .slot_release_i(slot_release),
      .install_valid_o(install_valid),
      .install_ready_i(install_ready),
      .install_take_o(install_take),
      .install_slot_o(install_slot),
      .install_entry_o(install_entry),
      .install_grant_o(install_grant)
  );

  ewh_fill #(
      .Cfg(Cfg)
  ) u_fill (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .install_valid_i(install_valid),
      .install_ready_o(install_ready),
      .install_entry_i(install_entry),
      .install_slot_i(install_slot),
      .install_line_i(entry_line[install_entry]),
      .install_thread_i(entry_thread[install_entry]),
      .install_tx_i(entry_tx[install_entry]),
      .install_grant_i(install_grant),
      .entry_live_i(entry_live),
      .entry_load_i(entry_load),
      .entry_own_i(entry_own),
      .slot_data_i(slot_data),
      .slot_poison_i(slot_poison),
      .done_valid_o(done_valid),
      .done_entry_o(done_entry),
      .done_retry_o(done_retry),
      .ctrl_req_o(ctrl_req_o),
      .ctrl_gnt_i(ctrl_gnt_i),
      .ctrl_lookup_o(ctrl_lookup_o),
      .ctrl_set_o(ctrl_set_o),
      .ctrl_tag_o(ctrl_tag_o),
      .ctrl_result_i(ctrl_result_i),
      .victim_thread_o(victim_thread_o),
      .victim_mask_o(victim_mask_o),
      .victim_i(victim_i),
      .candidate_write_i(candidate_write_i),
      .ctrl_update_o(ctrl_update_o),
      .access_o(access_o),
      .macro_rdata_i(macro_rdata_i),
      .macro_rmeta_i(macro_rmeta_i),
      .wb_push_valid_o(wb_push_valid_o),
      .wb_push_ready_i(wb_push_ready_i),
      .wb_push_o(wb_push_o),
      .wb_busy_i(wb_busy_i),
      .own_grant_o(own_grant_o),
      .own_grant_line_o(own_grant_line_o),
      .tx_state_i(tx_state_i),
      .committing_i(committing_i),
      .tx_age_i(tx_age_i),
      .thread0_older_i(thread0_older_i),
      .mode_i(mode_i),
      .abort_o(fill_abort),
      .reserve_o(reserve_o),
      .drain_reserve_i(drain_reserve_i),
      .sig_insert_o(sig_insert_o),
      .sig_insert_line_o(sig_insert_line_o),
      .sig_query_line_o(sig_query_line_o),
      .sig_query_hit_i(sig_query_hit_i),
      .report_o(report_o)
  );

  // target responses
  logic [Slots-1:0] respond_request;
  logic [EntryWidth-1:0] respond_entry;
  logic [Targets-1:0] respond_clear;
  logic [NumThreads-1:0] respond_pending;
  abort_req_t [NumThreads-1:0] respond_abort;

  ewh_mshr_respond #(
      .Cfg(Cfg),
      .load_rsp_t(load_rsp_t)
  ) u_respond (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slot_request_i(respond_request),
      .slot_entry_i(slot_entry),
      .slot_data_i(slot_data),
      .slot_poison_i(slot_poison),
      .entry_tx_i(entry_tx),
      .entry_current_i(entry_current),
      .entry_epoch_i(entry_epoch),
      .entry_line_i(entry_line),
      .target_valid_i(target_valid),
      .target_thread_i(target_thread),
      .target_id_i(target_id),
      .target_offset_i(target_offset),
      .target_size_i(target_size),
      .clear_entry_o(respond_entry),
      .clear_targets_o(respond_clear),
      .tx_state_i(tx_state_i),
      .fill_rsp_valid_o(fill_rsp_valid_o),
      .fill_rsp_o(fill_rsp_o),
      .fill_rsp_tx_o(fill_rsp_tx_o),
      .fill_rsp_ready_i(fill_rsp_ready_i),
      .tx_pending_o(respond_pending),
      .abort_o(respond_abort)
  );

  // CompAck
  logic ack_done;
  logic [EntryWidth-1:0] ack_entry;

  ewh_mshr_comp_ack #(
      .Cfg(Cfg),
      .fab_rsp_out_t(fab_rsp_out_t)
  ) u_comp_ack (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .core_id_i(core_id_i),
      .entry_ack_pending_i(entry_ack_pending),
      .comp_ack_valid_o(comp_ack_valid_o),
      .comp_ack_ready_i(comp_ack_ready_i),
      .comp_ack_o(comp_ack_o),
      .done_o(ack_done),
      .done_entry_o(ack_entry)
  );

  // Cancel
  // The abort carries the epoch the entry was allocated in and leaves from a flop, so a Cancel
  // of an entry whose transaction ended raises nothing against the next one.
  logic [EntryWidth-1:0] cancel_entry;
  abort_req_t [NumThreads-1:0] cancel_abort_q;

  assign cancel_entry = cancel_txn_i[EntryWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_abort_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        cancel_abort_q[thread] <= '0;
        if (cancel_valid_i && entry_current[cancel_entry] &&
            entry_thread[cancel_entry] == thread_t'(thread)) begin
          cancel_abort_q[thread].valid <= 1'b1;
          cancel_abort_q[thread].cause <= CauseConflict;
          cancel_abort_q[thread].line <= entry_line[cancel_entry];
          cancel_abort_q[thread].epoch <= entry_epoch[cancel_entry];
          cancel_abort_q[thread].winner_tx <= 1'b1;
        end
      end
    end
  end

  // an error abort ranks first among the causes of one cycle
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (respond_abort[thread].valid) begin
        abort_o[thread] = respond_abort[thread];
      end else if (fill_abort[thread].valid && fill_abort[thread].cause == CauseError) begin
        abort_o[thread] = fill_abort[thread];
      end else if (cancel_abort_q[thread].valid) begin
        abort_o[thread] = cancel_abort_q[thread];
      end else begin
        abort_o[thread] = fill_abort[thread];
      end
    end
  end

  // entry and target table
  ewh_mshr_entries #(
      .Cfg(Cfg)
  ) u_entries (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .time_i(time_i),
      .request_i(request),
      .merge_i(request_merge),
      .merge_index_i(merge_index),
      .alloc_i(request_alloc),
      .alloc_index_i(alloc_index),
      .sent_i(send_done),
      .sent_entry_i(out_entry),
      .beat_accept_i(beat_accept),
      .beat_entry_i(beat_entry),
      .beat_slot_i(beat_slot),
      .beat_complete_i(beat_complete),
      .install_take_i(install_take),
      .install_entry_i(install_entry),
      .done_valid_i(done_valid),
      .done_entry_i(done_entry),
      .done_retry_i(done_retry),
      .slot_valid_i(slot_valid),
      .slot_entry_i(slot_entry),
      .slot_release_o(slot_release),
      .respond_request_o(respond_request),
      .respond_entry_i(respond_entry),
      .respond_clear_i(respond_clear),
      .respond_pending_i(respond_pending),
      .ack_done_i(ack_done),
      .ack_entry_i(ack_entry),
      .cancel_valid_i(cancel_valid_i),
      .cancel_entry_i(cancel_entry),
      .tx_state_i(tx_state_i),
      .tx_abort_i(tx_abort_i),
      .tx_age_i(tx_age_i),
      .entry_valid_o(entry_valid),
      .entry_open_o(entry_open),
      .entry_full_o(entry_full),
      .entry_unique_o(entry_unique),
      .entry_device_o(entry_device),
      .entry_request_o(entry_request),
      .entry_wait_o(entry_wait),
      .entry_filled_o(entry_filled),
      .entry_has_slot_o(entry_has_slot),
      .entry_ack_pending_o(entry_ack_pending),
      .entry_tx_o(entry_tx),
      .entry_dead_o(entry_dead),
      .entry_current_o(entry_current),
      .entry_live_o(entry_live),
      .entry_load_o(entry_load),
      .entry_line_o(entry_line),
      .entry_thread_o(entry_thread),
      .entry_epoch_o(entry_epoch),
      .entry_timestamp_o(entry_timestamp),
      .entry_slot_o(entry_slot),
      .entry_own_o(entry_own),
      .device_offset_o(device_offset),
      .device_size_o(device_size),
      .target_valid_o(target_valid),
      .target_thread_o(target_thread),
      .target_id_o(target_id),
      .target_offset_o(target_offset),
      .target_size_o(target_size),
      .tx_loads_pending_o(tx_loads_pending_o),
      .probe_line_i(probe_line_i),
      .probe_o(probe_o)
  );

`ifndef SYNTHESIS
  // fill beats belong to a sent entry without a complete line
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_dat_valid_i |-> (int'(fill_dat_i.txn) >= int'(TxnMshrBase)) &&
      (int'(fill_dat_i.txn) < int'(TxnMshrBase) + int'(Entries)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_dat_valid_i |-> entry_wait[beat_entry]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_dat_valid_i && !entry_device[beat_entry] |->
      (fill_dat_i.grant == MesiS) || (fill_dat_i.grant == MesiE));

  // a Cancel ends a sent request that has no data
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cancel_valid_i |-> (int'(cancel_txn_i) < int'(TxnMshrBase) + int'(Entries)) &&
      entry_wait[cancel_entry] && !entry_has_slot[cancel_entry]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(cancel_valid_i && fill_dat_valid_i && (beat_entry == cancel_entry)));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_request[out_entry] || !fab_req_valid_o);
`endif

endmodule

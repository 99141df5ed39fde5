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

    output logic                           wb_push_valid_o,
    input  logic                           wb_push_ready_i,
    output wb_push_t                       wb_push_o,
    input  logic       [Cfg.WbEntries-1:0] wb_busy_i,
    input  line_addr_t [Cfg.WbEntries-1:0] wb_line_i,

    output logic      [LoadPorts-1:0] fill_rsp_valid_o,
    output load_rsp_t [LoadPorts-1:0] fill_rsp_o,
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
    output mshr_probe_t probe_o
);

  localparam int unsigned Requests = LoadPorts + 1;
  localparam int unsigned Entries = Cfg.MshrEntries;
  localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned Targets = Cfg.MshrTargets;
  localparam int unsigned TargetWidth = (Targets > 1) ? $clog2(Targets) : 1;
  localparam int unsigned Slots = Cfg.FillBuffers;
  localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned WbEntries = Cfg.WbEntries;

  typedef enum logic [2:0] {
    PhaseIdle    = 3'd0,
    PhaseRequest = 3'd1,
    PhaseWait    = 3'd2,
    PhaseFilled  = 3'd3,
    PhaseInstall = 3'd4,
    PhaseRespond = 3'd5
  } phase_e;

  typedef enum logic [1:0] {
    EntryShared = 2'd0,
    EntryUnique = 2'd1,
    EntryDevice = 2'd2
  } entry_op_e;

  typedef struct packed {
    phase_e               phase;
    entry_op_e            op;
    line_addr_t           line;
    thread_t              thread;
    logic                 tx;
    logic                 dead;
    epoch_t               epoch;
    timestamp_t           timestamp;
    logic                 has_slot;
    logic [SlotWidth-1:0] slot;
    logic                 ack_pending;
  } entry_t;

  typedef struct packed {
    logic                   valid;
    logic                   own;
    thread_t                thread;
    load_id_t               id;
    logic [OffsetWidth-1:0] offset;
    access_size_e           size;
  } target_t;

  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [Targets-1:0] target_mask_t;
  typedef target_t [Targets-1:0] target_list_t;

  entry_t [Entries-1:0] entries_q;
  entry_t [Entries-1:0] entries_d;
  target_list_t [Entries-1:0] targets_q;
  target_list_t [Entries-1:0] targets_d;

  // entry views
  // Everything but the fill path uses entry_current, which leaves out the abort of this
  // cycle. The abort is formed from some of these outputs, and it is too late for the
  // entry and target flops. The epoch steps in the cycle after an abort, which ends
  // entry_current from then on.
  entry_mask_t entry_valid;
  entry_mask_t entry_open;
  entry_mask_t entry_full;
  entry_mask_t entry_unique;
  entry_mask_t entry_tx;
  entry_mask_t entry_dead;
  entry_mask_t entry_current;
  entry_mask_t entry_live;
  entry_mask_t entry_load;
  entry_mask_t entry_busy_targets;
  line_addr_t [Entries-1:0] entry_line;
  thread_t [Entries-1:0] entry_thread;
  epoch_t [Entries-1:0] entry_epoch;
  logic [Entries-1:0][NumThreads-1:0] entry_own;
  logic [Entries-1:0][TargetWidth-1:0] entry_free_target;
  logic [Entries-1:0][Targets-1:0] target_valid;
  thread_t [Entries-1:0][Targets-1:0] target_thread;
  load_id_t [Entries-1:0][Targets-1:0] target_id;
  logic [Entries-1:0][Targets-1:0][OffsetWidth-1:0] target_offset;
  access_size_e [Entries-1:0][Targets-1:0] target_size;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      target_mask_t load_targets;
      thread_t thread;

      thread = entries_q[entry].thread;
      for (int target = 0; target < Targets; target++) begin
        target_valid[entry][target] = targets_q[entry][target].valid;
        target_thread[entry][target] = targets_q[entry][target].thread;
        target_id[entry][target] = targets_q[entry][target].id;
        target_offset[entry][target] = targets_q[entry][target].offset;
        target_size[entry][target] = targets_q[entry][target].size;
        load_targets[target] = targets_q[entry][target].valid && !targets_q[entry][target].own;
      end

      entry_valid[entry] = entries_q[entry].phase != PhaseIdle;
      entry_open[entry] = (entries_q[entry].op != EntryDevice) &&
          ((entries_q[entry].phase == PhaseRequest) || (entries_q[entry].phase == PhaseWait) ||
           (entries_q[entry].phase == PhaseFilled));
      entry_unique[entry] = entries_q[entry].op == EntryUnique;
      entry_tx[entry] = entries_q[entry].tx;
      entry_dead[entry] = entries_q[entry].dead;
      entry_line[entry] = entries_q[entry].line;
      entry_thread[entry] = thread;
      entry_epoch[entry] = entries_q[entry].epoch;
      entry_full[entry] = &target_valid[entry];
      entry_busy_targets[entry] = |target_valid[entry];
      entry_load[entry] = |load_targets;
      entry_current[entry] = entry_valid[entry] && entries_q[entry].tx && !entries_q[entry].dead &&
          (entries_q[entry].epoch == tx_state_i[thread].epoch);

      entry_own[entry] = '0;
      for (int target = 0; target < Targets; target++) begin
        if (targets_q[entry][target].valid && targets_q[entry][target].own) begin
          entry_own[entry][targets_q[entry][target].thread] = 1'b1;
        end
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // only the index of the free target is needed
  logic [Entries-1:0][Targets-1:0] free_target;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar entry = 0; entry < Entries; entry++) begin : g_free_target
    ewh_find_first #(
        .Cfg  (Cfg),
        .Width(Targets)
    ) u_free_target (
        .bits_i (~target_valid[entry]),
        .first_o(free_target[entry]),
        .index_o(entry_free_target[entry])
    );
  end

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      entry_live[entry] = entry_current[entry] && !tx_abort_i[entries_q[entry].thread];
    end
  end

  // miss requests
  miss_req_t [Requests-1:0] request;
  logic [Requests-1:0] request_merge;
  logic [Requests-1:0] request_alloc;
  logic [Requests-1:0][EntryWidth-1:0] merge_index;
  logic [Requests-1:0][EntryWidth-1:0] alloc_index;
  target_t [Requests-1:0] request_target;
  entry_t [Requests-1:0] request_entry;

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
    for (int index = 0; index < Requests; index++) begin
      thread_t thread;

      thread = request[index].thread;
      request_target[index] = '0;
      request_target[index].valid = 1'b1;
      request_target[index].own = request[index].kind == MissOwn;
      request_target[index].thread = thread;
      request_target[index].id = request[index].id;
      request_target[index].offset = request[index].addr[OffsetWidth-1:0];
      request_target[index].size = request[index].size;

      request_entry[index] = '0;
      request_entry[index].phase = PhaseRequest;
      case (request[index].kind)
        MissOwn: request_entry[index].op = EntryUnique;
        MissDevice: request_entry[index].op = EntryDevice;
        default: request_entry[index].op = EntryShared;
      endcase
      request_entry[index].line = line_of(request[index].addr);
      request_entry[index].thread = thread;
      request_entry[index].tx = request[index].tx;
      request_entry[index].epoch = request[index].epoch;
      request_entry[index].timestamp = request[index].tx ? tx_age_i[thread].timestamp : time_i;
    end
  end

  // One request at most writes an entry's targets in a cycle, because a second miss to a
  // line is refused. The target is selected once per entry, not once per target slot.
  entry_mask_t write_alloc;
  entry_mask_t write_merge;
  target_t [Entries-1:0] write_target;

  always_comb begin
    write_alloc  = '0;
    write_merge  = '0;
    write_target = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      for (int index = 0; index < Requests; index++) begin
        if (request_alloc[index] && (alloc_index[index] == EntryWidth'(entry))) begin
          write_alloc[entry]  = 1'b1;
          write_target[entry] = write_target[entry] | request_target[index];
        end
        if (request_merge[index] && (merge_index[index] == EntryWidth'(entry))) begin
          write_merge[entry]  = 1'b1;
          write_target[entry] = write_target[entry] | request_target[index];
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < LoadPorts; port++) begin
      load_miss_ack_o[port] = request_merge[port] || request_alloc[port];
    end
    drain_miss_ack_o = request_merge[LoadPorts] || request_alloc[LoadPorts];
  end

  // request channel
  fab_req_t out_q;
  logic out_valid_q;
  logic [EntryWidth-1:0] out_entry_q;
  entry_mask_t send_request;
  entry_mask_t send_pick;
  logic [EntryWidth-1:0] send_index;
  entry_op_e send_op;
  line_addr_t send_line;
  thread_t send_thread;
  logic send_blocked;
  logic send_load;
  logic send_done;
  fab_req_t send_req;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      send_request[entry] = (entries_q[entry].phase == PhaseRequest) &&
          !(out_valid_q && (out_entry_q == EntryWidth'(entry)));
    end
  end

  ewh_rr_arb #(
      .Cfg(Cfg),
      .N  (Entries)
  ) u_send_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(send_request),
      .accept_i(send_load || send_blocked),
      .gnt_o(send_pick),
      .gnt_index_o(send_index)
  );

  // a coherent request waits for every write-back of its line, including one pushed now
  assign send_op = entries_q[send_index].op;
  assign send_line = entries_q[send_index].line;
  assign send_thread = entries_q[send_index].thread;

  always_comb begin
    send_blocked = 1'b0;
    if ((send_pick != '0) && (send_op != EntryDevice)) begin
      for (int index = 0; index < WbEntries; index++) begin
        if (wb_busy_i[index] && (wb_line_i[index] == send_line)) begin
          send_blocked = 1'b1;
        end
      end
      if (wb_push_valid_o && (wb_push_o.line == send_line)) begin
        send_blocked = 1'b1;
      end
    end
  end

  assign send_done = out_valid_q && fab_req_ready_i;
  assign send_load = (send_pick != '0) && !send_blocked && (!out_valid_q || fab_req_ready_i);

  // source, core and ID are added at the output
  always_comb begin
    send_req = '0;
    send_req.age.timestamp = entries_q[send_index].timestamp;
    send_req.age.thread = send_thread;
    send_req.size = SizeDouble;
    send_req.addr = {send_line, OffsetWidth'(0)};
    case (send_op)
      EntryUnique: send_req.op = ReqReadUnique;
      EntryDevice: begin
        send_req.op   = ReqReadDevice;
        send_req.addr = {send_line, targets_q[send_index][0].offset};
        send_req.size = targets_q[send_index][0].size;
      end
      default: send_req.op = ReqReadShared;
    endcase
    // An entry left by an aborted transaction still carries its flag, so an older holder
    // refuses it and its home node cancels it instead of aborting the holder past the budget.
    send_req.tx = entries_q[send_index].tx;
  end

  // request register
  assign fab_req_valid_o = out_valid_q;

  always_comb begin
    fab_req_o = out_q;
    fab_req_o.source = core_id_i;
    fab_req_o.txn = TxnIdWidth'(TxnMshrBase) + TxnIdWidth'(out_entry_q);
    fab_req_o.age.core = core_id_i;
  end

  // fill beats
  logic [EntryWidth-1:0] beat_entry;
  logic beat_accept;
  logic [SlotWidth-1:0] beat_slot;
  logic [1:0] beat_mask;
  logic beat_complete;
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0][EntryWidth-1:0] slot_entry_q;
  logic [Slots-1:0][1:0] slot_beats_q;
  mesi_e [Slots-1:0] slot_grant_q;
  logic [Slots-1:0][LineWidth-1:0] slot_data_q;
  // verilator lint_off UNUSEDSIGNAL
  // only the index of the free slot is needed
  logic [Slots-1:0] slot_free_pick;
  // verilator lint_on UNUSEDSIGNAL
  logic [SlotWidth-1:0] slot_free_index;

  ewh_find_first #(
      .Cfg  (Cfg),
      .Width(Slots)
  ) u_slot_free (
      .bits_i (~slot_valid_q),
      .first_o(slot_free_pick),
      .index_o(slot_free_index)
  );

  assign beat_entry = fill_dat_i.txn[EntryWidth-1:0];
  assign fill_dat_ready_o = entries_q[beat_entry].has_slot || (slot_valid_q != '1);
  assign beat_accept = fill_dat_valid_i && fill_dat_ready_o;
  assign beat_slot = entries_q[beat_entry].has_slot ? entries_q[beat_entry].slot : slot_free_index;

  // a device read is answered by a single beat
  always_comb begin
    beat_mask = slot_beats_q[beat_slot];
    if (!entries_q[beat_entry].has_slot) begin
      beat_mask = '0;
    end
    if (entries_q[beat_entry].op == EntryDevice) begin
      beat_mask = 2'b11;
    end else begin
      beat_mask[fill_dat_i.beat] = 1'b1;
    end
  end

  assign beat_complete = beat_mask == 2'b11;

  // install of complete fills
  logic [Slots-1:0] install_request;
  logic [Slots-1:0] install_pick;
  logic [SlotWidth-1:0] install_slot;
  logic [EntryWidth-1:0] install_entry;
  logic install_ready;
  logic install_take;
  logic done_valid;
  logic [EntryWidth-1:0] done_entry;
  logic done_retry;
  abort_req_t [NumThreads-1:0] fill_abort;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      install_request[slot] = slot_valid_q[slot] && (slot_beats_q[slot] == 2'b11) &&
          (entries_q[slot_entry_q[slot]].phase == PhaseFilled);
    end
  end

  ewh_rr_arb #(
      .Cfg(Cfg),
      .N  (Slots)
  ) u_install_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(install_request),
      .accept_i(install_take),
      .gnt_o(install_pick),
      .gnt_index_o(install_slot)
  );

  assign install_entry = slot_entry_q[install_slot];
  assign install_take  = (install_pick != '0) && install_ready;

  ewh_fill #(
      .Cfg(Cfg)
  ) u_fill (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .install_valid_i(install_pick != '0),
      .install_ready_o(install_ready),
      .install_entry_i(install_entry),
      .install_slot_i(install_slot),
      .install_line_i(entries_q[install_entry].line),
      .install_thread_i(entries_q[install_entry].thread),
      .install_tx_i(entries_q[install_entry].tx),
      .install_grant_i(slot_grant_q[install_slot]),
      .entry_live_i(entry_live),
      .entry_load_i(entry_load),
      .entry_own_i(entry_own),
      .slot_data_i(slot_data_q),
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
      .sig_query_hit_i(sig_query_hit_i)
  );

  // target responses
  logic [Slots-1:0] respond_request;
  logic [EntryWidth-1:0] respond_entry;
  target_mask_t respond_clear;
  logic [NumThreads-1:0] respond_pending;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      respond_request[slot] = slot_valid_q[slot] &&
          (entries_q[slot_entry_q[slot]].phase == PhaseRespond) &&
          entry_busy_targets[slot_entry_q[slot]];
    end
  end

  ewh_mshr_respond #(
      .Cfg(Cfg),
      .load_rsp_t(load_rsp_t)
  ) u_respond (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slot_request_i(respond_request),
      .slot_entry_i(slot_entry_q),
      .slot_data_i(slot_data_q),
      .entry_tx_i(entry_tx),
      .entry_current_i(entry_current),
      .entry_epoch_i(entry_epoch),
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
      .fill_rsp_ready_i(fill_rsp_ready_i),
      .tx_pending_o(respond_pending)
  );

  // CompAck
  logic ack_valid_q;
  logic [EntryWidth-1:0] ack_entry_q;
  entry_mask_t ack_request;
  entry_mask_t ack_pick;
  logic [EntryWidth-1:0] ack_index;
  logic ack_load;
  logic ack_done;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      ack_request[entry] = entries_q[entry].ack_pending &&
          !(ack_valid_q && (ack_entry_q == EntryWidth'(entry)));
    end
  end

  ewh_rr_arb #(
      .Cfg(Cfg),
      .N  (Entries)
  ) u_ack_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(ack_request),
      .accept_i(ack_load),
      .gnt_o(ack_pick),
      .gnt_index_o(ack_index)
  );

  assign ack_done = ack_valid_q && comp_ack_ready_i;
  assign ack_load = (ack_pick != '0) && (!ack_valid_q || comp_ack_ready_i);
  assign comp_ack_valid_o = ack_valid_q;

  always_comb begin
    comp_ack_o = '0;
    comp_ack_o.op = RspCompAck;
    comp_ack_o.source = core_id_i;
    comp_ack_o.id = SnoopIdWidth'(TxnMshrBase) + SnoopIdWidth'(ack_entry_q);
  end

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
            entries_q[cancel_entry].thread == thread_t'(thread)) begin
          cancel_abort_q[thread].valid <= 1'b1;
          cancel_abort_q[thread].cause <= CauseConflict;
          cancel_abort_q[thread].line <= entries_q[cancel_entry].line;
          cancel_abort_q[thread].epoch <= entries_q[cancel_entry].epoch;
          cancel_abort_q[thread].winner_tx <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      abort_o[thread] = cancel_abort_q[thread].valid ? cancel_abort_q[thread] : fill_abort[thread];
    end
  end

  // entry and slot release
  entry_mask_t retire;
  logic [Slots-1:0] slot_release;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      retire[entry] = (entries_q[entry].phase == PhaseRespond) && !entry_busy_targets[entry] &&
          !entries_q[entry].ack_pending;
    end
    for (int slot = 0; slot < Slots; slot++) begin
      slot_release[slot] = slot_valid_q[slot] &&
          (((entries_q[slot_entry_q[slot]].phase == PhaseRespond) &&
            !entry_busy_targets[slot_entry_q[slot]]) ||
           (cancel_valid_i && (cancel_entry == slot_entry_q[slot])));
    end
  end

  // next entry state
  always_comb begin
    entries_d = entries_q;
    targets_d = targets_q;

    // The dead flag keeps an entry dead once its thread's epoch has wrapped. A transactional
    // entry also dies when its transaction commits, since the thread may begin again in the
    // same epoch and a late Cancel must not reach that transaction.
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid[entry] && entries_q[entry].tx &&
          ((entries_q[entry].epoch != tx_state_i[entries_q[entry].thread].epoch) ||
           !tx_state_i[entries_q[entry].thread].active)) begin
        entries_d[entry].dead = 1'b1;
      end
    end

    for (int index = 0; index < Requests; index++) begin
      if (request_alloc[index]) begin
        entries_d[alloc_index[index]] = request_entry[index];
      end
    end

    for (int entry = 0; entry < Entries; entry++) begin
      if (write_alloc[entry]) begin
        targets_d[entry] = '0;
        targets_d[entry][0] = write_target[entry];
      end else if (write_merge[entry]) begin
        targets_d[entry][entry_free_target[entry]] = write_target[entry];
      end
    end

    if (send_done) begin
      entries_d[out_entry_q].phase = PhaseWait;
    end

    if (beat_accept) begin
      entries_d[beat_entry].has_slot = 1'b1;
      entries_d[beat_entry].slot = beat_slot;
      if (beat_complete) begin
        entries_d[beat_entry].phase =
            (entries_q[beat_entry].op == EntryDevice) ? PhaseRespond : PhaseFilled;
      end
    end

    if (install_take) begin
      entries_d[install_entry].phase = PhaseInstall;
    end

    // own targets are answered by the ownership grant of the install
    if (done_valid) begin
      if (done_retry) begin
        entries_d[done_entry].phase = PhaseFilled;
      end else begin
        entries_d[done_entry].phase = PhaseRespond;
        entries_d[done_entry].ack_pending = 1'b1;
        for (int target = 0; target < Targets; target++) begin
          if (targets_q[done_entry][target].own) begin
            targets_d[done_entry][target].valid = 1'b0;
          end
        end
      end
    end

    for (int target = 0; target < Targets; target++) begin
      if (respond_clear[target]) begin
        targets_d[respond_entry][target].valid = 1'b0;
      end
    end

    if (ack_done) begin
      entries_d[ack_entry_q].ack_pending = 1'b0;
    end

    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_release[slot]) begin
        entries_d[slot_entry_q[slot]].has_slot = 1'b0;
      end
    end

    for (int entry = 0; entry < Entries; entry++) begin
      if (retire[entry]) begin
        entries_d[entry].phase = PhaseIdle;
      end
    end

    if (cancel_valid_i) begin
      entries_d[cancel_entry] = '0;
      targets_d[cancel_entry] = '0;
    end
  end

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      targets_q <= '0;
      out_valid_q <= 1'b0;
      out_entry_q <= '0;
      out_q <= '0;
      slot_valid_q <= '0;
      slot_entry_q <= '0;
      slot_beats_q <= '0;
      slot_grant_q <= {Slots{MesiI}};
      ack_valid_q <= 1'b0;
      ack_entry_q <= '0;
    end else begin
      entries_q <= entries_d;
      targets_q <= targets_d;

      if (send_load) begin
        out_valid_q <= 1'b1;
      end else if (send_done) begin
        out_valid_q <= 1'b0;
      end

      // loaded whenever the register is free, so the late send decision enables no data flop
      if (!out_valid_q || fab_req_ready_i) begin
        out_entry_q <= send_index;
        out_q <= send_req;
      end

      if (beat_accept) begin
        slot_valid_q[beat_slot] <= 1'b1;
        slot_entry_q[beat_slot] <= beat_entry;
        slot_beats_q[beat_slot] <= beat_mask;
        slot_grant_q[beat_slot] <= fill_dat_i.grant;
      end
      for (int slot = 0; slot < Slots; slot++) begin
        if (slot_release[slot]) begin
          slot_valid_q[slot] <= 1'b0;
          slot_beats_q[slot] <= '0;
        end
      end

      if (ack_load) begin
        ack_valid_q <= 1'b1;
        ack_entry_q <= ack_index;
      end else if (ack_done) begin
        ack_valid_q <= 1'b0;
      end
    end
  end

  // fill buffer data
  always_ff @(posedge clk_i) begin
    if (beat_accept) begin
      slot_data_q[beat_slot][fill_dat_i.beat*BeatWidth+:BeatWidth] <= fill_dat_i.data;
    end
  end

  // transactional loads still waiting
  always_comb begin
    tx_loads_pending_o = respond_pending;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_current[entry] && entry_load[entry]) begin
        tx_loads_pending_o[entries_q[entry].thread] = 1'b1;
      end
    end
  end

  // snoop probe of entries whose fill is not installed yet
  always_comb begin
    probe_o = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid[entry] && (entries_q[entry].op != EntryDevice) &&
          (entries_q[entry].phase != PhaseRespond) && (entries_q[entry].line == probe_line_i)) begin
        probe_o.hit = 1'b1;
        probe_o.exclusive = entries_q[entry].op == EntryUnique;
        probe_o.tx = entry_current[entry];
        probe_o.thread = entries_q[entry].thread;
      end
    end
  end

`ifndef SYNTHESIS
  logic line_twice;
  logic out_wb_pending;

  always_comb begin
    line_twice = 1'b0;
    for (int first = 0; first < Entries; first++) begin
      for (int second = first + 1; second < Entries; second++) begin
        if (entry_valid[first] && entry_valid[second] &&
            (entries_q[first].line == entries_q[second].line)) begin
          line_twice = 1'b1;
        end
      end
    end
    out_wb_pending = 1'b0;
    for (int index = 0; index < WbEntries; index++) begin
      if (wb_busy_i[index] && (wb_line_i[index] == line_of(fab_req_o.addr))) begin
        out_wb_pending = 1'b1;
      end
    end
  end

  // a single writer of an entry's targets
  for (genvar entry = 0; entry < Entries; entry++) begin : g_writer_checks
    logic [Requests-1:0] writers;

    always_comb begin
      for (int index = 0; index < Requests; index++) begin
        writers[index] =
            (request_alloc[index] && (alloc_index[index] == EntryWidth'(entry))) ||
            (request_merge[index] && (merge_index[index] == EntryWidth'(entry)));
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(writers));
  end

  // one entry a line, so misses that must merge never allocate a second one
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_twice);
  // targets never exceed the list, so a merge goes into a free slot
  for (genvar index = 0; index < Requests; index++) begin : g_request_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        request_merge[index] |-> !entry_full[merge_index[index]] && entry_open[merge_index[index]]);
  end

  // fill beats belong to a sent entry without a complete line
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_dat_valid_i |-> (int'(fill_dat_i.txn) >= int'(TxnMshrBase)) &&
      (int'(fill_dat_i.txn) < int'(TxnMshrBase) + int'(Entries)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_dat_valid_i |-> entries_q[beat_entry].phase == PhaseWait);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_dat_valid_i && entries_q[beat_entry].has_slot |->
      !slot_beats_q[entries_q[beat_entry].slot][fill_dat_i.beat]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_dat_valid_i && (entries_q[beat_entry].op != EntryDevice) |->
      (fill_dat_i.grant == MesiS) || (fill_dat_i.grant == MesiE));

  // a Cancel ends a sent request that has no data
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cancel_valid_i |-> (int'(cancel_txn_i) < int'(TxnMshrBase) + int'(Entries)) &&
      (entries_q[cancel_entry].phase == PhaseWait) && !entries_q[cancel_entry].has_slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(cancel_valid_i && fill_dat_valid_i && (beat_entry == cancel_entry)));

  // no coherent request while a write-back of its line is pending
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && (fab_req_o.op != ReqReadDevice) |-> !out_wb_pending);

  // handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_req_valid_o && !fab_req_ready_i |=> fab_req_valid_o && $stable(
      fab_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      comp_ack_valid_o && !comp_ack_ready_i |=> comp_ack_valid_o && $stable(
      comp_ack_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid |-> entries_q[done_entry].phase == PhaseInstall);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entries_q[out_entry_q].phase == PhaseRequest || !out_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_release & install_pick) == '0);
`endif

endmodule

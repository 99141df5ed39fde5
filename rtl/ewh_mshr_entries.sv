module ewh_mshr_entries
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    localparam int unsigned Requests = 3,
    localparam int unsigned NumThreads = Threads,
    localparam int unsigned Entries = Cfg.MshrEntries,
    localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned Targets = Cfg.MshrTargets,
    localparam int unsigned Slots = Cfg.FillBuffers,
    localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input timestamp_t time_i,

    input miss_req_t [Requests-1:0]                 request_i,
    input logic      [Requests-1:0]                 merge_i,
    input logic      [Requests-1:0][EntryWidth-1:0] merge_index_i,
    input logic      [Requests-1:0]                 alloc_i,
    input logic      [Requests-1:0][EntryWidth-1:0] alloc_index_i,

    input logic                  sent_i,
    input logic [EntryWidth-1:0] sent_entry_i,

    input logic                  beat_accept_i,
    input logic [EntryWidth-1:0] beat_entry_i,
    input logic [ SlotWidth-1:0] beat_slot_i,
    input logic                  beat_complete_i,

    input logic                  install_take_i,
    input logic [EntryWidth-1:0] install_entry_i,
    input logic                  done_valid_i,
    input logic [EntryWidth-1:0] done_entry_i,
    input logic                  done_retry_i,

    input  logic [     Slots-1:0]                 slot_valid_i,
    input  logic [     Slots-1:0][EntryWidth-1:0] slot_entry_i,
    output logic [     Slots-1:0]                 slot_release_o,
    output logic [     Slots-1:0]                 respond_request_o,
    input  logic [EntryWidth-1:0]                 respond_entry_i,
    input  logic [   Targets-1:0]                 respond_clear_i,
    input  logic [NumThreads-1:0]                 respond_pending_i,

    input logic                  ack_done_i,
    input logic [EntryWidth-1:0] ack_entry_i,

    input logic                  cancel_valid_i,
    input logic [EntryWidth-1:0] cancel_entry_i,

    input tx_state_t [NumThreads-1:0] tx_state_i,
    input logic      [NumThreads-1:0] tx_abort_i,
    input age_t      [NumThreads-1:0] tx_age_i,

    output logic         [Entries-1:0]                                   entry_valid_o,
    output logic         [Entries-1:0]                                   entry_open_o,
    output logic         [Entries-1:0]                                   entry_full_o,
    output logic         [Entries-1:0]                                   entry_unique_o,
    output logic         [Entries-1:0]                                   entry_device_o,
    output logic         [Entries-1:0]                                   entry_request_o,
    output logic         [Entries-1:0]                                   entry_wait_o,
    output logic         [Entries-1:0]                                   entry_filled_o,
    output logic         [Entries-1:0]                                   entry_has_slot_o,
    output logic         [Entries-1:0]                                   entry_ack_pending_o,
    output logic         [Entries-1:0]                                   entry_tx_o,
    output logic         [Entries-1:0]                                   entry_dead_o,
    output logic         [Entries-1:0]                                   entry_current_o,
    output logic         [Entries-1:0]                                   entry_live_o,
    output logic         [Entries-1:0]                                   entry_load_o,
    output line_addr_t   [Entries-1:0]                                   entry_line_o,
    output thread_t      [Entries-1:0]                                   entry_thread_o,
    output epoch_t       [Entries-1:0]                                   entry_epoch_o,
    output timestamp_t   [Entries-1:0]                                   entry_timestamp_o,
    output logic         [Entries-1:0][  SlotWidth-1:0]                  entry_slot_o,
    output logic         [Entries-1:0][ NumThreads-1:0]                  entry_own_o,
    output logic         [Entries-1:0][OffsetWidth-1:0]                  device_offset_o,
    output access_size_e [Entries-1:0]                                   device_size_o,
    output logic         [Entries-1:0][    Targets-1:0]                  target_valid_o,
    output thread_t      [Entries-1:0][    Targets-1:0]                  target_thread_o,
    output load_id_t     [Entries-1:0][    Targets-1:0]                  target_id_o,
    output logic         [Entries-1:0][    Targets-1:0][OffsetWidth-1:0] target_offset_o,
    output access_size_e [Entries-1:0][    Targets-1:0]                  target_size_o,

    output logic [NumThreads-1:0] tx_loads_pending_o,

    input  line_addr_t  probe_line_i,
    output mshr_probe_t probe_o
);

  localparam int unsigned TargetWidth = (Targets > 1) ? $clog2(Targets) : 1;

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
  entry_mask_t entry_device;
  entry_mask_t entry_request;
  entry_mask_t entry_wait;
  entry_mask_t entry_filled;
  entry_mask_t entry_has_slot;
  entry_mask_t entry_ack_pending;
  entry_mask_t entry_tx;
  entry_mask_t entry_dead;
  entry_mask_t entry_current;
  entry_mask_t entry_live;
  entry_mask_t entry_load;
  entry_mask_t entry_busy_targets;
  line_addr_t [Entries-1:0] entry_line;
  thread_t [Entries-1:0] entry_thread;
  epoch_t [Entries-1:0] entry_epoch;
  timestamp_t [Entries-1:0] entry_timestamp;
  logic [Entries-1:0][SlotWidth-1:0] entry_slot;
  logic [Entries-1:0][OffsetWidth-1:0] device_offset;
  access_size_e [Entries-1:0] device_size;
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
      entry_device[entry] = entries_q[entry].op == EntryDevice;
      entry_request[entry] = entries_q[entry].phase == PhaseRequest;
      entry_wait[entry] = entries_q[entry].phase == PhaseWait;
      entry_filled[entry] = entries_q[entry].phase == PhaseFilled;
      entry_has_slot[entry] = entries_q[entry].has_slot;
      entry_ack_pending[entry] = entries_q[entry].ack_pending;
      entry_tx[entry] = entries_q[entry].tx;
      entry_dead[entry] = entries_q[entry].dead;
      entry_line[entry] = entries_q[entry].line;
      entry_thread[entry] = thread;
      entry_epoch[entry] = entries_q[entry].epoch;
      entry_timestamp[entry] = entries_q[entry].timestamp;
      entry_slot[entry] = entries_q[entry].slot;
      device_offset[entry] = targets_q[entry][0].offset;
      device_size[entry] = targets_q[entry][0].size;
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

  assign entry_valid_o = entry_valid;
  assign entry_open_o = entry_open;
  assign entry_full_o = entry_full;
  assign entry_unique_o = entry_unique;
  assign entry_device_o = entry_device;
  assign entry_request_o = entry_request;
  assign entry_wait_o = entry_wait;
  assign entry_filled_o = entry_filled;
  assign entry_has_slot_o = entry_has_slot;
  assign entry_ack_pending_o = entry_ack_pending;
  assign entry_tx_o = entry_tx;
  assign entry_dead_o = entry_dead;
  assign entry_current_o = entry_current;
  assign entry_live_o = entry_live;
  assign entry_load_o = entry_load;
  assign entry_line_o = entry_line;
  assign entry_thread_o = entry_thread;
  assign entry_epoch_o = entry_epoch;
  assign entry_timestamp_o = entry_timestamp;
  assign entry_slot_o = entry_slot;
  assign entry_own_o = entry_own;
  assign device_offset_o = device_offset;
  assign device_size_o = device_size;
  assign target_valid_o = target_valid;
  assign target_thread_o = target_thread;
  assign target_id_o = target_id;
  assign target_offset_o = target_offset;
  assign target_size_o = target_size;

  // miss requests
  target_t [Requests-1:0] request_target;
  entry_t  [Requests-1:0] request_entry;

  always_comb begin
    for (int index = 0; index < Requests; index++) begin
      thread_t thread;

      thread = request_i[index].thread;
      request_target[index] = '0;
      request_target[index].valid = 1'b1;
      request_target[index].own = request_i[index].kind == MissOwn;
      request_target[index].thread = thread;
      request_target[index].id = request_i[index].id;
      request_target[index].offset = request_i[index].addr[OffsetWidth-1:0];
      request_target[index].size = request_i[index].size;

      request_entry[index] = '0;
      request_entry[index].phase = PhaseRequest;
      case (request_i[index].kind)
        MissOwn: request_entry[index].op = EntryUnique;
        MissDevice: request_entry[index].op = EntryDevice;
        default: request_entry[index].op = EntryShared;
      endcase
      request_entry[index].line = line_of(request_i[index].addr);
      request_entry[index].thread = thread;
      request_entry[index].tx = request_i[index].tx;
      request_entry[index].epoch = request_i[index].epoch;
      request_entry[index].timestamp = request_i[index].tx ? tx_age_i[thread].timestamp : time_i;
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
        if (alloc_i[index] && (alloc_index_i[index] == EntryWidth'(entry))) begin
          write_alloc[entry]  = 1'b1;
          write_target[entry] = write_target[entry] | request_target[index];
        end
        if (merge_i[index] && (merge_index_i[index] == EntryWidth'(entry))) begin
          write_merge[entry]  = 1'b1;
          write_target[entry] = write_target[entry] | request_target[index];
        end
      end
    end
  end

  // target responses, entry and slot release
  logic [EntryWidth-1:0] respond_entry;
  target_mask_t respond_clear;
  entry_mask_t retire;

  assign respond_entry = respond_entry_i;
  assign respond_clear = respond_clear_i;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      retire[entry] = (entries_q[entry].phase == PhaseRespond) && !entry_busy_targets[entry] &&
          !entries_q[entry].ack_pending;
    end
    for (int slot = 0; slot < Slots; slot++) begin
      respond_request_o[slot] = slot_valid_i[slot] &&
          (entries_q[slot_entry_i[slot]].phase == PhaseRespond) &&
          entry_busy_targets[slot_entry_i[slot]];
      slot_release_o[slot] = slot_valid_i[slot] &&
          (((entries_q[slot_entry_i[slot]].phase == PhaseRespond) &&
            !entry_busy_targets[slot_entry_i[slot]]) ||
           (cancel_valid_i && (cancel_entry_i == slot_entry_i[slot])));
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
      if (alloc_i[index]) begin
        entries_d[alloc_index_i[index]] = request_entry[index];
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

    if (sent_i) begin
      entries_d[sent_entry_i].phase = PhaseWait;
    end

    if (beat_accept_i) begin
      entries_d[beat_entry_i].has_slot = 1'b1;
      entries_d[beat_entry_i].slot = beat_slot_i;
      if (beat_complete_i) begin
        entries_d[beat_entry_i].phase =
            (entries_q[beat_entry_i].op == EntryDevice) ? PhaseRespond : PhaseFilled;
      end
    end

    if (install_take_i) begin
      entries_d[install_entry_i].phase = PhaseInstall;
    end

    // own targets are answered by the ownership grant of the install
    if (done_valid_i) begin
      if (done_retry_i) begin
        entries_d[done_entry_i].phase = PhaseFilled;
      end else begin
        entries_d[done_entry_i].phase = PhaseRespond;
        entries_d[done_entry_i].ack_pending = 1'b1;
        for (int target = 0; target < Targets; target++) begin
          if (targets_q[done_entry_i][target].own) begin
            targets_d[done_entry_i][target].valid = 1'b0;
          end
        end
      end
    end

    for (int target = 0; target < Targets; target++) begin
      if (respond_clear[target]) begin
        targets_d[respond_entry][target].valid = 1'b0;
      end
    end

    if (ack_done_i) begin
      entries_d[ack_entry_i].ack_pending = 1'b0;
    end

    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_release_o[slot]) begin
        entries_d[slot_entry_i[slot]].has_slot = 1'b0;
      end
    end

    for (int entry = 0; entry < Entries; entry++) begin
      if (retire[entry]) begin
        entries_d[entry].phase = PhaseIdle;
      end
    end

    if (cancel_valid_i) begin
      entries_d[cancel_entry_i] = '0;
      targets_d[cancel_entry_i] = '0;
    end
  end

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      targets_q <= '0;
    end else begin
      entries_q <= entries_d;
      targets_q <= targets_d;
    end
  end

  // transactional loads still waiting
  always_comb begin
    tx_loads_pending_o = respond_pending_i;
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
  end

  // a single writer of an entry's targets
  for (genvar entry = 0; entry < Entries; entry++) begin : g_writer_checks
    logic [Requests-1:0] writers;

    always_comb begin
      for (int index = 0; index < Requests; index++) begin
        writers[index] =
            (alloc_i[index] && (alloc_index_i[index] == EntryWidth'(entry))) ||
            (merge_i[index] && (merge_index_i[index] == EntryWidth'(entry)));
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(writers));
  end

  // one entry a line, so misses that must merge never allocate a second one
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_twice);
  // targets never exceed the list, so a merge goes into a free slot
  for (genvar index = 0; index < Requests; index++) begin : g_request_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        merge_i[index] |-> !entry_full[merge_index_i[index]] && entry_open[merge_index_i[index]]);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_i |-> entries_q[done_entry_i].phase == PhaseInstall);
`endif

endmodule

module ewh_cover
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    localparam int unsigned LoadPorts = 2,
    localparam int unsigned NumThreads = Threads
) (
    input logic clk_i,
    input logic rst_ni,

    input core_id_t  core_id_i,
    input mode_cfg_t mode_i,

    input tx_state_t    [NumThreads-1:0]                  tx_state_i,
    input logic         [NumThreads-1:0]                  tx_abort_i,
    input abort_cause_e [NumThreads-1:0]                  tx_abort_cause_i,
    input age_t         [NumThreads-1:0]                  tx_age_i,
    input abort_req_t   [NumThreads-1:0][AbortSources-1:0] abort_req_i,

    input logic     snoop_in_valid_i,
    input logic     snoop_in_ready_i,
    input fab_snp_t snoop_in_i,

    input logic         snoop_rsp_valid_i,
    input logic         snoop_rsp_ready_i,
    input fab_rsp_out_t snoop_rsp_i,

    input refuse_query_t [TrackerPorts-1:0] refuse_query_i,
    input logic          [TrackerPorts-1:0] refuse_take_i,

    input miss_req_t [LoadPorts-1:0] load_miss_i,
    input logic      [LoadPorts-1:0] load_miss_ack_i,
    input miss_req_t                 drain_miss_i,
    input logic                      drain_miss_ack_i,

    input logic     mshr_fab_req_valid_i,
    input logic     mshr_fab_req_ready_i,
    input fab_req_t mshr_fab_req_i,

    input logic        fill_dat_valid_i,
    input logic        fill_dat_ready_i,
    input fab_dat_in_t fill_dat_i,

    input logic                  cancel_valid_i,
    input logic [TxnIdWidth-1:0] cancel_txn_i,

    input logic         comp_ack_valid_i,
    input logic         comp_ack_ready_i,
    input fab_rsp_out_t comp_ack_i,

    input logic                         store_req_valid_i,
    input store_req_t                   store_req_i,
    input logic       [NumThreads-1:0] store_req_ready_i,

    input logic [Cfg.WbEntries-1:0] wb_busy_i,
    input logic [              1:0] wb_push_valid_i,
    input logic [              1:0] wb_push_ready_i,

    input logic           [CtrlAgents-1:0] agent_lookup_i,
    input lookup_result_t                  ctrl_result_i,
    input victim_t                         victim_i,
    input logic           [      Ways-1:0] victim_mask_i,

    input logic [NumThreads-1:0] sig_insert_i,
    input logic [NumThreads-1:0] sig_snoop_hit_i,
    input logic [NumThreads-1:0] sig_drain_hit_i,
    input logic                  wb_snoop_lookup_i,

    input logic [NumThreads-1:0] begin_hold_i,
    input logic [NumThreads-1:0] interrupt_i,
    input logic [NumThreads-1:0] ack_i,
    input logic [NumThreads-1:0] ack_abandon_i,

    input lookup_result_t [   LoadPorts-1:0] load_result_i,
    input ecc_report_t    [EccReporters-1:0] ecc_report_i,
    input state_update_t                     install_i,

    input scrub_op_t                     tag_scrub_op_i,
    input logic                          tag_scrub_take_i,
    input logic                          tag_scrub_done_i,
    input scrub_op_t                     tag_scrub_lost_i,
    input logic                          tag_scrub_lookup_i,
    input logic          [LoadPorts-1:0] tag_scrub_steal_i,
    input logic          [  LoadPorts:0] tag_scrub_present_i,
    input state_update_t                 tag_scrub_update_i,

    input set_t                            retire_set_i,
    input way_t                            retire_way_i,
    input logic                            retire_enter_i,
    input logic                            retire_refused_i,
    input logic                            retire_full_i,
    input logic                            retire_fatal_i,
    input state_update_t                   retire_update_i,
    input lookup_result_t                  retire_probe_i,
    input logic                            retire_push_valid_i,
    input abort_req_t     [NumThreads-1:0] retire_abort_i
);

  localparam int unsigned SnoopIds = 2 ** SnoopIdWidth;
  localparam int unsigned MshrEntries = Cfg.MshrEntries;
  localparam int unsigned Requests = LoadPorts + 1;

  // a refusal query stays recent for the cycles between it and the abort it can cause
  localparam int unsigned QueryWindow = 3;

  typedef enum logic [1:0] {
    HolderAborts   = 2'd0,
    Refused        = 2'd1,
    RequesterLoses = 2'd2
  } outcome_e;

  typedef enum logic [1:0] {
    MergeLoadShared = 2'd0,
    MergeLoadUnique = 2'd1,
    MergeOwnUnique  = 2'd2,
    MergeRefused    = 2'd3
  } merge_e;

  typedef enum logic [1:0] {
    VictimInvalid = 2'd0,
    VictimPlru    = 2'd1,
    VictimNone    = 2'd2
  } victim_case_e;

  typedef enum logic [1:0] {
    SignatureInsert   = 2'd0,
    SignatureSnoopHit = 2'd1,
    SignatureDrainHit = 2'd2
  } signature_event_e;

  typedef enum logic {
    ErrorPoisonedFill = 1'b0,
    ErrorAbort        = 1'b1
  } error_event_e;

  // Values go in as sample() arguments, because Verilator 5.052 counts every sample taken
  // in one time step with the last value of a coverpoint's variable.
  covergroup conflict_cover with function sample (logic [5:0] conflict_cell);
    option.per_instance = 0;
    // {older wins, remote, transactional requester, requester older, outcome}
    table_cell: coverpoint conflict_cell {
      bins requester_wins_local_plain_holder_older_holder_aborts = {6'b0_0_0_0_00};
      bins requester_wins_local_tx_holder_older_holder_aborts = {6'b0_0_1_0_00};
      bins requester_wins_local_tx_requester_older_holder_aborts = {6'b0_0_1_1_00};
      bins requester_wins_remote_plain_holder_older_holder_aborts = {6'b0_1_0_0_00};
      bins requester_wins_remote_plain_requester_older_holder_aborts = {6'b0_1_0_1_00};
      bins requester_wins_remote_tx_holder_older_holder_aborts = {6'b0_1_1_0_00};
      bins requester_wins_remote_tx_requester_older_holder_aborts = {6'b0_1_1_1_00};
      bins older_wins_local_plain_holder_older_refused = {6'b1_0_0_0_01};
      bins older_wins_local_tx_holder_older_refused = {6'b1_0_1_0_01};
      bins older_wins_remote_plain_holder_older_refused = {6'b1_1_0_0_01};
      bins older_wins_remote_tx_holder_older_refused = {6'b1_1_1_0_01};
      bins older_wins_local_tx_requester_older_holder_aborts = {6'b1_0_1_1_00};
      bins older_wins_remote_plain_requester_older_holder_aborts = {6'b1_1_0_1_00};
      bins older_wins_remote_tx_requester_older_holder_aborts = {6'b1_1_1_1_00};
      bins older_wins_local_plain_budget_spent_holder_aborts = {6'b1_0_0_0_00};
      bins older_wins_remote_plain_budget_spent_holder_aborts = {6'b1_1_0_0_00};
      bins older_wins_local_tx_budget_spent_requester_loses = {6'b1_0_1_0_10};
      bins older_wins_remote_tx_budget_spent_requester_loses = {6'b1_1_1_0_10};
    }
  endgroup

  covergroup drain_retry_cover with function sample (conflict_policy_e retry_policy);
    option.per_instance = 0;
    policy: coverpoint retry_policy {
      bins requester_wins = {PolicyRequesterWins};
      bins older_wins = {PolicyOlderWins};
    }
  endgroup

  covergroup abort_cover with function sample (
      abort_cause_e abort_cause,
      conflict_policy_e abort_policy,
      capacity_mode_e abort_capacity,
      overflow_mode_e abort_overflow
  );
    option.per_instance = 0;
    cause: coverpoint abort_cause {
      bins conflict = {CauseConflict};
      bins capacity = {CauseCapacity};
      bins explicit_abort = {CauseExplicit};
      bins interrupt_abort = {CauseInterrupt};
      bins nesting = {CauseNesting};
      bins disallowed = {CauseDisallowed};
    }
    policy: coverpoint abort_policy {
      bins requester_wins = {PolicyRequesterWins};
      bins older_wins = {PolicyOlderWins};
    }
    capacity: coverpoint abort_capacity {
      bins shared = {CapacityShared};
      bins way_masks = {CapacityWayMasks};
    }
    overflow: coverpoint abort_overflow {
      bins abort = {OverflowAbort};
      bins spill = {OverflowSpill};
    }
    cause_policy: cross cause, policy;
    cause_capacity: cross cause, capacity;
    cause_overflow: cross cause, overflow;
  endgroup

  covergroup merge_cover with function sample (merge_e merge_case);
    option.per_instance = 0;
    merge: coverpoint merge_case {
      bins load_into_read_shared = {MergeLoadShared};
      bins load_into_read_unique = {MergeLoadUnique};
      bins own_into_read_unique = {MergeOwnUnique};
      bins refused = {MergeRefused};
    }
  endgroup

  covergroup merge_refused_cover with function sample (miss_kind_e refused_kind);
    option.per_instance = 0;
    kind: coverpoint refused_kind {
      bins load = {MissLoad};
      bins own = {MissOwn};
    }
  endgroup

  covergroup mshr_full_cover with function sample (logic mshr_full_refused);
    option.per_instance = 0;
    full: coverpoint mshr_full_refused {
      bins all_requests_outstanding = {1'b0};
      bins miss_refused = {1'b1};
    }
  endgroup

  covergroup store_full_cover with function sample (thread_t store_full_thread);
    option.per_instance = 0;
    thread: coverpoint store_full_thread {
      bins thread_0 = {0};
      bins thread_1 = {1};
    }
  endgroup

  covergroup wb_full_cover with function sample (logic wb_drain_held);
    option.per_instance = 0;
    full: coverpoint wb_drain_held {
      bins all_entries_busy = {1'b0};
      // unreachable: the drain pushes a WriteClean only while two entries stay free after
      // the pushes of its cycle, so its push is never held
      ignore_bins drain_push_held = {1'b1};
    }
  endgroup

  covergroup victim_cover with function sample (victim_case_e victim_case, logic victim_masked);
    option.per_instance = 0;
    victim: coverpoint victim_case {
      bins invalid_way = {VictimInvalid};
      bins plru_choice = {VictimPlru};
      bins no_evictable_way = {VictimNone};
    }
    mask: coverpoint victim_masked {
      bins all_ways = {1'b0};
      bins masked_ways = {1'b1};
    }
    victim_mask: cross victim, mask;
  endgroup

  covergroup signature_cover with function sample (
      thread_t signature_thread,
      signature_event_e signature_event
  );
    option.per_instance = 0;
    thread: coverpoint signature_thread {
      bins thread_0 = {0};
      bins thread_1 = {1};
    }
    event_kind: coverpoint signature_event {
      bins spill_insert = {SignatureInsert};
      bins snoop_hit = {SignatureSnoopHit};
      bins drain_hit = {SignatureDrainHit};
    }
    thread_event: cross thread, event_kind;
  endgroup

  typedef enum logic [2:0] {
    HoldStarted   = 3'd0,
    HoldExpired   = 3'd1,
    HoldInterrupt = 3'd2,
    HoldModeOff   = 3'd3,
    HoldAbandon   = 3'd4,
    HoldReset     = 3'd5,
    HoldCapped    = 3'd6
  } hold_event_e;

  covergroup hold_cover with function sample (thread_t hold_thread, hold_event_e hold_event);
    option.per_instance = 0;
    thread: coverpoint hold_thread {
      bins thread_0 = {0};
      bins thread_1 = {1};
    }
    event_kind: coverpoint hold_event {
      bins started = {HoldStarted};
      bins expired = {HoldExpired};
      bins interrupt = {HoldInterrupt};
      bins mode_off = {HoldModeOff};
      bins abandon = {HoldAbandon};
      bins reset = {HoldReset};
      bins capped = {HoldCapped};
    }
  endgroup

  covergroup error_cover with function sample (error_event_e error_event);
    option.per_instance = 0;
    error_seen: coverpoint error_event {
      bins poisoned_fill_beat = {ErrorPoisonedFill}; bins error_abort = {ErrorAbort};
    }
  endgroup

  typedef enum logic [2:0] {
    TagSourceLoad0 = 3'd0,
    TagSourceLoad1 = 3'd1,
    TagSourceDrain = 3'd2,
    TagSourceFill  = 3'd3,
    TagSourceSnoop = 3'd4
  } tag_source_e;

  covergroup tag_error_cover with function sample (tag_source_e tag_source);
    option.per_instance = 0;
    source: coverpoint tag_source {
      bins load_port_0 = {TagSourceLoad0};
      bins load_port_1 = {TagSourceLoad1};
      bins drain = {TagSourceDrain};
      bins fill = {TagSourceFill};
      bins snoop = {TagSourceSnoop};
    }
  endgroup

  typedef enum logic [2:0] {
    TagScrubControlCopy = 3'd0,
    TagScrubLoad0Copy   = 3'd1,
    TagScrubLoad1Copy   = 3'd2,
    TagScrubWayInvalid  = 3'd3,
    TagScrubCancelled   = 3'd4,
    TagScrubLost        = 3'd5,
    TagScrubDropped     = 3'd6
  } tag_scrub_end_e;

  covergroup tag_scrub_cover with function sample (tag_scrub_end_e tag_scrub_end);
    option.per_instance = 0;
    scrub_end: coverpoint tag_scrub_end {
      bins control_copy = {TagScrubControlCopy};
      bins load_port_0_copy = {TagScrubLoad0Copy};
      bins load_port_1_copy = {TagScrubLoad1Copy};
      bins way_invalid = {TagScrubWayInvalid};
      bins cancelled_by_install = {TagScrubCancelled};
      bins all_copies_lost = {TagScrubLost};
      bins dropped_by_install = {TagScrubDropped};
    }
  endgroup

  typedef enum logic {
    TagQueueMerged    = 1'b0,
    TagQueueNotQueued = 1'b1
  } tag_queue_event_e;

  covergroup tag_queue_cover with function sample (tag_queue_event_e tag_queue_event);
    option.per_instance = 0;
    queue_event: coverpoint tag_queue_event {
      bins merged = {TagQueueMerged};
      bins other_way_not_queued = {TagQueueNotQueued};
    }
  endgroup

  typedef enum logic [3:0] {
    RetireInvalidWay   = 4'd0,
    RetireCleanLine    = 4'd1,
    RetireWriteSetLine = 4'd2,
    RetireDirtyLine    = 4'd3,
    RetireTableFull    = 4'd4,
    RetireLastWay      = 4'd5,
    RetireTagRecurs    = 4'd6,
    RetireDeferred     = 4'd7,
    RetireKnownWay     = 4'd8,
    RetireTagDemoted   = 4'd9
  } retire_event_e;

  covergroup retire_cover with function sample (retire_event_e retire_event);
    option.per_instance = 0;
    retire_seen: coverpoint retire_event {
      bins invalid_way = {RetireInvalidWay};
      bins clean_line = {RetireCleanLine};
      bins write_set_line = {RetireWriteSetLine};
      bins dirty_line_written_back = {RetireDirtyLine};
      bins refused_table_full = {RetireTableFull};
      bins refused_last_way = {RetireLastWay};
      bins tag_error_recurs = {RetireTagRecurs};
      bins deferred_draining_write = {RetireDeferred};
      bins way_already_retired = {RetireKnownWay};
      bins demoted_lost_control_tag = {RetireTagDemoted};
    }
  endgroup

  covergroup retire_abort_cover with function sample (logic abort_lost, logic abort_write);
    option.per_instance = 0;
    operation: coverpoint abort_lost {
      bins retire = {1'b0};
      bins lost_tag = {1'b1};
    }
    holder: coverpoint abort_write {
      bins read_bit = {1'b0};
      bins write_bit = {1'b1};
    }
    operation_holder: cross operation, holder;
  endgroup

  typedef enum logic [1:0] {
    LostClean    = 2'd0,
    LostWriteSet = 2'd1,
    LostDirty    = 2'd2
  } lost_way_e;

  covergroup tag_lost_cover with function sample (lost_way_e lost_way);
    option.per_instance = 0;
    way_state: coverpoint lost_way {
      bins clean_way = {LostClean};
      bins write_set_way = {LostWriteSet};
      bins dirty_way_fatal = {LostDirty};
    }
  endgroup

  conflict_cover conflict_points = new();
  error_cover error_points = new();
  hold_cover hold_points = new();
  drain_retry_cover drain_retry_points = new();
  abort_cover abort_points = new();
  merge_cover merge_points = new();
  merge_refused_cover merge_refused_points = new();
  mshr_full_cover mshr_full_points = new();
  store_full_cover store_full_points = new();
  wb_full_cover wb_full_points = new();
  victim_cover victim_points = new();
  signature_cover signature_points = new();
  tag_error_cover tag_error_points = new();
  tag_scrub_cover tag_scrub_points = new();
  tag_queue_cover tag_queue_points = new();
  retire_cover retire_points = new();
  retire_abort_cover retire_abort_points = new();
  tag_lost_cover tag_lost_points = new();

  function automatic void sample_conflict(logic remote, logic tx, logic requester_older,
                                         outcome_e outcome);
    conflict_points.sample({
        mode_i.policy == PolicyOlderWins, remote, tx, requester_older, outcome
    });
  endfunction

  // snoops between the snoop unit's input and its answer, by snoop ID
  logic [SnoopIds-1:0] snoop_open;
  logic [SnoopIds-1:0] snoop_refused;
  fab_snp_t snoop_seen[SnoopIds];

  function automatic int find_snoop(line_addr_t line);
    for (int id = 0; id < SnoopIds; id++) begin
      if (snoop_open[id] && (snoop_seen[id].line == line)) return id;
    end
    return -1;
  endfunction

  // recent refusal queries per tracker port
  refuse_query_t recent_query[TrackerPorts];
  int recent_age[TrackerPorts];

  function automatic logic port_of_source(int port, abort_source_e source);
    case (source)
      SourceSnoop: return port == TrackerSnoop;
      SourceLoad: return (port == TrackerLoad0) || (port == TrackerLoad1);
      SourceDrain: return port == TrackerDrain;
      default: return 1'b0;
    endcase
  endfunction

  // a holder older than its requester loses under older wins only when the budget is spent,
  // which the tracker answered to a query of this conflict
  function automatic logic queried(abort_source_e source, line_addr_t line, thread_t holder);
    for (int port = 0; port < TrackerPorts; port++) begin
      if (port_of_source(port, source) && (recent_age[port] < QueryWindow) &&
          (recent_query[port].line == line) && (recent_query[port].holder == holder)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic lost_by_requester(thread_t thread, abort_source_e source);
    for (int port = 0; port < TrackerPorts; port++) begin
      if (port_of_source(port, source) && (recent_age[port] < QueryWindow) &&
          (recent_query[port].requester.core == core_id_i) &&
          (recent_query[port].requester.thread == thread)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a local requester outside a transaction is younger than every transaction
  function automatic logic local_older(thread_t requester, thread_t holder);
    return tx_state_i[requester].active && age_older(tx_age_i[requester], tx_age_i[holder]);
  endfunction

  // MSHR entries as seen from the miss ports and the fabric, by line
  miss_kind_e entry_kind[line_addr_t];
  line_addr_t txn_line[MshrEntries];
  logic [MshrEntries-1:0] txn_known;
  logic [MshrEntries-1:0] outstanding;

  // pipeline stage C2 of the fill path and of the drain
  logic fill_c2;
  logic drain_c2;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_open <= '0;
      snoop_refused <= '0;
      txn_known <= '0;
      outstanding <= '0;
      fill_c2 <= 1'b0;
      drain_c2 <= 1'b0;
      entry_kind.delete();
      for (int port = 0; port < TrackerPorts; port++) begin
        recent_query[port] = '0;
        recent_age[port] = QueryWindow;
      end
    end else begin
      fill_c2 <= agent_lookup_i[AgentFill];
      drain_c2 <= agent_lookup_i[AgentDrain];

      // refusal queries
      for (int port = 0; port < TrackerPorts; port++) begin
        if (refuse_query_i[port].valid) begin
          recent_query[port] = refuse_query_i[port];
          recent_age[port] = 0;
        end else if (recent_age[port] < QueryWindow) begin
          recent_age[port]++;
        end
      end

      // remote holders that abort
      for (int thread = 0; thread < NumThreads; thread++) begin
        abort_req_t request;
        int id;
        logic older;
        request = abort_req_i[thread][SourceSnoop];
        if (request.valid && (request.cause == CauseConflict)) begin
          id = find_snoop(request.line);
          if (id >= 0) begin
            older = age_older(snoop_seen[id].age, tx_age_i[thread]);
            if ((mode_i.policy == PolicyRequesterWins) || older ||
                queried(SourceSnoop, request.line, thread_t'(thread))) begin
              sample_conflict(1'b1, snoop_seen[id].tx, older, HolderAborts);
            end
          end
        end
      end

      // local aborts: the holder, or a requester that loses under older wins
      for (int thread = 0; thread < NumThreads; thread++) begin
        for (int source = 0; source < AbortSources; source++) begin
          abort_req_t request;
          thread_t holder;
          thread_t requester;
          logic older;
          request = abort_req_i[thread][source];
          if (request.valid && (request.cause == CauseConflict) &&
              ((source == SourceLoad) || (source == SourceDrain))) begin
            if (lost_by_requester(thread_t'(thread), abort_source_e'(source))) begin
              requester = thread_t'(thread);
              holder = ~requester;
              sample_conflict(1'b0, tx_state_i[requester].active, 1'b0, RequesterLoses);
            end else begin
              holder = thread_t'(thread);
              requester = ~holder;
              older = local_older(requester, holder);
              if ((mode_i.policy == PolicyRequesterWins) || older ||
                  queried(abort_source_e'(source), request.line, holder)) begin
                sample_conflict(1'b0, tx_state_i[requester].active, older, HolderAborts);
              end
            end
          end
        end
      end

      // refusals that use budget
      for (int port = 0; port < TrackerPorts; port++) begin
        refuse_query_t query;
        int id;
        thread_t requester;
        if (refuse_take_i[port]) begin
          query = refuse_query_i[port].valid ? refuse_query_i[port] : recent_query[port];
          requester = query.requester.thread;
          if (port == TrackerSnoop) begin
            id = find_snoop(query.line);
            if (id >= 0) begin
              snoop_refused[id] <= 1'b1;
              sample_conflict(1'b1, snoop_seen[id].tx,
                              age_older(query.requester, tx_age_i[query.holder]), Refused);
            end
          end else begin
            sample_conflict(1'b0, tx_state_i[requester].active &&
                                (tx_age_i[requester] == query.requester),
                            local_older(requester, query.holder), Refused);
          end
        end
      end

      // snoop answers
      if (snoop_rsp_valid_i && snoop_rsp_ready_i && snoop_open[snoop_rsp_i.id]) begin
        if (snoop_rsp_i.op == RspSnpRefuse) begin
          sample_conflict(1'b1, snoop_seen[snoop_rsp_i.id].tx, 1'b0, RequesterLoses);
        end else if ((snoop_rsp_i.op == RspSnpRetry) && !snoop_refused[snoop_rsp_i.id]) begin
          drain_retry_points.sample(mode_i.policy);
        end
        snoop_open[snoop_rsp_i.id] <= 1'b0;
      end

      if (snoop_in_valid_i && snoop_in_ready_i) begin
        snoop_open[snoop_in_i.id] <= 1'b1;
        snoop_refused[snoop_in_i.id] <= 1'b0;
        snoop_seen[snoop_in_i.id] <= snoop_in_i;
      end

      // abort causes
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (tx_abort_i[thread]) begin
          abort_points.sample(tx_abort_cause_i[thread], mode_i.policy, mode_i.capacity,
                              mode_i.overflow);
          if (tx_abort_cause_i[thread] == CauseError) error_points.sample(ErrorAbort);
        end
      end

      if (fill_dat_valid_i && fill_dat_ready_i && fill_dat_i.poison != '0) begin
        error_points.sample(ErrorPoisonedFill);
      end

      // misses: merge, allocation or refusal
      begin
        miss_req_t request[Requests];
        logic acknowledged[Requests];
        miss_kind_e allocated[line_addr_t];

        allocated.delete();
        for (int port = 0; port < LoadPorts; port++) begin
          request[port] = load_miss_i[port];
          acknowledged[port] = load_miss_ack_i[port];
        end
        request[LoadPorts] = drain_miss_i;
        acknowledged[LoadPorts] = drain_miss_ack_i;

        for (int index = 0; index < Requests; index++) begin
          line_addr_t line;
          line = line_of(request[index].addr);
          if (request[index].valid && (request[index].kind != MissDevice)) begin
            if (entry_kind.exists(line)) begin
              if (!acknowledged[index]) begin
                merge_points.sample(MergeRefused);
                merge_refused_points.sample(request[index].kind);
              end else if (request[index].kind == MissOwn) begin
                if (entry_kind[line] == MissOwn) merge_points.sample(MergeOwnUnique);
              end else if (entry_kind[line] == MissOwn) begin
                merge_points.sample(MergeLoadUnique);
              end else begin
                merge_points.sample(MergeLoadShared);
              end
            end else if (acknowledged[index]) begin
              allocated[line] = request[index].kind;
            end
          end
          if (request[index].valid && !acknowledged[index] && (outstanding == '1)) begin
            mshr_full_points.sample(1'b1);
          end
        end

        foreach (allocated[line]) entry_kind[line] = allocated[line];
      end

      if (outstanding == '1) begin
        mshr_full_points.sample(1'b0);
      end

      // MSHR requests on the fabric and the end of their entries
      if (mshr_fab_req_valid_i && mshr_fab_req_ready_i &&
          (int'(mshr_fab_req_i.txn) < TxnMshrBase + MshrEntries)) begin
        txn_line[mshr_fab_req_i.txn-TxnMshrBase] = line_of(mshr_fab_req_i.addr);
        txn_known[mshr_fab_req_i.txn-TxnMshrBase] <= 1'b1;
        outstanding[mshr_fab_req_i.txn-TxnMshrBase] <= 1'b1;
      end

      if (fill_dat_valid_i && fill_dat_ready_i && (int'(fill_dat_i.txn) < MshrEntries)) begin
        outstanding[fill_dat_i.txn] <= 1'b0;
      end

      if (cancel_valid_i && (int'(cancel_txn_i) < MshrEntries)) begin
        outstanding[cancel_txn_i] <= 1'b0;
        if (txn_known[cancel_txn_i]) entry_kind.delete(txn_line[cancel_txn_i]);
      end

      if (comp_ack_valid_i && comp_ack_ready_i && (int'(comp_ack_i.id) < MshrEntries)) begin
        if (txn_known[comp_ack_i.id]) entry_kind.delete(txn_line[comp_ack_i.id]);
      end

      // store buffers and the write-back buffer
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (store_req_valid_i && (store_req_i.thread == thread_t'(thread)) &&
            !store_req_ready_i[thread] && !tx_state_i[thread].aborted) begin
          store_full_points.sample(thread_t'(thread));
        end
      end

      if (wb_busy_i == '1) begin
        wb_full_points.sample(1'b0);
      end
      if (wb_push_valid_i[1] && !wb_push_ready_i[1]) begin
        wb_full_points.sample(1'b1);
      end

      // victim of a fill that misses in its set
      if (fill_c2 && !ctrl_result_i.hit) begin
        victim_case_e victim_case;
        if (!victim_i.valid) begin
          victim_case = VictimNone;
        end else if (victim_i.state == MesiI) begin
          victim_case = VictimInvalid;
        end else begin
          victim_case = VictimPlru;
        end
        victim_points.sample(victim_case, victim_mask_i != '1);
      end

      // signatures
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (sig_insert_i[thread]) begin
          signature_points.sample(thread_t'(thread), SignatureInsert);
        end
        if (wb_snoop_lookup_i && sig_snoop_hit_i[thread]) begin
          signature_points.sample(thread_t'(thread), SignatureSnoopHit);
        end
        if (drain_c2 && sig_drain_hit_i[thread]) begin
          signature_points.sample(thread_t'(thread), SignatureDrainHit);
        end
      end
    end
  end

  // tag checks, the tag scrub and the retire operation
  localparam int unsigned CtrlCopy = LoadPorts;

  typedef logic [$bits(set_t)+$bits(way_t)-1:0] way_key_t;

  function automatic logic installs(set_t set, way_t way);
    return install_i.valid && install_i.tag_write && (install_i.set == set) &&
        (install_i.way == way);
  endfunction

  logic [CtrlAgents-1:0] agent_c2;
  logic [LoadPorts-1:0] steal_c2;
  logic tag_scrub_c2;

  // the tag scrub in flight, from its take to its done
  logic tag_scrub_busy;
  set_t tag_scrub_set;
  way_t tag_scrub_way;
  int tag_scrub_copy;
  logic tag_scrub_wrote;
  logic tag_scrub_absent;
  logic tag_scrub_installed;

  // the retire decision of the cycle before, for its aborts
  logic retire_decided_q;
  logic retire_lost_q;
  logic [NumThreads-1:0] retire_write_q;

  // whether the latest error report of a way was a tag report
  logic tag_reported[way_key_t];

  // the ways entered in the retired-way table
  logic retired_seen[way_key_t];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_c2 <= '0;
      steal_c2 <= '0;
      tag_scrub_c2 <= 1'b0;
      tag_scrub_busy = 1'b0;
      tag_scrub_set = '0;
      tag_scrub_way = '0;
      tag_scrub_copy = CtrlCopy;
      tag_scrub_wrote = 1'b0;
      tag_scrub_absent = 1'b0;
      tag_scrub_installed = 1'b0;
      retire_decided_q <= 1'b0;
      retire_lost_q <= 1'b0;
      retire_write_q <= '0;
      tag_reported.delete();
      retired_seen.delete();
    end else begin
      agent_c2 <= agent_lookup_i;
      steal_c2 <= tag_scrub_steal_i;
      tag_scrub_c2 <= tag_scrub_lookup_i;

      // tag errors met by a lookup; the tag scrub's own lookups are left out
      for (int port = 0; port < LoadPorts; port++) begin
        if (load_result_i[port].tag_error && !steal_c2[port]) begin
          tag_error_points.sample(port == 0 ? TagSourceLoad0 : TagSourceLoad1);
        end
      end
      if (ctrl_result_i.tag_error) begin
        if (agent_c2[AgentDrain]) tag_error_points.sample(TagSourceDrain);
        if (agent_c2[AgentFill]) tag_error_points.sample(TagSourceFill);
        if (agent_c2[AgentSnoop]) tag_error_points.sample(TagSourceSnoop);
      end

      // tag reports against the kept entry
      for (int source = ReportTag0; source <= ReportTagControl; source++) begin
        ecc_report_t report;
        logic queued_same;
        logic busy_same;
        report = ecc_report_i[source];
        queued_same = (report.set == tag_scrub_op_i.set) && (report.way == tag_scrub_op_i.way);
        busy_same = (report.set == tag_scrub_set) && (report.way == tag_scrub_way);
        if (report.valid && report.tag) begin
          if (tag_scrub_op_i.valid) begin
            tag_queue_points.sample(queued_same ? TagQueueMerged : TagQueueNotQueued);
          end else if (tag_scrub_busy) begin
            tag_queue_points.sample(busy_same ? TagQueueMerged : TagQueueNotQueued);
          end
        end
      end

      // a queued tag scrub that an install of its way drops before its take
      if (tag_scrub_op_i.valid && !tag_scrub_busy && !tag_scrub_take_i &&
          installs(tag_scrub_op_i.set, tag_scrub_op_i.way)) begin
        tag_scrub_points.sample(TagScrubDropped);
      end

      // tag scrub passes: the copy read, an invalid way, an install of the way
      if (tag_scrub_busy) begin
        for (int port = 0; port < LoadPorts; port++) begin
          if (tag_scrub_steal_i[port]) tag_scrub_copy = port;
          if (steal_c2[port] && !tag_scrub_present_i[port]) tag_scrub_absent = 1'b1;
        end
        if (tag_scrub_c2 && !tag_scrub_present_i[CtrlCopy]) tag_scrub_absent = 1'b1;
        if (tag_scrub_update_i.valid && tag_scrub_update_i.tag_write) tag_scrub_wrote = 1'b1;
        if (!tag_scrub_done_i && installs(tag_scrub_set, tag_scrub_way)) begin
          tag_scrub_installed = 1'b1;
        end
      end

      if (tag_scrub_done_i && tag_scrub_busy) begin
        if (tag_scrub_lost_i.valid) begin
          tag_scrub_points.sample(TagScrubLost);
        end else if (tag_scrub_wrote && tag_scrub_copy == 0) begin
          tag_scrub_points.sample(TagScrubLoad0Copy);
        end else if (tag_scrub_wrote && tag_scrub_copy == 1) begin
          tag_scrub_points.sample(TagScrubLoad1Copy);
        end else if (tag_scrub_wrote) begin
          tag_scrub_points.sample(TagScrubControlCopy);
        end else if (tag_scrub_installed) begin
          tag_scrub_points.sample(TagScrubCancelled);
        end else if (tag_scrub_absent) begin
          tag_scrub_points.sample(TagScrubWayInvalid);
        end
        tag_scrub_busy = 1'b0;
      end

      if (tag_scrub_take_i) begin
        tag_scrub_busy = 1'b1;
        tag_scrub_set = tag_scrub_op_i.set;
        tag_scrub_way = tag_scrub_op_i.way;
        tag_scrub_copy = CtrlCopy;
        tag_scrub_wrote = 1'b0;
        tag_scrub_absent = 1'b0;
        tag_scrub_installed = installs(tag_scrub_op_i.set, tag_scrub_op_i.way);
      end

      // retire decisions in C2: the state of the way, a refusal, a lost tag
      if (retire_enter_i) begin
        way_key_t key;
        key = {retire_set_i, retire_way_i};
        if (tag_reported.exists(key) && tag_reported[key]) begin
          retire_points.sample(RetireTagRecurs);
        end
        if (retire_probe_i.state == MesiI) begin
          retire_points.sample(RetireInvalidWay);
        end else if (retire_probe_i.state != MesiM) begin
          retire_points.sample(RetireCleanLine);
        end else if (retire_probe_i.write != '0) begin
          retire_points.sample(RetireWriteSetLine);
        end
      end

      if (retire_refused_i) begin
        retire_points.sample(retire_full_i ? RetireTableFull : RetireLastWay);
      end

      // a pass of the retire operation that neither enters nor refuses its way
      if (agent_c2[AgentScrub] && !tag_scrub_c2 && !retire_enter_i && !retire_refused_i) begin
        logic [NumThreads-1:0] draining;
        for (int thread = 0; thread < NumThreads; thread++) begin
          draining[thread] = tx_state_i[thread].draining;
        end
        if (retired_seen.exists({retire_set_i, retire_way_i})) begin
          retire_points.sample(RetireKnownWay);
        end else if ((retire_probe_i.write & draining) != '0 && !ctrl_result_i.tag_error) begin
          retire_points.sample(RetireDeferred);
        end else if (retire_probe_i.state == MesiM && ctrl_result_i.tag_error) begin
          retire_points.sample(RetireTagDemoted);
        end
      end

      if (retire_update_i.valid && !retire_enter_i) begin
        if (retire_fatal_i) begin
          tag_lost_points.sample(LostDirty);
        end else if (retire_probe_i.state == MesiM) begin
          tag_lost_points.sample(LostWriteSet);
        end else begin
          tag_lost_points.sample(LostClean);
        end
      end

      // the WriteBack of a dirty line, a cycle after the decision
      if (retire_push_valid_i) retire_points.sample(RetireDirtyLine);

      // R and W holders abort a cycle after the invalidation
      if (retire_decided_q) begin
        for (int thread = 0; thread < NumThreads; thread++) begin
          if (retire_abort_i[thread].valid) begin
            retire_abort_points.sample(retire_lost_q, retire_write_q[thread]);
          end
        end
      end

      retire_decided_q <= retire_update_i.valid;
      retire_lost_q <= !retire_enter_i;
      retire_write_q <= retire_probe_i.write;

      for (int source = 0; source < EccReporters; source++) begin
        way_key_t key;
        key = {ecc_report_i[source].set, ecc_report_i[source].way};
        if (ecc_report_i[source].valid) tag_reported[key] = ecc_report_i[source].tag;
      end
      if (retire_enter_i) begin
        tag_reported.delete({retire_set_i, retire_way_i});
        retired_seen[{retire_set_i, retire_way_i}] = 1'b1;
      end
    end
  end

  // retry holds, by the cause that ends them
  logic [NumThreads-1:0] hold_q;
  logic [NumThreads-1:0] abandon_q;
  logic predictor_q;
  int unsigned hold_cycles[NumThreads];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      abandon_q <= '0;
      predictor_q <= 1'b0;
      for (int thread = 0; thread < NumThreads; thread++) hold_cycles[thread] <= 0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (begin_hold_i[thread] && !hold_q[thread]) begin
          hold_points.sample(thread_t'(thread), HoldStarted);
        end
        if (!begin_hold_i[thread] && hold_q[thread]) begin
          if (interrupt_i[thread]) begin
            hold_points.sample(thread_t'(thread), HoldInterrupt);
          end else if (predictor_q && !mode_i.predictor) begin
            hold_points.sample(thread_t'(thread), HoldModeOff);
          end else if (abandon_q[thread]) begin
            hold_points.sample(thread_t'(thread), HoldAbandon);
          end else begin
            hold_points.sample(thread_t'(thread), HoldExpired);
            if (hold_cycles[thread] == int'(mode_i.hold_cap)) begin
              hold_points.sample(thread_t'(thread), HoldCapped);
            end
          end
        end
        hold_cycles[thread] <= begin_hold_i[thread] ? hold_cycles[thread] + 1 : 0;
      end
      hold_q <= begin_hold_i;
      abandon_q <= ack_i & ack_abandon_i;
      predictor_q <= mode_i.predictor;
    end
  end

  // The reset clears the flops above, so a hold cut by reset is seen from a copy kept
  // without reset.
  logic [NumThreads-1:0] hold_before_reset;

  always @(posedge clk_i) begin
    hold_before_reset <= rst_ni ? begin_hold_i : '0;
  end

  always @(negedge rst_ni) begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (hold_before_reset[thread] === 1'b1) begin
        hold_points.sample(thread_t'(thread), HoldReset);
      end
    end
  end

endmodule

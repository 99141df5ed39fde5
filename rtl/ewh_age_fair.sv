module ewh_age_fair
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumThreads = Threads
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input core_id_t   core_id_i,
    input timestamp_t time_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the refusal budget is used here
    input mode_cfg_t  mode_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic         [NumThreads-1:0] tx_begin_i,
    input logic         [NumThreads-1:0] tx_commit_i,
    input logic         [NumThreads-1:0] tx_abort_i,
    input abort_cause_e [NumThreads-1:0] tx_abort_cause_i,
    input logic         [NumThreads-1:0] tx_ack_abandon_i,

    output age_t [NumThreads-1:0]                      tx_age_o,
    output logic                                       thread0_older_o,
    output logic [NumThreads-1:0][AbortCountWidth-1:0] consecutive_aborts_o,

    input  refuse_query_t [TrackerPorts-1:0] refuse_query_i,
    output logic          [TrackerPorts-1:0] refuse_allowed_o,
    input  logic          [TrackerPorts-1:0] refuse_take_i,
    // verilator lint_off UNUSEDSIGNAL
    // a snoop's requester is remote, whatever its flag
    input  logic          [TrackerPorts-1:0] refuse_tx_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [  NumThreads-1:0] snoop_refused_by_i,
    input  refuse_query_t [TrackerPorts-1:0] refuse_release_i
);

  localparam int unsigned Entries = Cfg.TrackerEntries;
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned RankWidth = $clog2(TrackerPorts + 1);

  typedef logic [AbortCountWidth-1:0] abort_count_t;
  typedef logic [BudgetWidth-1:0] elapsed_t;
  typedef logic [EntryWidth-1:0] entry_t;

  // a refusal is tracked per requester and line
  typedef struct packed {
    core_id_t   core;
    thread_t    thread;
    line_addr_t line;
  } tracker_key_t;

  // verilator lint_off UNUSEDSIGNAL
  // the requester timestamp and the holder are not part of the key
  function automatic tracker_key_t key_of(refuse_query_t query);
    tracker_key_t key;
    key.core   = query.requester.core;
    key.thread = query.requester.thread;
    key.line   = query.line;
    return key;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // begin timestamps
  timestamp_t [NumThreads-1:0] stamp_q;
  logic [NumThreads-1:0] keep_stamp_q;
  abort_count_t [NumThreads-1:0] abort_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
      keep_stamp_q <= '0;
      abort_run_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (tx_begin_i[thread] && !keep_stamp_q[thread]) begin
          stamp_q[thread] <= time_i;
        end

        if (tx_commit_i[thread]) begin
          keep_stamp_q[thread] <= 1'b0;
        end else if (tx_abort_i[thread]) begin
          keep_stamp_q[thread] <= tx_abort_cause_i[thread] == CauseConflict;
        end else if (tx_ack_abandon_i[thread]) begin
          keep_stamp_q[thread] <= 1'b0;
        end

        if (tx_commit_i[thread]) begin
          abort_run_q[thread] <= '0;
        end else if (tx_abort_i[thread] && (abort_run_q[thread] != '1)) begin
          abort_run_q[thread] <= abort_run_q[thread] + abort_count_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      tx_age_o[thread].timestamp = stamp_q[thread];
      tx_age_o[thread].core = core_id_i;
      tx_age_o[thread].thread = thread_t'(thread);
    end
  end

  assign consecutive_aborts_o = abort_run_q;

  // Age order of the two threads, registered for the C2 decisions of the load pipes, the
  // drain and the fill path. An age changes only at an outer BEGIN, and no access of that
  // transaction reaches a decision within two cycles of it, so the order is current there.
  logic thread0_older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thread0_older_q <= 1'b1;
    end else begin
      thread0_older_q <= age_older(tx_age_o[0], tx_age_o[1]);
    end
  end

  assign thread0_older_o = thread0_older_q;

  if (NumThreads != 2) begin : g_thread_check
    $error("the age order is kept for exactly two threads");
  end

  // refusal tracker
  logic [Entries-1:0] entry_valid_q;
  tracker_key_t [Entries-1:0] entry_key_q;
  logic [Entries-1:0][NumThreads-1:0] entry_holder_q;
  elapsed_t [Entries-1:0] entry_elapsed_q;

  // queries of the last cycle, decided in this one
  logic [TrackerPorts-1:0] stage_valid_q;
  tracker_key_t [TrackerPorts-1:0] stage_key_q;
  thread_t [TrackerPorts-1:0] stage_holder_q;
  logic [TrackerPorts-1:0][Entries-1:0] stage_hit_q;
  logic [TrackerPorts-1:0] stage_in_budget_q;
  logic [TrackerPorts-1:0] stage_granted_q;
  logic [TrackerPorts-1:0][Entries-1:0] stage_reserved_q;

  // The snoop unit takes one cycle after its decision. Its candidate entry stays reserved for
  // that cycle, and a query of its key inherits it while the entry is not yet valid.
  logic late_valid_q;
  logic [Entries-1:0] late_entry_q;
  logic late_live_q;
  tracker_key_t late_key_q;

  // key compares
  tracker_key_t [TrackerPorts-1:0] query_key;
  logic [TrackerPorts-1:0][Entries-1:0] query_match;
  logic [TrackerPorts-1:0][TrackerPorts-1:0] query_same;
  logic [TrackerPorts-1:0][TrackerPorts-1:0] query_follows;
  logic [TrackerPorts-1:0] query_follows_late;
  logic [TrackerPorts-1:0][Entries-1:0] release_match;

  always_comb begin
    for (int port = 0; port < TrackerPorts; port++) begin
      query_key[port] = key_of(refuse_query_i[port]);
    end
    for (int port = 0; port < TrackerPorts; port++) begin
      for (int entry = 0; entry < Entries; entry++) begin
        query_match[port][entry] = entry_valid_q[entry] && (entry_key_q[entry] == query_key[port]);
        release_match[port][entry] = entry_valid_q[entry] && refuse_release_i[port].valid &&
            (entry_key_q[entry] == key_of(refuse_release_i[port]));
      end
      for (int other = 0; other < TrackerPorts; other++) begin
        query_same[port][other] = query_key[port] == query_key[other];
        query_follows[port][other] = stage_granted_q[other] &&
            (stage_key_q[other] == query_key[port]);
      end
      query_follows_late[port] = late_valid_q && !late_live_q && (late_key_q == query_key[port]);
    end
  end

  // budget left one cycle ahead, for the decision in the next cycle
  logic [Entries-1:0] entry_open;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      entry_open[entry] = ({1'b0, entry_elapsed_q[entry]} + (BudgetWidth + 1)'(1)) <
          {1'b0, mode_i.budget};
    end
  end

  // new keys: one entry per key, ranked over the entries neither valid nor reserved
  logic [TrackerPorts-1:0] query_hit;
  logic [TrackerPorts-1:0] query_inherits;
  logic [TrackerPorts-1:0] query_leader;
  logic [TrackerPorts-1:0] query_new;
  logic [TrackerPorts-1:0][RankWidth-1:0] query_rank;
  logic [Entries-1:0] reserved;
  logic [Entries-1:0] available;
  logic [Entries-1:0][RankWidth-1:0] free_rank;
  logic [RankWidth-1:0] free_count;
  logic [TrackerPorts-1:0][Entries-1:0] leader_entry;
  logic [TrackerPorts-1:0][Entries-1:0] group_entry;
  logic [TrackerPorts-1:0][Entries-1:0] pending_entry;

  always_comb begin
    reserved = '0;
    for (int port = 0; port < TrackerPorts; port++) begin
      reserved = reserved | stage_reserved_q[port];
    end
    reserved  = reserved | late_entry_q;
    available = ~entry_valid_q & ~reserved;

    // a key still reserved from the last cycle keeps that entry, whether or not it was taken
    for (int port = 0; port < TrackerPorts; port++) begin
      pending_entry[port] = '0;
      for (int other = 0; other < TrackerPorts; other++) begin
        if (query_follows[port][other]) begin
          pending_entry[port] = pending_entry[port] | stage_reserved_q[other];
        end
      end
      if (query_follows_late[port]) begin
        pending_entry[port] = pending_entry[port] | late_entry_q;
      end
      query_inherits[port] = pending_entry[port] != '0;
    end

    for (int port = 0; port < TrackerPorts; port++) begin
      query_hit[port] = |query_match[port];
      query_leader[port] = 1'b1;
      for (int other = 0; other < port; other++) begin
        if (refuse_query_i[other].valid && query_same[port][other]) begin
          query_leader[port] = 1'b0;
        end
      end
      query_new[port] = refuse_query_i[port].valid && !query_hit[port] && !query_inherits[port] &&
          query_leader[port];
    end

    for (int port = 0; port < TrackerPorts; port++) begin
      query_rank[port] = '0;
      for (int other = 0; other < port; other++) begin
        query_rank[port] = query_rank[port] + RankWidth'(query_new[other]);
      end
    end

    free_count = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      free_rank[entry] = free_count;
      if (available[entry] && (free_count != RankWidth'(TrackerPorts))) begin
        free_count = free_count + RankWidth'(1);
      end
    end

    for (int port = 0; port < TrackerPorts; port++) begin
      for (int entry = 0; entry < Entries; entry++) begin
        leader_entry[port][entry] = query_new[port] && available[entry] &&
            (free_rank[entry] == query_rank[port]);
      end
    end

    // a port that follows a leader with the same key shares its entry
    for (int port = 0; port < TrackerPorts; port++) begin
      group_entry[port] = '0;
      for (int other = 0; other <= port; other++) begin
        if (query_same[port][other]) begin
          group_entry[port] = group_entry[port] | leader_entry[other];
        end
      end
      if (query_inherits[port]) begin
        group_entry[port] = pending_entry[port];
      end
      if (!refuse_query_i[port].valid || query_hit[port]) begin
        group_entry[port] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_hit_q <= '0;
      stage_in_budget_q <= '0;
      stage_granted_q <= '0;
      stage_reserved_q <= '0;
    end else begin
      for (int port = 0; port < TrackerPorts; port++) begin
        stage_valid_q[port] <= refuse_query_i[port].valid;
        stage_hit_q[port] <= refuse_query_i[port].valid ? query_match[port] : '0;
        stage_in_budget_q[port] <= |(query_match[port] & entry_open);
        stage_granted_q[port] <= group_entry[port] != '0;
        stage_reserved_q[port] <= group_entry[port];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < TrackerPorts; port++) begin
      stage_key_q[port] <= query_key[port];
      stage_holder_q[port] <= refuse_query_i[port].holder;
    end
  end

  // Answer from the staged compares and the live valid bits. An entry freed since the query
  // answers no, and a reserved entry is either still free or was taken for this key last cycle.
  logic [TrackerPorts-1:0] hit_live;

  always_comb begin
    for (int port = 0; port < TrackerPorts; port++) begin
      hit_live[port] = |(stage_hit_q[port] & entry_valid_q);
      refuse_allowed_o[port] = stage_valid_q[port] &&
          ((hit_live[port] && stage_in_budget_q[port]) || stage_granted_q[port]);
    end
  end

  // entry each taking port refuses through
  logic [TrackerPorts-1:0][Entries-1:0] candidate_entry;
  logic [TrackerPorts-1:0][Entries-1:0] take_entry;
  logic late_dropped;

  always_comb begin
    for (int port = 0; port < TrackerPorts; port++) begin
      if (hit_live[port]) begin
        candidate_entry[port] = stage_hit_q[port];
      end else begin
        candidate_entry[port] = stage_reserved_q[port];
      end
      take_entry[port] = refuse_take_i[port] ? candidate_entry[port] : '0;
    end

    // a late take whose entry was valid at the decision and has been freed since is dropped
    late_dropped = late_live_q && ((late_entry_q & entry_valid_q) == '0);
    take_entry[TrackerSnoop] = (refuse_take_i[TrackerSnoop] && !late_dropped) ? late_entry_q : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q <= 1'b0;
      late_entry_q <= '0;
      late_live_q  <= 1'b0;
    end else begin
      late_valid_q <= refuse_allowed_o[TrackerSnoop];
      late_entry_q <= refuse_allowed_o[TrackerSnoop] ? candidate_entry[TrackerSnoop] : '0;
      late_live_q  <= |(candidate_entry[TrackerSnoop] & entry_valid_q);
    end
  end

  always_ff @(posedge clk_i) begin
    late_key_q <= stage_key_q[TrackerSnoop];
  end

  // entry update
  logic [Entries-1:0] entry_release;
  logic [Entries-1:0] entry_allocate;
  logic [Entries-1:0] entry_allocate_late;
  logic [Entries-1:0][NumThreads-1:0] entry_refused_by;
  logic [Entries-1:0] entry_plain_take;
  tracker_key_t [Entries-1:0] entry_new_key;

  always_comb begin
    entry_release = '0;
    entry_refused_by = '0;
    entry_plain_take = '0;
    entry_new_key = entry_key_q;
    for (int entry = 0; entry < Entries; entry++) begin
      for (int port = 0; port < TrackerPorts; port++) begin
        if (release_match[port][entry]) begin
          entry_release[entry] = 1'b1;
        end
        if (take_entry[port][entry]) begin
          if (port == TrackerSnoop) begin
            entry_refused_by[entry] = entry_refused_by[entry] | snoop_refused_by_i;
            entry_new_key[entry] = late_key_q;
            entry_plain_take[entry] = 1'b1;
          end else begin
            entry_refused_by[entry][stage_holder_q[port]] = 1'b1;
            entry_new_key[entry] = stage_key_q[port];
            entry_plain_take[entry] = entry_plain_take[entry] || !refuse_tx_i[port];
          end
        end
      end
    end
    for (int entry = 0; entry < Entries; entry++) begin
      entry_allocate[entry] = (entry_refused_by[entry] != '0) && !entry_valid_q[entry];
      entry_allocate_late[entry] = entry_allocate[entry] && take_entry[TrackerSnoop][entry];
    end
  end

  // a holder's commit lets go of its refusals, an abort never does
  logic [Entries-1:0][NumThreads-1:0] entry_holder_next;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      entry_holder_next[entry] = (entry_valid_q[entry] ? entry_holder_q[entry] : '0) |
          entry_refused_by[entry];
      entry_holder_next[entry] = entry_holder_next[entry] & ~tx_commit_i;
    end
  end

  // An entry whose every take was by a transactional access of this core is freed by the
  // abort of its requester's thread. The abort is registered to keep it off the entry
  // update, and no access of the thread's next transaction is decided in that cycle.
  logic [NumThreads-1:0] requester_abort_q;
  logic [Entries-1:0] entry_tx_q;
  logic [Entries-1:0] entry_tx_next;
  logic [Entries-1:0] entry_requester_abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requester_abort_q <= '0;
    end else begin
      requester_abort_q <= tx_abort_i;
    end
  end

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      entry_tx_next[entry] = (!entry_valid_q[entry] || entry_tx_q[entry]) &&
          !entry_plain_take[entry];
      entry_requester_abort[entry] = entry_tx_next[entry] &&
          requester_abort_q[entry_new_key[entry].thread];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q   <= '0;
      entry_holder_q  <= '0;
      entry_tx_q      <= '0;
      entry_elapsed_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (entry_release[entry] || (entry_holder_next[entry] == '0) ||
            entry_requester_abort[entry]) begin
          entry_valid_q[entry]  <= 1'b0;
          entry_holder_q[entry] <= '0;
          entry_tx_q[entry]     <= 1'b0;
        end else if (entry_allocate[entry] || entry_valid_q[entry]) begin
          entry_valid_q[entry]  <= 1'b1;
          entry_holder_q[entry] <= entry_holder_next[entry];
          entry_tx_q[entry]     <= entry_tx_next[entry];
        end

        // a snoop's refusal was decided a cycle before its take
        if (entry_allocate_late[entry]) begin
          entry_elapsed_q[entry] <= elapsed_t'(2);
        end else if (entry_allocate[entry]) begin
          entry_elapsed_q[entry] <= elapsed_t'(1);
        end else if (entry_valid_q[entry] && (entry_elapsed_q[entry] != '1)) begin
          entry_elapsed_q[entry] <= entry_elapsed_q[entry] + elapsed_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_allocate[entry]) begin
        entry_key_q[entry] <= entry_new_key[entry];
      end
    end
  end

`ifndef SYNTHESIS
  // contract: a take follows an allowed answer, and the answer matches the tracker contents
  logic [TrackerPorts-1:0] has_entry;
  logic [TrackerPorts-1:0] entry_in_budget;

  always_comb begin
    for (int port = 0; port < TrackerPorts; port++) begin
      has_entry[port] = 1'b0;
      entry_in_budget[port] = 1'b0;
      for (int entry = 0; entry < Entries; entry++) begin
        if (entry_valid_q[entry] && (entry_key_q[entry] == stage_key_q[port])) begin
          has_entry[port] = 1'b1;
          entry_in_budget[port] = entry_elapsed_q[entry] < mode_i.budget;
        end
      end
    end
  end

  // key of each port's take, the snoop's from the kept entry
  tracker_key_t [TrackerPorts-1:0] take_key;

  always_comb begin
    take_key = stage_key_q;
    take_key[TrackerSnoop] = late_key_q;
  end

  // a snoop can be refused by both threads, and names them beside its take
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refuse_take_i[TrackerSnoop] |-> (snoop_refused_by_i != '0));

  // the snoop takes in the cycle after an allowed answer, through the entry kept for it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refuse_take_i[TrackerSnoop] |-> late_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(late_entry_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_valid_q == (late_entry_q != '0));
  for (genvar entry = 0; entry < Entries; entry++) begin : g_late_entry
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        late_entry_q[entry] && entry_valid_q[entry] |-> entry_key_q[entry] == late_key_q);
  end

  // a following query of the kept key finds the entry or inherits it
  for (genvar port = 0; port < TrackerPorts; port++) begin : g_late_follow
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        refuse_query_i[port].valid && late_valid_q && !late_live_q &&
        (query_key[port] == late_key_q) |->
        query_hit[port] || (group_entry[port] == late_entry_q));
  end

  for (genvar port = 0; port < TrackerPorts; port++) begin : g_port_assert
    if (port != TrackerSnoop) begin : g_now
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          refuse_take_i[port] |-> refuse_allowed_o[port]);
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        refuse_allowed_o[port] |-> stage_valid_q[port]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        refuse_allowed_o[port] && has_entry[port] |-> entry_in_budget[port]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        refuse_allowed_o[port] && !has_entry[port] |->
        stage_granted_q[port] && ((stage_reserved_q[port] & entry_valid_q) == '0));
    for (genvar entry = 0; entry < Entries; entry++) begin : g_reserved
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          stage_valid_q[port] && stage_reserved_q[port][entry] && entry_valid_q[entry] |->
          (entry_key_q[entry] == stage_key_q[port]) &&
          (entry_elapsed_q[entry] inside {elapsed_t'(1), elapsed_t'(2)}));
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(stage_reserved_q[port]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(stage_hit_q[port]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take_entry[port]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage_granted_q[port] == (stage_reserved_q[port] != '0));
    for (genvar other = 0; other < TrackerPorts; other++) begin : g_share
      // one entry per key among the reservations of a cycle
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          stage_granted_q[port] && stage_granted_q[other] |->
          ((stage_key_q[port] == stage_key_q[other]) ==
           (stage_reserved_q[port] == stage_reserved_q[other])));
      // every port that takes one entry in a cycle has its key
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ((take_entry[port] & take_entry[other]) != '0) |-> (take_key[port] == take_key[other]));
    end
  end

  // no entry of a local transactional requester outlives its thread's abort by two cycles
  logic [NumThreads-1:0] tx_entry_held;

  always_comb begin
    tx_entry_held = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid_q[entry] && entry_tx_q[entry]) begin
        tx_entry_held[entry_key_q[entry].thread] = 1'b1;
      end
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tx_abort_i[thread] |=> ##1 !tx_entry_held[thread]);
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid_q[entry] |-> (entry_holder_q[entry] != '0));
    // a remote requester's entry is never taken as transactional
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        take_entry[TrackerSnoop][entry] |=> !entry_tx_q[entry]);
    for (genvar other = entry + 1; other < Entries; other++) begin : g_unique
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(entry_valid_q[entry] && entry_valid_q[other] &&
            (entry_key_q[entry] == entry_key_q[other])));
    end
  end

  int unsigned allocations;
  int unsigned occupied;

  assign allocations = $countones(entry_allocate);
  assign occupied = $countones(entry_valid_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) allocations <= TrackerPorts);
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupied <= Entries);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_allocate & entry_valid_q) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_allocate & ~reserved) == '0);
`endif

endmodule

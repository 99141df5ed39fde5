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

    output age_t [NumThreads-1:0]                      tx_age_o,
    output logic [NumThreads-1:0][AbortCountWidth-1:0] consecutive_aborts_o,

    input  refuse_query_t [TrackerPorts-1:0] refuse_query_i,
    output logic          [TrackerPorts-1:0] refuse_allowed_o,
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [TrackerPorts-1:0] refuse_take_i,
    // verilator lint_on UNUSEDSIGNAL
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

  // refusal tracker
  logic [Entries-1:0] entry_valid_q;
  tracker_key_t [Entries-1:0] entry_key_q;
  logic [Entries-1:0][NumThreads-1:0] entry_holder_q;
  elapsed_t [Entries-1:0] entry_elapsed_q;

  logic [TrackerPorts-1:0][Entries-1:0] query_match;
  logic [TrackerPorts-1:0][Entries-1:0] release_match;
  logic [TrackerPorts-1:0] query_hit;
  logic [TrackerPorts-1:0] query_shared;
  logic [TrackerPorts-1:0] query_new;
  logic [TrackerPorts-1:0] query_granted;
  logic [TrackerPorts-1:0] query_in_budget;
  logic [TrackerPorts-1:0][Entries-1:0] query_entry;
  logic [TrackerPorts-1:0][TrackerPorts-1:0] query_same;

  // key compares do not depend on the query valid bits, which come late
  always_comb begin
    for (int port = 0; port < TrackerPorts; port++) begin
      for (int entry = 0; entry < Entries; entry++) begin
        query_match[port][entry] = entry_valid_q[entry] &&
            (entry_key_q[entry] == key_of(refuse_query_i[port]));
        release_match[port][entry] = entry_valid_q[entry] && refuse_release_i[port].valid &&
            (entry_key_q[entry] == key_of(refuse_release_i[port]));
      end
      for (int other = 0; other < TrackerPorts; other++) begin
        query_same[port][other] = key_of(refuse_query_i[port]) == key_of(refuse_query_i[other]);
      end
    end
  end

  // budget left on each hit entry
  always_comb begin
    for (int port = 0; port < TrackerPorts; port++) begin
      query_hit[port] = |query_match[port];
      query_in_budget[port] = 1'b0;
      for (int entry = 0; entry < Entries; entry++) begin
        if (query_match[port][entry] && (entry_elapsed_q[entry] < mode_i.budget)) begin
          query_in_budget[port] = 1'b1;
        end
      end
    end
  end

  // a new key that an earlier port also queries in this cycle shares that port's entry
  logic [TrackerPorts-1:0][RankWidth-1:0] query_rank;
  logic [Entries-1:0][RankWidth-1:0] free_rank;
  logic [RankWidth-1:0] free_count;
  logic [TrackerPorts-1:0] query_first;

  always_comb begin
    for (int port = 0; port < TrackerPorts; port++) begin
      query_shared[port] = 1'b0;
      for (int other = 0; other < port; other++) begin
        if (refuse_query_i[other].valid && query_same[port][other]) begin
          query_shared[port] = 1'b1;
        end
      end
      query_new[port] = refuse_query_i[port].valid && !query_hit[port] && !query_shared[port];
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
      if (!entry_valid_q[entry] && (free_count != RankWidth'(TrackerPorts))) begin
        free_count = free_count + RankWidth'(1);
      end
    end

    for (int port = 0; port < TrackerPorts; port++) begin
      query_granted[port] = 1'b0;
      for (int entry = 0; entry < Entries; entry++) begin
        query_entry[port][entry] = query_new[port] && !entry_valid_q[entry] &&
            (free_rank[entry] == query_rank[port]);
        query_granted[port] = query_granted[port] | query_entry[port][entry];
      end
    end

    for (int port = 0; port < TrackerPorts; port++) begin
      query_first[port] = query_granted[port];
      for (int other = port - 1; other >= 0; other--) begin
        if (refuse_query_i[other].valid && query_same[port][other] && !query_shared[other]) begin
          query_first[port] = query_hit[other] ? query_in_budget[other] : query_granted[other];
        end
      end
    end
  end

  // a query that finds neither its entry nor a free one is answered as budget spent
  always_comb begin
    for (int port = 0; port < TrackerPorts; port++) begin
      if (query_hit[port]) begin
        refuse_allowed_o[port] = refuse_query_i[port].valid && query_in_budget[port];
      end else if (query_shared[port]) begin
        refuse_allowed_o[port] = refuse_query_i[port].valid && query_first[port];
      end else begin
        refuse_allowed_o[port] = query_granted[port];
      end
    end
  end

  // entry update
  logic [Entries-1:0] entry_release;
  logic [Entries-1:0] entry_allocate;
  logic [Entries-1:0][NumThreads-1:0] entry_refused_by;
  tracker_key_t [Entries-1:0] entry_new_key;

  always_comb begin
    entry_release = '0;
    entry_allocate = '0;
    entry_refused_by = '0;
    entry_new_key = entry_key_q;
    for (int entry = 0; entry < Entries; entry++) begin
      for (int port = 0; port < TrackerPorts; port++) begin
        if (release_match[port][entry]) begin
          entry_release[entry] = 1'b1;
        end
        if (refuse_allowed_o[port] && query_match[port][entry]) begin
          entry_refused_by[entry][refuse_query_i[port].holder] = 1'b1;
        end
        if (query_entry[port][entry]) begin
          entry_allocate[entry] = 1'b1;
          entry_new_key[entry] = key_of(refuse_query_i[port]);
          entry_refused_by[entry][refuse_query_i[port].holder] = 1'b1;
        end
      end
    end

    // holders of a key that was allocated in this cycle by an earlier port
    for (int port = 0; port < TrackerPorts; port++) begin
      for (int other = 0; other < port; other++) begin
        if (query_shared[port] && refuse_allowed_o[port] && refuse_query_i[other].valid &&
            query_same[port][other]) begin
          for (int entry = 0; entry < Entries; entry++) begin
            if (query_entry[other][entry]) begin
              entry_refused_by[entry][refuse_query_i[port].holder] = 1'b1;
            end
          end
        end
      end
    end
  end

  // a holder's commit lets go of its refusals, an abort never does
  logic [Entries-1:0][NumThreads-1:0] entry_holder_next;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      entry_holder_next[entry] = (entry_allocate[entry] ? '0 : entry_holder_q[entry]) |
          entry_refused_by[entry];
      entry_holder_next[entry] = entry_holder_next[entry] & ~tx_commit_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q   <= '0;
      entry_holder_q  <= '0;
      entry_elapsed_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (entry_release[entry] || (entry_holder_next[entry] == '0)) begin
          entry_valid_q[entry]  <= 1'b0;
          entry_holder_q[entry] <= '0;
        end else if (entry_allocate[entry] || entry_valid_q[entry]) begin
          entry_valid_q[entry]  <= 1'b1;
          entry_holder_q[entry] <= entry_holder_next[entry];
        end

        if (entry_allocate[entry]) begin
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
  for (genvar port = 0; port < TrackerPorts; port++) begin : g_port_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(query_entry[port]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(query_match[port]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        refuse_allowed_o[port] |-> refuse_query_i[port].valid);
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid_q[entry] |-> (entry_holder_q[entry] != '0));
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
`endif

endmodule

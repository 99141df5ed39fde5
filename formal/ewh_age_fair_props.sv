module ewh_age_fair_props
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumThreads = Threads,
    localparam int unsigned Entries = Cfg.TrackerEntries,
    localparam int unsigned KeyWidth = CoreIdWidth + ThreadWidth + LineAddrWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // the requester and line that the properties follow
    input core_id_t   select_core_i,
    input thread_t    select_thread_i,
    input line_addr_t select_line_i,

    input logic          [ BudgetWidth-1:0] budget_i,
    input logic          [  NumThreads-1:0] tx_commit_i,
    input logic          [  NumThreads-1:0] tx_abort_i,
    input refuse_query_t [TrackerPorts-1:0] refuse_query_i,
    input logic          [TrackerPorts-1:0] refuse_allowed_i,
    input logic          [TrackerPorts-1:0] refuse_take_i,
    input logic          [TrackerPorts-1:0] refuse_tx_i,
    input logic          [  NumThreads-1:0] snoop_refused_by_i,
    input refuse_query_t [TrackerPorts-1:0] refuse_release_i,

    // tracker contents
    input logic [   Entries-1:0]                  entry_valid_i,
    input logic [   Entries-1:0][   KeyWidth-1:0] entry_key_i,
    input logic [   Entries-1:0][BudgetWidth-1:0] entry_elapsed_i,
    input logic [   Entries-1:0][ NumThreads-1:0] entry_holder_i,
    input logic [   Entries-1:0]                  entry_tx_i,
    input logic [NumThreads-1:0]                  requester_abort_i,

    // staged queries
    input logic    [TrackerPorts-1:0]               stage_valid_i,
    input logic    [TrackerPorts-1:0][KeyWidth-1:0] stage_key_i,
    input thread_t [TrackerPorts-1:0]               stage_holder_i,
    input logic    [TrackerPorts-1:0][ Entries-1:0] stage_hit_i,
    input logic    [TrackerPorts-1:0]               stage_in_budget_i,
    input logic    [TrackerPorts-1:0]               stage_granted_i,
    input logic    [TrackerPorts-1:0][ Entries-1:0] stage_reserved_i,

    // entry kept for the snoop unit's take one cycle after its decision
    input logic                late_valid_i,
    input logic [Entries-1:0]  late_entry_i,
    input logic                late_live_i,
    input logic [KeyWidth-1:0] late_key_i
);

  typedef logic [NumThreads-1:0] threads_t;
  typedef logic [BudgetWidth-1:0] elapsed_t;
  typedef logic [KeyWidth-1:0] key_t;

  key_t select_key;

  assign select_key = {select_core_i, select_thread_i, select_line_i};

  // verilator lint_off UNUSEDSIGNAL
  // the requester timestamp, the holder and the valid bit are not part of the key
  function automatic key_t key_of(refuse_query_t query);
    return {query.requester.core, query.requester.thread, query.line};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic at_most_one(logic [Entries-1:0] value);
    return (value & (value - 1'b1)) == '0;
  endfunction

  // queries of the last cycle, which the takes of this cycle refer to
  logic    [TrackerPorts-1:0] asked_q;
  key_t    [TrackerPorts-1:0] asked_key_q;
  thread_t [TrackerPorts-1:0] asked_holder_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q <= '0;
      asked_key_q <= '0;
      asked_holder_q <= '0;
    end else begin
      for (int port = 0; port < TrackerPorts; port++) begin
        asked_q[port] <= refuse_query_i[port].valid;
        asked_key_q[port] <= key_of(refuse_query_i[port]);
        asked_holder_q[port] <= refuse_query_i[port].holder;
      end
    end
  end

  // The snoop unit takes one cycle after its decision, for the query of two cycles before.
  logic snoop_asked_q;
  key_t snoop_key_q;
  logic snoop_allowed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_asked_q <= 1'b0;
      snoop_key_q <= '0;
      snoop_allowed_q <= 1'b0;
    end else begin
      snoop_asked_q <= asked_q[TrackerSnoop];
      snoop_key_q <= asked_key_q[TrackerSnoop];
      snoop_allowed_q <= refuse_allowed_i[TrackerSnoop];
    end
  end

  // refusals and final answers of the selected requester in this cycle
  logic     tracked_q;
  logic     tracked_d_q;
  elapsed_t elapsed_q;
  elapsed_t elapsed_d_q;
  logic     refused;
  logic     snoop_refused;
  logic     snoop_counted;
  logic     refused_plain;
  threads_t refused_by;
  logic     released;

  // A snoop refusal decided in the cycle that freed the requester's entry is not recorded.
  assign snoop_refused = refuse_take_i[TrackerSnoop] && (snoop_key_q == select_key);
  assign snoop_counted = snoop_refused && (tracked_q || !tracked_d_q);

  logic refused_now;

  always_comb begin
    refused_now = 1'b0;
    for (int port = 0; port < TrackerPorts; port++) begin
      if (port != TrackerSnoop && refuse_take_i[port] && (asked_key_q[port] == select_key)) begin
        refused_now = 1'b1;
      end
    end
  end

  always_comb begin
    refused = snoop_counted;
    refused_plain = snoop_counted;
    refused_by = snoop_counted ? snoop_refused_by_i : '0;
    released = 1'b0;
    for (int port = 0; port < TrackerPorts; port++) begin
      if (port != TrackerSnoop && refuse_take_i[port] && (asked_key_q[port] == select_key)) begin
        refused = 1'b1;
        refused_by[asked_holder_q[port]] = 1'b1;
        refused_plain = refused_plain || !refuse_tx_i[port];
      end
      if (refuse_release_i[port].valid && (key_of(refuse_release_i[port]) == select_key)) begin
        released = 1'b1;
      end
    end
  end

  // reference entry: starts at the first refusal, ends at the final answer, when every
  // holder that refused has committed, or in the cycle after the abort of the requester's
  // thread when every refusal was of a transactional access of a local requester
  threads_t holders_q;
  threads_t holders_next;
  logic     local_tx_q;
  logic     local_tx_next;
  logic     requester_abort_q;
  logic     dropped;

  assign holders_next = ((tracked_q ? holders_q : '0) | refused_by) & ~tx_commit_i;
  assign local_tx_next = (!tracked_q || local_tx_q) && !refused_plain;
  assign dropped = local_tx_next && requester_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      tracked_d_q <= 1'b0;
      elapsed_q <= '0;
      elapsed_d_q <= '0;
      holders_q <= '0;
      local_tx_q <= 1'b0;
      requester_abort_q <= 1'b0;
    end else begin
      if (tracked_q) begin
        tracked_q <= !released && (holders_next != '0) && !dropped;
        if (elapsed_q != '1) begin
          elapsed_q <= elapsed_q + elapsed_t'(1);
        end
      end else begin
        tracked_q <= refused && (holders_next != '0) && !dropped;
        elapsed_q <= snoop_counted ? elapsed_t'(2) : elapsed_t'(1);
      end
      holders_q <= holders_next;
      tracked_d_q <= tracked_q;
      elapsed_d_q <= elapsed_q;
      local_tx_q <= local_tx_next;
      requester_abort_q <= tx_abort_i[select_thread_i];
    end
  end

  // entries of the tracker that hold the selected requester
  logic        [Entries-1:0] holds;
  int unsigned               held_count;
  int unsigned               occupied;

  always_comb begin
    held_count = 0;
    occupied   = 0;
    for (int entry = 0; entry < Entries; entry++) begin
      holds[entry] = entry_valid_i[entry] && (entry_key_i[entry] == select_key);
      held_count   = held_count + int'(holds[entry]);
      occupied     = occupied + int'(entry_valid_i[entry]);
    end
  end

  // budget within the register's range, and a take only where the answer allowed it
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   (budget_i >= elapsed_t'(Cfg.BudgetMin)) && (budget_i <= elapsed_t'(Cfg.BudgetMax)));
  for (genvar port = 0; port < TrackerPorts; port++) begin : g_take
    if (port == TrackerSnoop) begin : g_late
      assume property (@(posedge clk_i) disable iff (!rst_ni)
                       !refuse_take_i[port] || snoop_allowed_q);
    end else begin : g_now
      assume property (@(posedge clk_i) disable iff (!rst_ni)
                       !refuse_take_i[port] || refuse_allowed_i[port]);
    end
  end
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !refuse_take_i[TrackerSnoop] || (snoop_refused_by_i != '0));

  // an answer is given only to a query of the last cycle
  for (genvar port = 0; port < TrackerPorts; port++) begin : g_valid
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !refuse_allowed_i[port] || asked_q[port]);
  end

  // never refused once budget cycles have passed since the first refusal, the snoop unit's
  // refusal counted at its decision
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(refused_now && tracked_q && (elapsed_q >= budget_i)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(snoop_refused && tracked_d_q && (elapsed_d_q >= budget_i)));

  // a first refusal needs a free entry, else the query is answered as budget spent
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(refused && (held_count == 0) && (occupied == Entries)));

  // a followed requester holds exactly one of the entries, so at most Entries are followed,
  // and its entry is freed only at its final answer, its holders' commits or the abort of a
  // local transactional requester, never at a holder's abort
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_count == int'(tracked_q));

  // implementation invariants that close the induction
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   requester_abort_i[select_thread_i] == requester_abort_q);
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !holds[entry] || (entry_elapsed_i[entry] == elapsed_q));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !holds[entry] || (entry_holder_i[entry] == holders_q));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !holds[entry] || (entry_tx_i[entry] == local_tx_q));
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_unique
    for (genvar other = entry + 1; other < Entries; other++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(entry_valid_i[entry] && entry_valid_i[other] &&
                         (entry_key_i[entry] == entry_key_i[other])));
    end
  end

  for (genvar port = 0; port < TrackerPorts; port++) begin : g_stage
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (stage_valid_i[port] == asked_q[port]) &&
                     (!asked_q[port] || ((stage_key_i[port] == asked_key_q[port]) &&
                                         (stage_holder_i[port] == asked_holder_q[port]))));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     stage_granted_i[port] == (stage_reserved_i[port] != '0));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     at_most_one(stage_reserved_i[port]) && at_most_one(stage_hit_i[port]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !stage_granted_i[port] || stage_valid_i[port]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (stage_hit_i[port] == '0) || (stage_reserved_i[port] == '0));
    for (genvar entry = 0; entry < Entries; entry++) begin : g_staged_entry
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(stage_valid_i[port] && entry_valid_i[entry] &&
                         (entry_key_i[entry] == stage_key_i[port])) ||
                       stage_hit_i[port][entry] || stage_reserved_i[port][entry]);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(stage_hit_i[port][entry] && entry_valid_i[entry]) ||
                       ((entry_key_i[entry] == stage_key_i[port]) &&
                        (stage_in_budget_i[port] == (entry_elapsed_i[entry] < budget_i))));
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(stage_reserved_i[port][entry] && entry_valid_i[entry]) ||
                       ((entry_key_i[entry] == stage_key_i[port]) &&
                        ((entry_elapsed_i[entry] == elapsed_t'(1)) ||
                         (entry_elapsed_i[entry] == elapsed_t'(2)))));
    end
    for (genvar other = 0; other < TrackerPorts; other++) begin : g_group
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(stage_granted_i[port] && stage_granted_i[other]) ||
                       ((stage_key_i[port] == stage_key_i[other]) ==
                        (stage_reserved_i[port] == stage_reserved_i[other])));
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(stage_valid_i[port] && stage_valid_i[other] &&
                         (stage_key_i[port] == stage_key_i[other])) ||
                       ((stage_hit_i[port] == stage_hit_i[other]) &&
                        (stage_reserved_i[port] == stage_reserved_i[other])));
    end
  end

  // the entry kept for the snoop unit's take
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (late_valid_i == snoop_allowed_q) && (late_valid_i == (late_entry_i != '0)) &&
                   at_most_one(late_entry_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !late_valid_i || (snoop_asked_q && (late_key_i == snoop_key_q)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(late_valid_i && (late_key_i == select_key)) || (late_live_i == tracked_d_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(late_valid_i && (late_key_i == select_key) && tracked_d_q) ||
                   (elapsed_d_q < budget_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(late_valid_i && (late_key_i == select_key) && tracked_q) ||
                   (late_entry_i == holds));
  for (genvar port = 0; port < TrackerPorts; port++) begin : g_late_stage
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(late_valid_i && stage_valid_i[port] && (stage_key_i[port] == late_key_i)) ||
                     ((stage_hit_i[port] | stage_reserved_i[port]) == late_entry_i));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ((stage_reserved_i[port] & late_entry_i) == '0) ||
                     (stage_key_i[port] == late_key_i));
  end
  for (genvar entry = 0; entry < Entries; entry++) begin : g_late
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(late_entry_i[entry] && entry_valid_i[entry]) ||
                     (entry_key_i[entry] == late_key_i));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(late_valid_i && entry_valid_i[entry] && (entry_key_i[entry] == late_key_i)) ||
                     late_entry_i[entry]);
  end

endmodule

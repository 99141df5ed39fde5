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
    input refuse_query_t [TrackerPorts-1:0] refuse_query_i,
    input logic          [TrackerPorts-1:0] refuse_allowed_i,
    input refuse_query_t [TrackerPorts-1:0] refuse_release_i,

    // tracker contents
    input logic [Entries-1:0]                  entry_valid_i,
    input logic [Entries-1:0][   KeyWidth-1:0] entry_key_i,
    input logic [Entries-1:0][BudgetWidth-1:0] entry_elapsed_i,
    input logic [Entries-1:0][ NumThreads-1:0] entry_holder_i
);

  typedef logic [NumThreads-1:0] threads_t;
  typedef logic [BudgetWidth-1:0] elapsed_t;
  typedef logic [KeyWidth-1:0] key_t;

  key_t select_key;

  assign select_key = {select_core_i, select_thread_i, select_line_i};

  // verilator lint_off UNUSEDSIGNAL
  // the requester timestamp, the holder and the valid bit are not part of the key
  function automatic logic on_select(refuse_query_t query, key_t key);
    return {query.requester.core, query.requester.thread, query.line} == key;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // refusals and final answers of the selected requester in this cycle
  logic     refused;
  threads_t refused_by;
  logic     released;

  always_comb begin
    refused = 1'b0;
    refused_by = '0;
    released = 1'b0;
    for (int port = 0; port < TrackerPorts; port++) begin
      if (refuse_allowed_i[port] && on_select(refuse_query_i[port], select_key)) begin
        refused = 1'b1;
        refused_by[refuse_query_i[port].holder] = 1'b1;
      end
      if (refuse_release_i[port].valid && on_select(refuse_release_i[port], select_key)) begin
        released = 1'b1;
      end
    end
  end

  // reference entry: starts at the first refusal, ends at the final answer or when every
  // holder that refused has committed
  logic     tracked_q;
  elapsed_t elapsed_q;
  threads_t holders_q;
  threads_t holders_next;

  assign holders_next = ((tracked_q ? holders_q : '0) | refused_by) & ~tx_commit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      elapsed_q <= '0;
      holders_q <= '0;
    end else begin
      if (tracked_q) begin
        tracked_q <= !released && (holders_next != '0);
        if (elapsed_q != '1) begin
          elapsed_q <= elapsed_q + elapsed_t'(1);
        end
      end else begin
        tracked_q <= refused && (holders_next != '0);
        elapsed_q <= elapsed_t'(1);
      end
      holders_q <= holders_next;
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

  // budget within the register's range
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   (budget_i >= elapsed_t'(Cfg.BudgetMin)) && (budget_i <= elapsed_t'(Cfg.BudgetMax)));

  // a refusal is given only to a valid query
  for (genvar port = 0; port < TrackerPorts; port++) begin : g_valid
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !refuse_allowed_i[port] || refuse_query_i[port].valid);
  end

  // never refused once budget cycles have passed since the first refusal
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(refused && tracked_q && (elapsed_q >= budget_i)));

  // a first refusal needs a free entry, else the query is answered as budget spent
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(refused && (held_count == 0) && (occupied == Entries)));

  // a followed requester holds exactly one of the entries, so at most Entries are followed,
  // and its entry is freed only at its final answer or its holders' commits, never at an abort
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_count == int'(tracked_q));

  // implementation invariants that close the induction
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !holds[entry] || (entry_elapsed_i[entry] == elapsed_q));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !holds[entry] || (entry_holder_i[entry] == holders_q));
  end

endmodule

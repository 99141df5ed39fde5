module ewh_mshr_alloc
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    localparam int unsigned Requests = 3,
    localparam int unsigned NumThreads = Threads,
    localparam int unsigned Entries = Cfg.MshrEntries,
    localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input miss_req_t [Requests-1:0] request_i,

    input logic       [Entries-1:0] entry_valid_i,
    input logic       [Entries-1:0] entry_open_i,
    input logic       [Entries-1:0] entry_full_i,
    input logic       [Entries-1:0] entry_unique_i,
    input logic       [Entries-1:0] entry_tx_i,
    input logic       [Entries-1:0] entry_dead_i,
    input line_addr_t [Entries-1:0] entry_line_i,
    input thread_t    [Entries-1:0] entry_thread_i,
    input epoch_t     [Entries-1:0] entry_epoch_i,

    // verilator lint_off UNUSEDSIGNAL
    // only the epoch and the aborted flag decide whether a miss is live
    input tx_state_t [NumThreads-1:0] tx_state_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic [Requests-1:0]                 merge_o,
    output logic [Requests-1:0][EntryWidth-1:0] merge_index_o,
    output logic [Requests-1:0]                 alloc_o,
    output logic [Requests-1:0][EntryWidth-1:0] alloc_index_o
);

  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned Window = Cfg.MshrActiveWindow;
  localparam int unsigned WindowWidth = $clog2(Window + 1);
  localparam int unsigned RankWidth = $clog2(Requests);

  typedef logic [Entries-1:0] entry_mask_t;

  // occupancy
  logic [CountWidth-1:0] free_count;
  logic [NumThreads-1:0][CountWidth-1:0] held_count;

  always_comb begin
    free_count = CountWidth'(Entries);
    held_count = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid_i[entry]) begin
        free_count = free_count - 1'b1;
        held_count[entry_thread_i[entry]] = held_count[entry_thread_i[entry]] + 1'b1;
      end
    end
  end

  // line match and merge rules
  line_addr_t [Requests-1:0] request_line;
  logic [Requests-1:0] request_live;
  logic [Requests-1:0] request_shadowed;
  logic [Requests-1:0] request_want;
  entry_mask_t [Requests-1:0] request_match;
  entry_mask_t [Requests-1:0] request_joinable;

  always_comb begin
    for (int index = 0; index < Requests; index++) begin
      thread_t thread;

      thread = request_i[index].thread;
      request_line[index] = line_of(request_i[index].addr);

      // A transactional miss of an aborted transaction is refused. A miss in the abort
      // cycle itself is taken and dies with its entry, which keeps the abort off the
      // allocation.
      request_live[index] = request_i[index].valid && (!request_i[index].tx ||
          ((request_i[index].epoch == tx_state_i[thread].epoch) && !tx_state_i[thread].aborted));

      // a second miss to one line in a cycle is refused and retried
      request_shadowed[index] = 1'b0;
      for (int earlier = 0; earlier < index; earlier++) begin
        if (request_i[earlier].valid && (request_line[earlier] == request_line[index])) begin
          request_shadowed[index] = 1'b1;
        end
      end

      for (int entry = 0; entry < Entries; entry++) begin
        request_match[index][entry] = entry_valid_i[entry] &&
            (entry_line_i[entry] == request_line[index]);
        request_joinable[index][entry] = entry_open_i[entry] && !entry_full_i[entry] &&
            (request_i[index].kind != MissDevice) &&
            ((request_i[index].kind != MissOwn) || entry_unique_i[entry]) &&
            (request_i[index].tx ?
             (entry_tx_i[entry] && !entry_dead_i[entry] && (entry_thread_i[entry] == thread) &&
              (entry_epoch_i[entry] == request_i[index].epoch)) :
             !entry_tx_i[entry]);
      end

      merge_o[index] = request_live[index] && !request_shadowed[index] &&
          ((request_match[index] & request_joinable[index]) != '0);
      request_want[index] = request_live[index] && !request_shadowed[index] &&
          (request_match[index] == '0);
    end
  end

  // an entry holds a line no other entry holds, so a request matches at most one
  // verilator lint_off UNUSEDSIGNAL
  // only the index of the matching entry is needed
  entry_mask_t [Requests-1:0] merge_pick;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar index = 0; index < Requests; index++) begin : g_merge_index
    ewh_find_first #(
        .Cfg   (Cfg),
        .Width (Entries),
        .OneHot(1'b1)
    ) u_merge_index (
        .bits_i (request_match[index]),
        .first_o(merge_pick[index]),
        .index_o(merge_index_o[index])
    );
  end

  // a thread is active while it holds an entry or has missed within the window
  logic [NumThreads-1:0][WindowWidth-1:0] idle_q;
  logic [NumThreads-1:0] requested_now;
  logic [NumThreads-1:0] thread_active;

  always_comb begin
    requested_now = '0;
    for (int index = 0; index < Requests; index++) begin
      if (request_i[index].valid) begin
        requested_now[request_i[index].thread] = 1'b1;
      end
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      thread_active[thread] = (held_count[thread] != '0) ||
          (idle_q[thread] < WindowWidth'(Window)) || requested_now[thread];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= {NumThreads{WindowWidth'(Window)}};
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (requested_now[thread]) begin
          idle_q[thread] <= '0;
        end else if (idle_q[thread] < WindowWidth'(Window)) begin
          idle_q[thread] <= idle_q[thread] + 1'b1;
        end
      end
    end
  end

  // the free entries in index order, one for each request that may allocate
  entry_mask_t [Requests-1:0] free_left;
  // verilator lint_off UNUSEDSIGNAL
  // the last pick is needed for its index only
  entry_mask_t [Requests-1:0] free_pick;
  // verilator lint_on UNUSEDSIGNAL
  logic [Requests-1:0][EntryWidth-1:0] free_index;

  assign free_left[0] = ~entry_valid_i;

  for (genvar rank = 0; rank < Requests; rank++) begin : g_free_pick
    ewh_find_first #(
        .Cfg  (Cfg),
        .Width(Entries)
    ) u_free_pick (
        .bits_i (free_left[rank]),
        .first_o(free_pick[rank]),
        .index_o(free_index[rank])
    );

    if (rank + 1 < Requests) begin : g_next
      assign free_left[rank+1] = free_left[rank] & ~free_pick[rank];
    end
  end

  // allocation in request order, keeping the reserve of every other active thread
  logic [CountWidth-1:0] alloc_free;
  logic [NumThreads-1:0][CountWidth-1:0] alloc_held;
  logic [CountWidth-1:0] alloc_kept;
  logic [RankWidth-1:0] alloc_rank;

  always_comb begin
    alloc_free = free_count;
    alloc_held = held_count;
    alloc_rank = '0;
    alloc_kept = '0;
    alloc_o = '0;
    alloc_index_o = '0;
    for (int index = 0; index < Requests; index++) begin
      if (request_want[index]) begin
        alloc_kept = '0;
        for (int thread = 0; thread < NumThreads; thread++) begin
          if ((thread_t'(thread) != request_i[index].thread) && thread_active[thread] &&
              (alloc_held[thread] < CountWidth'(Cfg.MshrReserved))) begin
            alloc_kept = alloc_kept + CountWidth'(Cfg.MshrReserved) - alloc_held[thread];
          end
        end
        if (alloc_free > alloc_kept) begin
          alloc_o[index] = 1'b1;
          alloc_index_o[index] = free_index[alloc_rank];
          alloc_rank = alloc_rank + 1'b1;
          alloc_free = alloc_free - 1'b1;
          alloc_held[request_i[index].thread] = alloc_held[request_i[index].thread] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar index = 0; index < Requests; index++) begin : g_request_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(merge_o[index] && alloc_o[index]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        merge_o[index] |-> !entry_full_i[merge_index_o[index]]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_o[index] |-> !entry_valid_i[alloc_index_o[index]]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        request_i[index].valid && (request_i[index].kind == MissDevice) |-> !request_i[index].tx);
  end
  for (genvar first = 0; first < Requests; first++) begin : g_pair_checks
    for (genvar second = first + 1; second < Requests; second++) begin : g_second
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          alloc_o[first] && alloc_o[second] |-> alloc_index_o[first] != alloc_index_o[second]);
    end
  end
`endif

endmodule

module ewh_drain
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type fab_req_t = ewh_pkg::fab_req_t,
    parameter type fab_dat_out_t = ewh_pkg::fab_dat_out_t,
    localparam int unsigned HoldLines = 3,
    localparam int unsigned NumThreads = Threads
) (
    input logic       clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input core_id_t   core_id_i,
    input timestamp_t time_i,

    input  sb_entry_t [NumThreads-1:0] sb_head_i,
    output logic      [NumThreads-1:0] sb_pop_o,
    input  sb_entry_t [NumThreads-1:0] sb_lookup_i,
    output sb_mark_t  [NumThreads-1:0] sb_mark_o,
    output logic       [NumThreads-1:0][HoldLines-1:0] sb_hold_valid_o,
    output line_addr_t [  HoldLines-1:0]               sb_hold_line_o,

    output ctrl_req_t                                   ctrl_req_o,
    input  logic                                        ctrl_gnt_i,
    output logic                                        ctrl_lookup_o,
    output set_t                                        ctrl_set_o,
    output tag_t                                        ctrl_tag_o,
    input  lookup_result_t                              ctrl_result_i,
    output state_update_t                               ctrl_update_o,
    output line_access_t                                access_o,
    input  logic           [Macros-1:0][ChunkWidth-1:0] macro_rdata_i,

    output logic     wb_push_valid_o,
    input  logic     wb_push_ready_i,
    input  logic     wb_push_room_i,
    output wb_push_t wb_push_o,

    output miss_req_t miss_req_o,
    input  logic      miss_ack_i,

    output line_addr_t                  sig_query_line_o,
    input  logic       [NumThreads-1:0] sig_query_hit_i,

    input  tx_state_t  [NumThreads-1:0] tx_state_i,
    input  logic       [NumThreads-1:0] tx_abort_i,
    input  logic       [NumThreads-1:0] committing_i,
    input  age_t       [NumThreads-1:0] tx_age_i,
    input  logic                        thread0_older_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the conflict policy is read here
    input  mode_cfg_t                   mode_i,
    // verilator lint_on UNUSEDSIGNAL
    output abort_req_t [NumThreads-1:0] abort_o,

    input  reserve_t [ReserveSources-1:0][NumThreads-1:0] reserve_i,
    output reserve_t [    NumThreads-1:0]                 reserve_o,

    output refuse_query_t refuse_query_o,
    input  logic          refuse_allowed_i,
    output logic          refuse_take_o,
    output logic          refuse_tx_o,
    output refuse_query_t refuse_release_o,

    output logic                          device_req_valid_o,
    input  logic                          device_req_ready_i,
    output fab_req_t                      device_req_o,
    output logic                          device_dat_valid_o,
    input  logic                          device_dat_ready_i,
    output fab_dat_out_t                  device_dat_o,
    input  logic                          device_ack_valid_i,
    input  logic         [TxnIdWidth-1:0] device_ack_txn_i
);

  localparam int unsigned ChunkOffset = $clog2(ChunkBytes);
  localparam int unsigned ChunkAddrWidth = PaddrWidth - ChunkOffset;
  localparam int unsigned Candidates = 2 * NumThreads;
  localparam int unsigned CandidateWidth = $clog2(Candidates);
  // one pending copy for every write-back entry the drain may fill
  localparam int unsigned CopySlots = Cfg.WbEntries - 1;
  localparam int unsigned SlotWidth = $clog2(CopySlots);

  typedef logic [ChunkAddrWidth-1:0] chunk_addr_t;
  typedef logic [CandidateWidth-1:0] candidate_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CopySlots-1:0] slot_mask_t;

  typedef enum logic [1:0] {
    OpLookup = 2'd0,
    OpWrite  = 2'd1,
    OpCopy   = 2'd2
  } op_kind_e;

  typedef struct packed {
    logic                    valid;
    op_kind_e                kind;
    thread_t                 thread;
    logic [SbIndexWidth-1:0] index;
    chunk_addr_t             chunk;
    logic                    tx;
    logic                    full;
    epoch_t                  epoch;
    slot_t                   slot;
  } op_t;

  // operation that aborted a holder and is retried, by aborted thread
  typedef struct packed {
    logic                    valid;
    logic [SbIndexWidth-1:0] index;
    line_addr_t              line;
    logic                    tx;
    epoch_t                  epoch;
  } win_t;

  typedef struct packed {
    op_t  op;
    way_t way;
    logic merge;
    logic mark;
    logic owned;
    logic requested;
    logic push;
    logic miss;
    logic release_due;
  } late_t;

  // verilator lint_off UNUSEDSIGNAL
  // address helpers read only the chunk address of the operation
  function automatic line_addr_t op_line(op_t op);
    return op.chunk[ChunkAddrWidth-1:OffsetWidth-ChunkOffset];
  endfunction

  function automatic logic [3:0] op_macro(op_t op);
    return macro_of({op.chunk, ChunkOffset'(0)});
  endfunction

  function automatic logic [ChunksPerLine-1:0] op_bank(op_t op);
    return ChunksPerLine'(1) << op.chunk[OffsetWidth-ChunkOffset-1:0];
  endfunction

  function automatic line_addr_t chunk_line(chunk_addr_t chunk);
    return chunk[ChunkAddrWidth-1:OffsetWidth-ChunkOffset];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  op_t c1_q;
  op_t c2_q;
  late_t c3_q;
  candidate_t pointer_q;

  // pending WriteClean copies of lines dirty before BEGIN
  slot_mask_t copy_valid_q;
  slot_mask_t copy_busy_q;
  thread_t [CopySlots-1:0] copy_thread_q;
  logic [CopySlots-1:0][SbIndexWidth-1:0] copy_index_q;
  chunk_addr_t [CopySlots-1:0] copy_chunk_q;
  epoch_t [CopySlots-1:0] copy_epoch_q;

  // per-thread work in flight
  logic [NumThreads-1:0] write_busy;
  logic read_merge_in_c1;

  assign read_merge_in_c1 = c1_q.valid && c1_q.kind == OpWrite && !c1_q.full;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      write_busy[thread] =
          (c1_q.valid && c1_q.kind == OpWrite && c1_q.thread == thread_t'(thread)) ||
          (c2_q.valid && c2_q.kind == OpWrite && c2_q.thread == thread_t'(thread)) ||
          (c3_q.op.valid && c3_q.op.kind == OpWrite && c3_q.op.thread == thread_t'(thread) &&
           (c3_q.merge || c3_q.mark));
    end
  end

  // Lookups of one thread follow each other in consecutive cycles. The store buffer skips
  // the lines of lookups in C1 and C2 and of those whose mark is due in C3, because its
  // marks arrive only at the end of C3.
  always_comb begin
    sb_hold_line_o[0] = op_line(c1_q);
    sb_hold_line_o[1] = op_line(c2_q);
    sb_hold_line_o[2] = op_line(c3_q.op);
    for (int thread = 0; thread < NumThreads; thread++) begin
      sb_hold_valid_o[thread][0] = c1_q.valid && c1_q.kind == OpLookup &&
          c1_q.thread == thread_t'(thread);
      sb_hold_valid_o[thread][1] = c2_q.valid && c2_q.kind == OpLookup &&
          c2_q.thread == thread_t'(thread);
      sb_hold_valid_o[thread][2] = c3_q.op.valid && (c3_q.mark || c3_q.miss) &&
          c3_q.op.kind == OpLookup && c3_q.op.thread == thread_t'(thread);
    end
  end

  // request candidates: head writes first, then ownership lookups
  op_t  [Candidates-1:0] candidate;
  logic [Candidates-1:0] eligible;
  logic [Candidates-1:0] committed;
  logic [Candidates-1:0] pool;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      candidate[thread].valid = 1'b1;
      candidate[thread].kind = OpWrite;
      candidate[thread].thread = thread_t'(thread);
      candidate[thread].index = sb_head_i[thread].index;
      candidate[thread].chunk = sb_head_i[thread].addr[PaddrWidth-1:ChunkOffset];
      candidate[thread].tx = sb_head_i[thread].tx;
      candidate[thread].full = &sb_head_i[thread].mask;
      candidate[thread].epoch = tx_state_i[thread].epoch;
      candidate[thread].slot = '0;
      eligible[thread] = sb_head_i[thread].valid && sb_head_i[thread].owned &&
          !sb_head_i[thread].device && !write_busy[thread] && !read_merge_in_c1;
      committed[thread] = sb_head_i[thread].committed;

      candidate[NumThreads+thread].valid = 1'b1;
      candidate[NumThreads+thread].kind = OpLookup;
      candidate[NumThreads+thread].thread = thread_t'(thread);
      candidate[NumThreads+thread].index = sb_lookup_i[thread].index;
      candidate[NumThreads+thread].chunk = sb_lookup_i[thread].addr[PaddrWidth-1:ChunkOffset];
      candidate[NumThreads+thread].tx = sb_lookup_i[thread].tx;
      candidate[NumThreads+thread].full = 1'b0;
      candidate[NumThreads+thread].epoch = tx_state_i[thread].epoch;
      candidate[NumThreads+thread].slot = '0;
      eligible[NumThreads+thread] = sb_lookup_i[thread].valid;
      committed[NumThreads+thread] = 1'b0;
    end
  end

  // committed writes go ahead of the other candidates
  assign pool = |(eligible & committed) ? (eligible & committed) : eligible;

  logic pick_valid;
  candidate_t pick;

  always_comb begin
    pick_valid = 1'b0;
    pick = pointer_q;
    for (int offset = Candidates - 1; offset >= 0; offset--) begin
      if (pool[pointer_q+candidate_t'(offset)]) begin
        pick_valid = 1'b1;
        pick = pointer_q + candidate_t'(offset);
      end
    end
  end

  // copy requests, ahead of everything else and round-robin over the slots, so that
  // neither thread's copies wait behind a stream of the other's in lower slots
  slot_mask_t copy_waiting;
  slot_mask_t copy_pick;
  slot_t copy_slot;
  logic copy_in_c1;
  logic copy_request;
  op_t copy_op;
  op_t request_op;

  always_comb begin
    for (int slot = 0; slot < CopySlots; slot++) begin
      copy_waiting[slot] = copy_valid_q[slot] && !copy_busy_q[slot] &&
          copy_epoch_q[slot] == tx_state_i[copy_thread_q[slot]].epoch;
    end
  end

  assign copy_in_c1   = c1_q.valid && c1_q.kind == OpCopy;
  assign copy_request = (copy_waiting != '0) && wb_push_room_i && !copy_in_c1 && !read_merge_in_c1;

  ewh_rr_arb #(
      .Cfg(Cfg),
      .N  (CopySlots)
  ) u_copy_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(copy_waiting),
      .accept_i(ctrl_gnt_i && copy_request),
      .gnt_o(copy_pick),
      .gnt_index_o(copy_slot)
  );

  always_comb begin
    copy_op.valid = 1'b1;
    copy_op.kind = OpCopy;
    copy_op.thread = copy_thread_q[copy_slot];
    copy_op.index = copy_index_q[copy_slot];
    copy_op.chunk = copy_chunk_q[copy_slot];
    copy_op.tx = 1'b1;
    copy_op.full = 1'b0;
    copy_op.epoch = copy_epoch_q[copy_slot];
    copy_op.slot = copy_slot;
  end

  always_comb begin
    request_op = '0;
    if (copy_request) begin
      request_op = copy_op;
    end else if (pick_valid) begin
      request_op = candidate[pick];
    end
  end

  // control-port request
  always_comb begin
    ctrl_req_o = '0;
    ctrl_req_o.valid = request_op.valid;
    ctrl_req_o.tag_port = request_op.valid;
    if (request_op.valid && request_op.kind == OpWrite) begin
      ctrl_req_o.macros_first[op_macro(request_op)] = 1'b1;
      if (!request_op.full) begin
        ctrl_req_o.macros_second[op_macro(request_op)] = 1'b1;
      end
    end else if (request_op.valid && request_op.kind == OpCopy) begin
      ctrl_req_o.macros_first = line_macros(set_of(op_line(request_op)));
    end
  end

  logic older_wins;

  assign older_wins = mode_i.policy == PolicyOlderWins;

  // stage C1: tag read and refusal query
  thread_t thread1;
  thread_t other1;
  age_t age1;

  assign ctrl_lookup_o = c1_q.valid;
  assign ctrl_set_o = c1_q.valid ? set_of(op_line(c1_q)) : '0;

  assign thread1 = c1_q.thread;
  assign other1 = ~c1_q.thread;

  always_comb begin
    age1 = tx_age_i[thread1];
    if (!c1_q.tx) begin
      age1.timestamp = time_i;
      age1.core = core_id_i;
      age1.thread = thread1;
    end
  end

  always_comb begin
    refuse_query_o = '0;
    refuse_query_o.valid = older_wins && c1_q.valid && !(c1_q.kind == OpWrite && c1_q.tx) &&
        tx_state_i[other1].active;
    refuse_query_o.requester = age1;
    refuse_query_o.line = op_line(c1_q);
    refuse_query_o.holder = other1;
  end

  // stage C2: decision on the live state
  thread_t thread2;
  thread_t other2;
  line_addr_t line2;
  logic epoch_ok2;
  logic write_ok2;
  logic owned_state;
  logic own_write;
  logic other_holds;
  logic checked;
  logic conflict;
  logic holder_older;
  logic refuse;
  logic self_abort;
  logic holder_abort;
  logic live;
  logic writable;
  logic performed;
  logic reserved;
  logic same_win;
  logic ahead_of_kept;
  logic win_busy;
  logic win;
  win_t [NumThreads-1:0] win_q;

  assign thread2 = c2_q.thread;
  assign other2 = ~c2_q.thread;
  assign line2 = op_line(c2_q);
  // plain operations outlive an abort of their thread
  assign epoch_ok2 = !c2_q.tx || c2_q.epoch == tx_state_i[thread2].epoch;
  assign write_ok2 = epoch_ok2 && !(c2_q.tx && tx_abort_i[thread2]);
  assign owned_state = ctrl_result_i.hit &&
      (ctrl_result_i.state == MesiE || ctrl_result_i.state == MesiM);
  assign own_write = ctrl_result_i.write[thread2];
  // The retry of an operation that aborted the other thread ignores that thread's signature
  // on the kept line. The thread has not read the line since its abort, so a hit there is a
  // false positive.
  assign same_win = win_q[other2].valid && (win_q[other2].index == c2_q.index) &&
      (win_q[other2].line == line2);
  assign other_holds = (ctrl_result_i.hit &&
                        (ctrl_result_i.read[other2] || ctrl_result_i.write[other2])) ||
      (sig_query_hit_i[other2] && !same_win);

  // a transactional operation on a line kept from its thread is retried untouched
  assign reserved = c2_q.valid && c2_q.tx && line_reserved(reserve_i, thread2, line2);

  // a transactional write needs no check, its W bit already keeps the other thread out
  assign checked = c2_q.valid && !(c2_q.kind == OpWrite && c2_q.tx);
  assign conflict = checked && epoch_ok2 && other_holds && !reserved;
  assign live = c2_q.valid && epoch_ok2 && !conflict && !reserved;
  assign writable = owned_state && (!c2_q.tx || own_write || ctrl_result_i.state == MesiE);

  // conflict decision, the conflicting operation is always retried
  assign holder_older = !c2_q.tx || ((other2 == thread_t'(0)) == thread0_older_i);
  assign refuse = older_wins && holder_older && refuse_allowed_i;
  assign self_abort = older_wins && holder_older && !refuse_allowed_i && c2_q.tx;
  assign holder_abort = !refuse && !self_abort;

  // A holder at its commit point counts as committed, like one that drains. A holder in its
  // abort cycle still shows its R and W bits until the flash clear, so the operation is only
  // retried and decides no second abort.
  logic other_settled;

  assign other_settled = tx_state_i[other2].draining || committing_i[other2] || tx_abort_i[other2];
  assign refuse_take_o = conflict && !other_settled && refuse;
  assign refuse_tx_o = refuse_take_o && c2_q.tx;

  // One kept line per aborted thread. Another operation that would abort the same thread is
  // retried without a decision until the kept entry is written, unless its entry is older than
  // the kept one. Stores are written in order, so the kept entry waits for that older entry,
  // and the older operation decides the abort and takes the register over.
  assign ahead_of_kept = (c2_q.index - sb_head_i[thread2].index) <
      (win_q[other2].index - sb_head_i[thread2].index);
  assign win_busy = win_q[other2].valid && !same_win && !ahead_of_kept;
  assign win = conflict && !other_settled && holder_abort && !win_busy;

  assign ctrl_tag_o = c2_q.valid ? tag_of(line2) : '0;
  assign sig_query_line_o = c1_q.valid ? op_line(c1_q) : '0;

  // The decision is registered and reaches the manager in the next cycle. The operation is
  // retried, so it writes nothing that the abort will clear.
  abort_req_t [NumThreads-1:0] abort_d;
  abort_req_t [NumThreads-1:0] abort_q;

  always_comb begin
    abort_d = '0;
    if (conflict && !other_settled) begin
      if (win) begin
        abort_d[other2].valid = 1'b1;
        abort_d[other2].cause = CauseConflict;
        abort_d[other2].line = line2;
        abort_d[other2].epoch = tx_state_i[other2].epoch;
        abort_d[other2].winner_tx = c2_q.tx;
      end else if (self_abort) begin
        abort_d[thread2].valid = 1'b1;
        abort_d[thread2].cause = CauseConflict;
        abort_d[thread2].line = line2;
        abort_d[thread2].epoch = c2_q.epoch;
        abort_d[thread2].winner_tx = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= abort_d;
    end
  end

  assign abort_o = abort_q;

  // Kept lines. A line stays kept until its entry is popped with the data write, because an
  // ownership mark or request ahead of the write would let the holder read the line again and
  // meet the write or the install. It also ends when the winner's transaction aborts and
  // discards the entry.
  win_t [NumThreads-1:0] win_d;
  thread_t thread3;
  line_addr_t line3;
  logic miss_taken;

  always_comb begin
    win_d = win_q;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if ((sb_pop_o[~thread_t'(thread)] &&
           (sb_head_i[~thread_t'(thread)].index == win_q[thread].index)) ||
          (win_q[thread].tx && (tx_abort_i[~thread_t'(thread)] ||
                                tx_state_i[~thread_t'(thread)].epoch != win_q[thread].epoch))) begin
        win_d[thread] = '0;
      end
    end
    if (win) begin
      win_d[other2].valid = 1'b1;
      win_d[other2].index = c2_q.index;
      win_d[other2].line = line2;
      win_d[other2].tx = c2_q.tx;
      win_d[other2].epoch = c2_q.epoch;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
    end else begin
      win_q <= win_d;
    end
  end

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      reserve_o[thread].valid = win_q[thread].valid;
      reserve_o[thread].line  = win_q[thread].line;
    end
  end

  // copy slot of the line
  slot_mask_t slot_match;
  slot_mask_t slot_free;

  always_comb begin
    for (int slot = 0; slot < CopySlots; slot++) begin
      slot_match[slot] = copy_valid_q[slot] && copy_thread_q[slot] == thread2 &&
          chunk_line(copy_chunk_q[slot]) == line2;
    end
  end

  ewh_find_first #(
      .Cfg  (Cfg),
      .Width(CopySlots)
  ) u_slot_free (
      .bits_i (~copy_valid_q),
      .first_o(slot_free),
      // verilator lint_off PINCONNECTEMPTY
      // the free slot is used as a mask
      .index_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  state_update_t update;
  line_access_t early_access;
  late_t late_next;
  logic early_pop;
  slot_mask_t slot_allocate;
  slot_mask_t slot_done;
  slot_mask_t slot_retry;

  always_comb begin
    update = '0;
    update.set = set_of(line2);
    update.way = ctrl_result_i.way;
    early_access = '0;
    early_access.set_low = line2[1:0];
    early_access.row = row_of(set_of(line2), ctrl_result_i.way);
    early_pop = 1'b0;
    performed = 1'b0;
    slot_allocate = '0;
    slot_done = '0;
    slot_retry = '0;
    late_next = '0;
    late_next.op = c2_q;
    late_next.way = ctrl_result_i.way;

    if (c2_q.valid) begin
      case (c2_q.kind)
        OpLookup: begin
          if (live && owned_state) begin
            if (!c2_q.tx || own_write) begin
              late_next.mark = 1'b1;
              late_next.owned = 1'b1;
              performed = 1'b1;
            end else if (ctrl_result_i.state == MesiE) begin
              update.valid = 1'b1;
              update.write_set[thread2] = 1'b1;
              late_next.mark = 1'b1;
              late_next.owned = 1'b1;
              performed = 1'b1;
            end else if (write_ok2 && (slot_match != '0 || slot_free != '0)) begin
              // a dirty line is copied before its first W, and the entry waits as requested
              slot_allocate = slot_match != '0 ? '0 : slot_free;
              late_next.mark = 1'b1;
              late_next.requested = 1'b1;
            end
          end else if (live && !(c2_q.tx && tx_abort_i[thread2])) begin
            late_next.miss = 1'b1;
          end
        end

        OpWrite: begin
          if (live && writable) begin
            if (ctrl_result_i.state != MesiM || (c2_q.tx && !own_write)) begin
              update.valid = 1'b1;
              update.state_write = 1'b1;
              update.state = MesiM;
              update.write_set[thread2] = c2_q.tx && !own_write;
            end
            if (write_ok2) begin
              early_access.valid = 1'b1;
              early_access.write = c2_q.full;
              early_access.banks = op_bank(c2_q);
              early_pop = c2_q.full;
              late_next.merge = !c2_q.full;
              performed = 1'b1;
            end
          end else if (live) begin
            // the line left the cache or lost ownership after the lookup
            late_next.mark = 1'b1;
          end
        end

        OpCopy: begin
          if (live && write_ok2) begin
            slot_done[c2_q.slot] = 1'b1;
            performed = 1'b1;
            late_next.mark = 1'b1;
            if (ctrl_result_i.hit && ctrl_result_i.state == MesiM && !own_write) begin
              if (wb_push_room_i) begin
                // old data leaves for the write-back buffer in C3 while the line becomes E
                // with W in C2, and a snoop in that C3 finds the push
                update.valid = 1'b1;
                update.state_write = 1'b1;
                update.state = MesiE;
                update.write_set[thread2] = 1'b1;
                early_access.valid = 1'b1;
                early_access.banks = '1;
                late_next.push = 1'b1;
                late_next.owned = 1'b1;
              end else begin
                slot_done = '0;
                slot_retry[c2_q.slot] = 1'b1;
                performed = 1'b0;
                late_next.mark = 1'b0;
              end
            end else if (owned_state && own_write) begin
              late_next.owned = 1'b1;
            end else if (owned_state) begin
              update.valid = 1'b1;
              update.write_set[thread2] = 1'b1;
              late_next.owned = 1'b1;
            end
          end else if (epoch_ok2) begin
            slot_retry[c2_q.slot] = 1'b1;
          end
        end

        default: ;
      endcase
    end

    for (int bank = 0; bank < ChunksPerLine; bank++) begin
      if (early_access.write && early_access.banks[bank]) begin
        early_access.data[bank] = sb_head_i[thread2].data;
      end
    end

    // the top merges the agents' outputs by OR
    if (!update.valid) begin
      update = '0;
    end
    if (!early_access.valid) begin
      early_access = '0;
    end

    late_next.release_due = older_wins && checked && performed;
    late_next.op.valid = late_next.mark || late_next.merge || late_next.push ||
        late_next.miss || late_next.release_due;
  end

  assign ctrl_update_o = update;

  // copy slots
  slot_mask_t slot_drop;
  slot_mask_t slot_grant;

  always_comb begin
    for (int slot = 0; slot < CopySlots; slot++) begin
      slot_drop[slot] = tx_abort_i[copy_thread_q[slot]] ||
          copy_epoch_q[slot] != tx_state_i[copy_thread_q[slot]].epoch;
    end
  end

  assign slot_grant = (ctrl_gnt_i && copy_request) ? copy_pick : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= '0;
      copy_busy_q  <= '0;
    end else begin
      copy_valid_q <= (copy_valid_q & ~slot_done & ~slot_drop) | slot_allocate;
      copy_busy_q  <= (copy_busy_q & ~slot_retry & ~slot_done & ~slot_allocate) | slot_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < CopySlots; slot++) begin
      if (slot_allocate[slot]) begin
        copy_thread_q[slot] <= thread2;
        copy_index_q[slot] <= c2_q.index;
        copy_chunk_q[slot] <= c2_q.chunk;
        copy_epoch_q[slot] <= c2_q.epoch;
      end
    end
  end

  // stage C3: merge write of a partial store, marks, WriteClean push
  logic epoch_ok3;
  logic write_ok3;
  logic [3:0] macro3;
  logic [ChunkWidth-1:0] merged;
  line_access_t late_access;
  logic late_pop;

  assign thread3 = c3_q.op.thread;
  assign line3 = op_line(c3_q.op);
  assign epoch_ok3 = !c3_q.op.tx || c3_q.op.epoch == tx_state_i[thread3].epoch;
  assign write_ok3 = epoch_ok3 && !(c3_q.op.tx && tx_abort_i[thread3]);
  assign macro3 = op_macro(c3_q.op);

  // ownership miss, registered after the C2 lookup

  always_comb begin
    miss_req_o = '0;
    if (c3_q.op.valid && c3_q.miss && write_ok3) begin
      miss_req_o.valid = 1'b1;
      miss_req_o.kind = MissOwn;
      miss_req_o.thread = thread3;
      miss_req_o.tx = c3_q.op.tx;
      miss_req_o.epoch = c3_q.op.epoch;
      miss_req_o.id = load_id_t'(c3_q.op.index);
      miss_req_o.addr = {c3_q.op.chunk, ChunkOffset'(0)};
      miss_req_o.size = SizeByte;
    end
  end

  assign miss_taken = miss_req_o.valid && miss_ack_i;

  // Releases leave in C3, one operation a cycle. A release is held back while C2 holds a
  // checked operation of the same thread and line, because a refusal taken there in the same
  // cycle would lose its entry. That operation releases the entry once it is performed.
  logic release_held;

  assign release_held = checked && thread2 == thread3 && line2 == line3;

  always_comb begin
    refuse_release_o = '0;
    refuse_release_o.valid = older_wins && c3_q.op.valid && !release_held &&
        (c3_q.release_due || miss_taken);
    refuse_release_o.requester.core = core_id_i;
    refuse_release_o.requester.thread = thread3;
    refuse_release_o.line = line3;
    refuse_release_o.holder = ~thread3;
  end

  always_comb begin
    for (int byte_index = 0; byte_index < ChunkBytes; byte_index++) begin
      merged[8*byte_index+:8] = sb_head_i[thread3].mask[byte_index] ?
          sb_head_i[thread3].data[8*byte_index+:8] : macro_rdata_i[macro3][8*byte_index+:8];
    end
  end

  always_comb begin
    late_access = '0;
    late_pop = 1'b0;
    if (c3_q.op.valid && c3_q.merge && write_ok3) begin
      late_access.valid = 1'b1;
      late_access.write = 1'b1;
      late_access.set_low = macro3[1:0];
      late_access.banks = op_bank(c3_q.op);
      late_access.row = row_of(set_of(line3), c3_q.way);
      for (int bank = 0; bank < ChunksPerLine; bank++) begin
        late_access.data[bank] = late_access.banks[bank] ? merged : '0;
      end
      late_pop = 1'b1;
    end
  end

  assign access_o = late_access.valid ? late_access : early_access;

  // the push was promised room in C2 and goes out even in an abort cycle, because the
  // line may already have been invalidated with the W bit
  always_comb begin
    wb_push_valid_o = c3_q.op.valid && c3_q.push;
    wb_push_o = '0;
    if (wb_push_valid_o) begin
      wb_push_o.write_clean = 1'b1;
      wb_push_o.line = line3;
      for (int bank = 0; bank < ChunksPerLine; bank++) begin
        wb_push_o.data[ChunkWidth*bank+:ChunkWidth] = macro_rdata_i[{bank[1:0], line3[1:0]}];
      end
    end
  end

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      sb_mark_o[thread].valid = c3_q.op.valid && (c3_q.mark || miss_taken) && epoch_ok3 &&
          thread3 == thread_t'(thread);
      sb_mark_o[thread].index = c3_q.op.index;
      sb_mark_o[thread].owned = c3_q.owned;
      sb_mark_o[thread].requested = c3_q.requested || c3_q.miss;
    end
  end

  // device stores
  logic [NumThreads-1:0] device_pop;

  ewh_device_write #(
      .fab_req_t(fab_req_t),
      .fab_dat_out_t(fab_dat_out_t)
  ) u_device_write (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .core_id_i(core_id_i),
      .sb_head_i(sb_head_i),
      .sb_pop_o(device_pop),
      .device_req_valid_o(device_req_valid_o),
      .device_req_ready_i(device_req_ready_i),
      .device_req_o(device_req_o),
      .device_dat_valid_o(device_dat_valid_o),
      .device_dat_ready_i(device_dat_ready_i),
      .device_dat_o(device_dat_o),
      .device_ack_valid_i(device_ack_valid_i),
      .device_ack_txn_i(device_ack_txn_i)
  );

  // pops
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      sb_pop_o[thread] = device_pop[thread] ||
          (early_pop && thread2 == thread_t'(thread)) ||
          (late_pop && thread3 == thread_t'(thread));
    end
  end

  // pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_q <= '0;
      c2_q <= '0;
      c3_q <= '0;
      pointer_q <= '0;
    end else begin
      c1_q <= ctrl_gnt_i ? request_op : '0;
      c2_q <= c1_q;
      c3_q <= late_next;
      if (request_op.valid && !copy_request) begin
        pointer_q <= ctrl_gnt_i ? pick + candidate_t'(1) : pick;
      end
    end
  end

  if (NumThreads != 2) begin : g_thread_check
    $error("the drain pairs each thread with exactly one other");
  end

  if (CopySlots < 2) begin : g_slot_check
    $error("the write-back buffer needs an entry for the drain besides the fill path's");
  end

`ifndef SYNTHESIS
  // one data access per cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(late_access.valid && early_access.valid));

  // no data write of a stale epoch or in the abort cycle of its thread
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(early_access.valid && early_access.write && !write_ok2));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(late_access.valid && late_access.write && !write_ok3));

  // outputs merged by OR at the top are zero while not valid
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_update_o.valid || ctrl_update_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_o.valid || access_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) c2_q.valid || ctrl_tag_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_lookup_o || ctrl_set_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_lookup_o || ctrl_set_o == '0);

  // state changes only from the decision stage
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_update_o.valid |-> c2_q.valid);

  // a WriteClean push follows a C2 that found room and changed the line, and is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wb_push_valid_o |-> $past(wb_push_room_i && update.valid && c2_q.kind == OpCopy));
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_push_valid_o |-> wb_push_ready_i);

  // refusals only under older wins and never beside an abort
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   refuse_take_o |-> older_wins && refuse_allowed_i && abort_d == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(refuse_take_o && live));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !older_wins |-> !refuse_query_o.valid && !refuse_take_o &&
                                   !refuse_release_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {abort_d[0].valid, abort_d[1].valid}));

  // a decided abort leaves the conflicting operation for a retry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (abort_d != '0) |-> !performed && !update.valid && !late_next.miss);

  // an ownership miss leaves from C3 only, never in the abort cycle of its transaction
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   miss_req_o.valid |-> c3_q.op.kind == OpLookup && $past(c2_q.valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   miss_req_o.valid && miss_req_o.tx |-> !tx_abort_i[miss_req_o.thread]);

  // one retried operation aborts a holder at most once, and the holder sets no W on a kept line
  assert property (@(posedge clk_i) disable iff (!rst_ni) win |-> !same_win);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update.valid && update.write_set[thread2] |-> !line_reserved(
      reserve_i, thread2, line2
  ));

  // one pending copy per thread and line
  logic copy_twice;

  always_comb begin
    copy_twice = 1'b0;
    for (int first = 0; first < CopySlots; first++) begin
      for (int second = first + 1; second < CopySlots; second++) begin
        if (copy_valid_q[first] && copy_valid_q[second] &&
            copy_thread_q[first] == copy_thread_q[second] &&
            chunk_line(copy_chunk_q[first]) == chunk_line(copy_chunk_q[second])) begin
          copy_twice = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !copy_twice);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(slot_allocate));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_allocate & copy_valid_q) == '0);

  // pops only of the head, at most one source each
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_pop_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     sb_pop_o[thread] |-> sb_head_i[thread].valid);
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {
          device_pop[thread],
          early_pop && thread2 == thread_t'(thread),
          late_pop && thread3 == thread_t'(thread)
        }
    ));
    // a committed store always finds its line owned
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     c2_q.valid && c2_q.kind == OpWrite && c2_q.thread == thread_t'(thread) &&
                     sb_head_i[thread].committed && epoch_ok2 |-> writable);
  end
`endif

endmodule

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

    input  sb_entry_t  [NumThreads-1:0]                sb_head_i,
    output logic       [NumThreads-1:0]                sb_pop_o,
    input  sb_entry_t  [NumThreads-1:0]                sb_lookup_i,
    input  logic       [NumThreads-1:0][SbEntries-1:0] sb_tx_waiting_i,
    output sb_mark_t   [NumThreads-1:0]                sb_mark_o,
    output logic       [NumThreads-1:0][HoldLines-1:0] sb_hold_valid_o,
    output line_addr_t [ HoldLines-1:0]                sb_hold_line_o,

    output ctrl_req_t                                   ctrl_req_o,
    input  logic                                        ctrl_gnt_i,
    output logic                                        ctrl_lookup_o,
    output set_t                                        ctrl_set_o,
    output tag_t                                        ctrl_tag_o,
    input  lookup_result_t                              ctrl_result_i,
    output state_update_t                               ctrl_update_o,
    output line_access_t                                access_o,
    input  logic           [Macros-1:0][ChunkWidth-1:0] macro_rdata_i,
    input  chunk_meta_t    [Macros-1:0]                 macro_rmeta_i,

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
    input  logic         [TxnIdWidth-1:0] device_ack_txn_i,

    output ecc_report_t ecc_report_o,
    output logic        ecc_report_copy_o
);

  localparam int unsigned ChunkOffset = $clog2(ChunkBytes);
  localparam int unsigned ChunkAddrWidth = PaddrWidth - ChunkOffset;
  localparam int unsigned CopySlots = Cfg.WbEntries - 1;
  localparam int unsigned SlotWidth = $clog2(CopySlots);

  typedef logic [ChunkAddrWidth-1:0] chunk_addr_t;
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
    logic [NumThreads-1:0] holders;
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
  // verilator lint_on UNUSEDSIGNAL

  op_t c1_q;
  op_t c2_q;
  late_t c3_q;
  op_t request_op;
  thread_t thread2;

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

  // pending WriteClean copies of lines dirty before BEGIN
  epoch_t [NumThreads-1:0] thread_epoch;
  logic copy_in_c1;
  logic copy_request;
  thread_t copy_thread;
  logic [SbIndexWidth-1:0] copy_index;
  chunk_addr_t copy_chunk;
  epoch_t copy_epoch;
  slot_t copy_slot;
  op_t copy_op;
  slot_mask_t slot_match;
  slot_mask_t slot_free;
  slot_mask_t slot_allocate;
  slot_mask_t slot_done;
  slot_mask_t slot_retry;
  logic slot_live2;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      thread_epoch[thread] = tx_state_i[thread].epoch;
    end
  end

  assign copy_in_c1 = c1_q.valid && c1_q.kind == OpCopy;

  ewh_drain_copy #(
      .Cfg(Cfg)
  ) u_copy (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .epoch_i(thread_epoch),
      .tx_abort_i(tx_abort_i),
      .entry_waiting_i(sb_tx_waiting_i),
      .allow_i(wb_push_room_i && !copy_in_c1 && !read_merge_in_c1),
      .ctrl_gnt_i(ctrl_gnt_i),
      .request_o(copy_request),
      .request_thread_o(copy_thread),
      .request_index_o(copy_index),
      .request_chunk_o(copy_chunk),
      .request_epoch_o(copy_epoch),
      .request_slot_o(copy_slot),
      .c2_thread_i(thread2),
      .c2_index_i(c2_q.index),
      .c2_chunk_i(c2_q.chunk),
      .c2_epoch_i(c2_q.epoch),
      .c2_slot_i(c2_q.slot),
      .c2_slot_live_o(slot_live2),
      .slot_match_o(slot_match),
      .slot_free_o(slot_free),
      .slot_allocate_i(slot_allocate),
      .slot_done_i(slot_done),
      .slot_retry_i(slot_retry)
  );

  always_comb begin
    copy_op.valid = 1'b1;
    copy_op.kind = OpCopy;
    copy_op.thread = copy_thread;
    copy_op.index = copy_index;
    copy_op.chunk = copy_chunk;
    copy_op.tx = 1'b1;
    copy_op.full = 1'b0;
    copy_op.epoch = copy_epoch;
    copy_op.slot = copy_slot;
  end

  // head write or ownership lookup
  logic pick_valid;
  logic pick_write;
  thread_t pick_thread;
  logic [SbIndexWidth-1:0] pick_index;
  chunk_addr_t pick_chunk;
  logic pick_tx;
  logic pick_full;
  op_t pick_op;

  ewh_drain_pick u_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sb_head_i(sb_head_i),
      .sb_lookup_i(sb_lookup_i),
      .write_busy_i(write_busy),
      .read_merge_i(read_merge_in_c1),
      .ctrl_gnt_i(ctrl_gnt_i),
      .advance_i(request_op.valid && !copy_request),
      .valid_o(pick_valid),
      .write_o(pick_write),
      .thread_o(pick_thread),
      .index_o(pick_index),
      .chunk_o(pick_chunk),
      .tx_o(pick_tx),
      .full_o(pick_full)
  );

  always_comb begin
    pick_op.valid = 1'b1;
    pick_op.kind = pick_write ? OpWrite : OpLookup;
    pick_op.thread = pick_thread;
    pick_op.index = pick_index;
    pick_op.chunk = pick_chunk;
    pick_op.tx = pick_tx;
    pick_op.full = pick_full;
    pick_op.epoch = thread_epoch[pick_thread];
    pick_op.slot = '0;
  end

  always_comb begin
    request_op = '0;
    if (copy_request) begin
      request_op = copy_op;
    end else if (pick_valid) begin
      request_op = pick_op;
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
  logic tag_error2;
  logic dropped;
  logic same_win;
  logic win_busy;
  logic win;

  assign thread2 = c2_q.thread;
  assign other2 = ~c2_q.thread;
  assign line2 = op_line(c2_q);
  // plain operations outlive an abort of their thread
  assign epoch_ok2 = !c2_q.tx || c2_q.epoch == tx_state_i[thread2].epoch;
  assign write_ok2 = epoch_ok2 && !(c2_q.tx && tx_abort_i[thread2]);
  assign owned_state = ctrl_result_i.hit &&
      (ctrl_result_i.state == MesiE || ctrl_result_i.state == MesiM);
  assign own_write = ctrl_result_i.write[thread2];
  // a retry ignores the aborted holder's signature on its kept line
  assign other_holds = (ctrl_result_i.hit &&
                        (ctrl_result_i.read[other2] || ctrl_result_i.write[other2])) ||
      (sig_query_hit_i[other2] && !same_win);

  // a transactional operation on a line kept from its thread is retried untouched
  assign reserved = c2_q.valid && c2_q.tx && line_reserved(reserve_i, thread2, line2);

  // a lookup with a tag error is not used, and the operation is retried untouched
  assign tag_error2 = c2_q.valid && ctrl_result_i.tag_error;

  // A transactional write needs no check, its W bit already keeps the other thread out. A copy
  // whose slot ended after its grant decides nothing and leaves the line as it is.
  assign checked = c2_q.valid && !(c2_q.kind == OpWrite && c2_q.tx) &&
      !(c2_q.kind == OpCopy && !slot_live2);
  assign conflict = checked && epoch_ok2 && other_holds && !reserved && !tag_error2;
  assign live = c2_q.valid && epoch_ok2 && !conflict && !reserved && !tag_error2;
  assign writable = owned_state && (!c2_q.tx || own_write || ctrl_result_i.state == MesiE);

  // A committed store keeps its W bit until it is written, so a write that finds the line
  // without it has lost the line with the way's tag. The store is popped and nothing is
  // written, because the line's data is known lost and FATAL reports it.
  assign dropped = live && write_ok2 && c2_q.kind == OpWrite && sb_head_i[thread2].committed &&
      !(ctrl_result_i.hit && own_write);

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

  // An uncorrectable word that C3 uses aborts every active holder of the line. It ranks ahead
  // of a C2 decision of the same cycle, and both carry the current epoch.
  logic lost3;
  abort_req_t [NumThreads-1:0] lost_abort;
  abort_req_t [NumThreads-1:0] abort_next;

  always_comb begin
    lost_abort = '0;
    abort_next = abort_d;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (lost3 && c3_q.holders[thread] && tx_state_i[thread].active) begin
        lost_abort[thread].valid = 1'b1;
        lost_abort[thread].cause = CauseError;
        lost_abort[thread].line = op_line(c3_q.op);
        lost_abort[thread].epoch = tx_state_i[thread].epoch;
        abort_next[thread] = lost_abort[thread];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= abort_next;
    end
  end

  assign abort_o = abort_q;

  // kept lines
  logic [NumThreads-1:0][SbIndexWidth-1:0] head_index;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      head_index[thread] = sb_head_i[thread].index;
    end
  end

  ewh_drain_keep u_keep (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .thread_i(thread2),
      .index_i(c2_q.index),
      .line_i(line2),
      .tx_i(c2_q.tx),
      .epoch_i(c2_q.epoch),
      .take_i(win),
      .same_o(same_win),
      .busy_o(win_busy),
      .head_index_i(head_index),
      .pop_i(sb_pop_o),
      .tx_epoch_i(thread_epoch),
      .tx_abort_i(tx_abort_i),
      .reserve_o(reserve_o)
  );

  state_update_t update;
  line_access_t early_access;
  chunk_meta_t write_meta;
  late_t late_next;
  logic early_pop;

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
          if (dropped) begin
            early_pop = 1'b1;
          end else if (live && writable) begin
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
          if (slot_live2 && live && write_ok2) begin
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
          end else if (slot_live2 && epoch_ok2) begin
            slot_retry[c2_q.slot] = 1'b1;
          end
        end

        default: ;
      endcase
    end

    for (int bank = 0; bank < ChunksPerLine; bank++) begin
      if (early_access.write && early_access.banks[bank]) begin
        early_access.data[bank] = sb_head_i[thread2].data;
        early_access.meta[bank] = write_meta;
      end
    end

    // the top merges the agents' outputs by OR
    if (!update.valid) begin
      update = '0;
    end
    if (!early_access.valid) begin
      early_access = '0;
    end

    // holders of the line after this operation, for an uncorrectable word found in C3
    late_next.holders = ctrl_result_i.hit ?
        (ctrl_result_i.read | ctrl_result_i.write | update.write_set) : '0;

    late_next.release_due = older_wins && checked && performed;
    late_next.op.valid = late_next.mark || late_next.merge || late_next.push ||
        late_next.miss || late_next.release_due;
  end

  assign ctrl_update_o = update;

  // a full chunk is written unpoisoned
  for (genvar word = 0; word < WordsPerChunk; word++) begin : g_write_code
    logic [DataPayloadWidth-1:0] payload;
    logic [  DataCheckWidth-1:0] check;

    assign payload = {1'b0, sb_head_i[thread2].data[WordWidth*word+:WordWidth]};

    ewh_secded_enc #(
        .PayloadWidth(DataPayloadWidth),
        .CheckWidth  (DataCheckWidth),
        .Columns     (DataCodeColumns)
    ) u_encode (
        .payload_i(payload),
        .check_o  (check)
    );

    assign write_meta[word].poison = 1'b0;
    assign write_meta[word].check  = check;
  end

  // stage C3: merge write of a partial store, marks, WriteClean push
  logic [NumThreads-1:0][ChunkBytes-1:0] sb_mask;
  logic [NumThreads-1:0][ChunkWidth-1:0] sb_data;
  thread_t thread3;
  line_addr_t line3;
  line_access_t late_access;
  logic late_pop;
  logic miss_taken;
  logic release_held;

  assign thread3 = c3_q.op.thread;
  assign line3   = op_line(c3_q.op);

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      sb_mask[thread] = sb_head_i[thread].mask;
      sb_data[thread] = sb_head_i[thread].data;
    end
  end

  // Releases leave in C3, one operation a cycle. A release is held back while C2 holds a
  // checked operation of the same thread and line, because a refusal taken there in the same
  // cycle would lose its entry. That operation releases the entry once it is performed.
  assign miss_taken   = miss_req_o.valid && miss_ack_i;

  assign release_held = checked && thread2 == thread3 && line2 == line3;

  ewh_drain_late u_late (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .core_id_i(core_id_i),
      .valid_i(c3_q.op.valid),
      .thread_i(thread3),
      .index_i(c3_q.op.index),
      .chunk_i(c3_q.op.chunk),
      .tx_i(c3_q.op.tx),
      .epoch_i(c3_q.op.epoch),
      .way_i(c3_q.way),
      .merge_i(c3_q.merge),
      .mark_i(c3_q.mark),
      .owned_i(c3_q.owned),
      .requested_i(c3_q.requested),
      .push_i(c3_q.push),
      .miss_i(c3_q.miss),
      .release_due_i(c3_q.release_due),
      .tx_epoch_i(thread_epoch),
      .tx_abort_i(tx_abort_i),
      .older_wins_i(older_wins),
      .release_held_i(release_held),
      .sb_mask_i(sb_mask),
      .sb_data_i(sb_data),
      .macro_rdata_i(macro_rdata_i),
      .macro_rmeta_i(macro_rmeta_i),
      .miss_req_o(miss_req_o),
      .miss_taken_i(miss_taken),
      .refuse_release_o(refuse_release_o),
      .access_o(late_access),
      .pop_o(late_pop),
      .wb_push_valid_o(wb_push_valid_o),
      .wb_push_o(wb_push_o),
      .sb_mark_o(sb_mark_o),
      .ecc_report_o(ecc_report_o),
      .lost_o(lost3)
  );

  assign access_o = late_access.valid ? late_access : early_access;

  // the report of a WriteClean push leaves a cycle after it, beside the report register
  logic report_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_copy_q <= 1'b0;
    end else begin
      report_copy_q <= wb_push_valid_o;
    end
  end

  assign ecc_report_copy_o = report_copy_q;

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
    end else begin
      c1_q <= ctrl_gnt_i ? request_op : '0;
      c2_q <= c1_q;
      c3_q <= late_next;
    end
  end

  if (NumThreads != 2) begin : g_thread_check
    $error("the drain pairs each thread with exactly one other");
  end

`ifndef SYNTHESIS
  // one data access per cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(late_access.valid && early_access.valid));

  // no data write of a stale epoch or in the abort cycle of its thread
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(early_access.valid && early_access.write && !write_ok2));

  // outputs merged by OR at the top are zero while not valid
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_update_o.valid || ctrl_update_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_o.valid || access_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) c2_q.valid || ctrl_tag_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_lookup_o || ctrl_set_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_lookup_o || ctrl_set_o == '0);

  // state changes only from the decision stage
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_update_o.valid |-> c2_q.valid);

  // a WriteClean push follows a C2 that found room and changed the line, and is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_push_valid_o |-> $past(
      wb_push_room_i && update.valid && c2_q.kind == OpCopy
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_push_valid_o |-> wb_push_ready_i);

  // refusals only under older wins and never beside an abort
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   refuse_take_o |-> older_wins && refuse_allowed_i && abort_d == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(refuse_take_o && live));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !older_wins |-> !refuse_query_o.valid && !refuse_take_o &&
                                   !refuse_release_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {abort_d[0].valid, abort_d[1].valid}
  ));

  // an uncorrectable word aborts every active holder of the line in the next cycle
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_lost_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lost3 && c3_q.holders[thread] && tx_state_i[thread].active |=>
                     abort_o[thread].valid && abort_o[thread].cause == CauseError &&
                     abort_o[thread].line == $past(line3));
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lost3 |=> abort_o == $past(abort_d));

  // a copy whose slot ended after its grant changes nothing and decides nothing
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c2_q.valid && c2_q.kind == OpCopy && !slot_live2 |->
                   !update.valid && !early_access.valid && !late_next.op.valid &&
                   abort_d == '0 && !refuse_take_o && slot_done == '0 && slot_retry == '0);

  // a decided abort leaves the conflicting operation for a retry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (abort_d != '0) |-> !performed && !update.valid && !late_next.miss);

  // an ownership miss leaves from C3 only
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   miss_req_o.valid |-> c3_q.op.kind == OpLookup && $past(
      c2_q.valid
  ));

  // the holder sets no W on a kept line
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update.valid && update.write_set[thread2] |-> !line_reserved(
      reserve_i, thread2, line2
  ));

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
    // a committed store is written only with its W bit, and is dropped otherwise
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     c2_q.valid && c2_q.kind == OpWrite && c2_q.thread == thread_t'(thread) &&
                     sb_head_i[thread].committed && epoch_ok2 && !tag_error2 |->
                     (ctrl_result_i.hit && own_write && writable) ||
                     (sb_pop_o[thread] && !update.valid && !early_access.valid &&
                      !late_next.op.valid));
  end
`endif

endmodule

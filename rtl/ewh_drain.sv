module ewh_drain
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type fab_req_t = ewh_pkg::fab_req_t,
    parameter type fab_dat_out_t = ewh_pkg::fab_dat_out_t,
    localparam int unsigned NumThreads = Threads
) (
    input logic     clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input core_id_t core_id_i,

    input  sb_entry_t [NumThreads-1:0] sb_head_i,
    output logic      [NumThreads-1:0] sb_pop_o,
    input  sb_entry_t [NumThreads-1:0] sb_lookup_i,
    output sb_mark_t  [NumThreads-1:0] sb_mark_o,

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
    output wb_push_t wb_push_o,

    output miss_req_t miss_req_o,
    input  logic      miss_ack_i,

    output line_addr_t                  sig_query_line_o,
    input  logic       [NumThreads-1:0] sig_query_hit_i,

    input  tx_state_t  [NumThreads-1:0] tx_state_i,
    input  logic       [NumThreads-1:0] tx_abort_i,
    input  age_t       [NumThreads-1:0] tx_age_i,
    input  mode_cfg_t                   mode_i,
    output abort_req_t [NumThreads-1:0] abort_o,

    output refuse_query_t refuse_query_o,
    input  logic          refuse_allowed_i,
    output logic          refuse_take_o,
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

  typedef logic [ChunkAddrWidth-1:0] chunk_addr_t;
  typedef logic [CandidateWidth-1:0] candidate_t;

  typedef enum logic [1:0] {
    OpLookup     = 2'd0,
    OpWrite      = 2'd1,
    OpCopyRead   = 2'd2,
    OpCopyCommit = 2'd3
  } op_kind_e;

  typedef enum logic [2:0] {
    CopyIdle       = 3'd0,
    CopyNeedRead   = 3'd1,
    CopyReading    = 3'd2,
    CopyNeedCommit = 3'd3,
    CopyCommitting = 3'd4
  } copy_phase_e;

  typedef struct packed {
    logic                    valid;
    op_kind_e                kind;
    thread_t                 thread;
    logic [SbIndexWidth-1:0] index;
    chunk_addr_t             chunk;
    logic                    tx;
    logic                    full;
    epoch_t                  epoch;
  } op_t;

  typedef struct packed {
    op_t  op;
    way_t way;
    logic merge;
    logic mark;
    logic owned;
    logic requested;
    logic capture;
  } late_t;

  typedef struct packed {
    copy_phase_e             phase;
    thread_t                 thread;
    logic [SbIndexWidth-1:0] index;
    chunk_addr_t             chunk;
    epoch_t                  epoch;
    way_t                    way;
  } copy_t;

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
  copy_t copy_q;
  copy_t copy_next;
  logic [LineWidth-1:0] copy_data_q;
  candidate_t pointer_q;

  // per-thread work in flight
  logic [NumThreads-1:0] write_busy;
  logic [NumThreads-1:0] lookup_busy;
  logic read_merge_in_c1;

  assign read_merge_in_c1 = c1_q.valid && c1_q.kind == OpWrite && !c1_q.full;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      write_busy[thread] =
          (c1_q.valid && c1_q.kind == OpWrite && c1_q.thread == thread_t'(thread)) ||
          (c2_q.valid && c2_q.kind == OpWrite && c2_q.thread == thread_t'(thread)) ||
          (c3_q.op.valid && c3_q.op.kind == OpWrite && c3_q.op.thread == thread_t'(thread) &&
           (c3_q.merge || c3_q.mark));
      lookup_busy[thread] =
          (c1_q.valid && c1_q.kind != OpWrite && c1_q.thread == thread_t'(thread)) ||
          (c2_q.valid && c2_q.kind != OpWrite && c2_q.thread == thread_t'(thread)) ||
          (c3_q.op.valid && c3_q.op.kind != OpWrite && c3_q.op.thread == thread_t'(thread)) ||
          (copy_q.phase != CopyIdle && copy_q.thread == thread_t'(thread));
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
      eligible[thread] = sb_head_i[thread].valid && sb_head_i[thread].owned &&
          !sb_head_i[thread].device && !write_busy[thread] && copy_q.phase == CopyIdle &&
          !read_merge_in_c1;
      committed[thread] = sb_head_i[thread].committed;

      candidate[NumThreads+thread].valid = 1'b1;
      candidate[NumThreads+thread].kind = OpLookup;
      candidate[NumThreads+thread].thread = thread_t'(thread);
      candidate[NumThreads+thread].index = sb_lookup_i[thread].index;
      candidate[NumThreads+thread].chunk = sb_lookup_i[thread].addr[PaddrWidth-1:ChunkOffset];
      candidate[NumThreads+thread].tx = sb_lookup_i[thread].tx;
      candidate[NumThreads+thread].full = 1'b0;
      candidate[NumThreads+thread].epoch = tx_state_i[thread].epoch;
      eligible[NumThreads+thread] = sb_lookup_i[thread].valid && !lookup_busy[thread];
      committed[NumThreads+thread] = 1'b0;
    end
  end

  // committed writes go ahead of everything but a copy in progress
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

  // the copy steps are requested ahead of everything else
  logic copy_request;
  op_t  copy_op;
  op_t  request_op;

  always_comb begin
    copy_op.valid = 1'b1;
    copy_op.kind = copy_q.phase == CopyNeedRead ? OpCopyRead : OpCopyCommit;
    copy_op.thread = copy_q.thread;
    copy_op.index = copy_q.index;
    copy_op.chunk = copy_q.chunk;
    copy_op.tx = 1'b1;
    copy_op.full = 1'b0;
    copy_op.epoch = copy_q.epoch;
  end

  assign copy_request = (copy_q.phase == CopyNeedRead && !read_merge_in_c1) ||
      copy_q.phase == CopyNeedCommit;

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
    end else if (request_op.valid && request_op.kind == OpCopyRead) begin
      ctrl_req_o.macros_first = line_macros(set_of(op_line(request_op)));
    end
  end

  // stage C1: tag read
  assign ctrl_lookup_o = c1_q.valid;
  assign ctrl_set_o = c1_q.valid ? set_of(op_line(c1_q)) : '0;

  // stage C2: decision on the live state
  thread_t thread2;
  thread_t other2;
  line_addr_t line2;
  logic epoch_ok2;
  logic write_ok2;
  logic owned_state;
  logic own_write;
  logic other_holds;
  logic conflict;
  logic live;
  logic writable;

  assign thread2 = c2_q.thread;
  assign other2 = ~c2_q.thread;
  assign line2 = op_line(c2_q);
  assign epoch_ok2 = c2_q.epoch == tx_state_i[thread2].epoch;
  assign write_ok2 = epoch_ok2 && !tx_abort_i[thread2];
  assign owned_state = ctrl_result_i.hit &&
      (ctrl_result_i.state == MesiE || ctrl_result_i.state == MesiM);
  assign own_write = ctrl_result_i.write[thread2];
  assign other_holds = (ctrl_result_i.hit &&
                        (ctrl_result_i.read[other2] || ctrl_result_i.write[other2])) ||
      sig_query_hit_i[other2];

  // a transactional write needs no check, its W bit already keeps the other thread out
  assign conflict = c2_q.valid && epoch_ok2 && other_holds && !(c2_q.kind == OpWrite && c2_q.tx);
  assign live = c2_q.valid && epoch_ok2 && !conflict;
  assign writable = owned_state && (!c2_q.tx || own_write || ctrl_result_i.state == MesiE);

  assign ctrl_tag_o = c2_q.valid ? tag_of(line2) : '0;
  assign sig_query_line_o = c2_q.valid ? line2 : '0;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      abort_o[thread].valid = conflict && other2 == thread_t'(thread) &&
          !tx_state_i[thread].draining;
      abort_o[thread].cause = abort_o[thread].valid ? CauseConflict : CauseNone;
      abort_o[thread].line = abort_o[thread].valid ? line2 : '0;
    end
  end

  state_update_t update;
  line_access_t early_access;
  late_t late_next;
  logic early_pop;
  logic copy_push;

  always_comb begin
    update = '0;
    update.set = set_of(line2);
    update.way = ctrl_result_i.way;
    early_access = '0;
    early_access.set_low = line2[1:0];
    early_access.row = row_of(set_of(line2), ctrl_result_i.way);
    early_pop = 1'b0;
    copy_push = 1'b0;
    miss_req_o = '0;
    late_next = '0;
    late_next.op = c2_q;
    late_next.way = ctrl_result_i.way;
    copy_next = copy_q;

    if (c2_q.valid) begin
      unique case (c2_q.kind)
        OpLookup: begin
          if (live && owned_state) begin
            if (!c2_q.tx || own_write) begin
              late_next.mark  = 1'b1;
              late_next.owned = 1'b1;
            end else if (ctrl_result_i.state == MesiE) begin
              update.valid = 1'b1;
              update.write_set[thread2] = 1'b1;
              late_next.mark = 1'b1;
              late_next.owned = 1'b1;
            end else if (copy_q.phase == CopyIdle) begin
              // first W on a dirty line: keep the old data in a WriteClean first
              copy_next.phase  = CopyNeedRead;
              copy_next.thread = thread2;
              copy_next.index  = c2_q.index;
              copy_next.chunk  = c2_q.chunk;
              copy_next.epoch  = c2_q.epoch;
            end
          end else if (live && !(c2_q.tx && tx_abort_i[thread2])) begin
            miss_req_o.valid = 1'b1;
            miss_req_o.kind = MissOwn;
            miss_req_o.thread = thread2;
            miss_req_o.tx = c2_q.tx;
            miss_req_o.epoch = c2_q.epoch;
            miss_req_o.id = load_id_t'(c2_q.index);
            miss_req_o.addr = {c2_q.chunk, ChunkOffset'(0)};
            miss_req_o.size = SizeByte;
            late_next.mark = miss_ack_i;
            late_next.requested = miss_ack_i;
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
            end
          end else if (live) begin
            // the line left the cache or lost ownership after the lookup
            late_next.mark = 1'b1;
          end
        end

        OpCopyRead: begin
          if (live && ctrl_result_i.hit && ctrl_result_i.state == MesiM && !own_write) begin
            early_access.valid = 1'b1;
            early_access.banks = '1;
            late_next.capture = 1'b1;
            copy_next.phase = CopyNeedCommit;
            copy_next.way = ctrl_result_i.way;
          end else begin
            copy_next.phase = CopyIdle;
          end
        end

        OpCopyCommit: begin
          if (live && ctrl_result_i.hit && ctrl_result_i.state == MesiM && !own_write &&
              ctrl_result_i.way == copy_q.way) begin
            if (wb_push_ready_i) begin
              // state and copy leave together, also in an abort cycle
              update.valid = 1'b1;
              update.state_write = 1'b1;
              update.state = MesiE;
              update.write_set[thread2] = 1'b1;
              copy_push = 1'b1;
              late_next.mark = 1'b1;
              late_next.owned = 1'b1;
              copy_next.phase = CopyIdle;
            end else begin
              copy_next.phase = CopyNeedCommit;
            end
          end else begin
            copy_next.phase = CopyIdle;
          end
        end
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

    late_next.op.valid = late_next.mark || late_next.merge || late_next.capture;

    // requests and cancels of copy steps not yet in flight
    if (copy_q.phase inside {CopyNeedRead, CopyNeedCommit} &&
        (tx_abort_i[copy_q.thread] || copy_q.epoch != tx_state_i[copy_q.thread].epoch)) begin
      copy_next.phase = CopyIdle;
    end else if (ctrl_gnt_i && copy_request) begin
      copy_next.phase = copy_q.phase == CopyNeedRead ? CopyReading : CopyCommitting;
    end
  end

  assign ctrl_update_o = update;

  assign wb_push_valid_o = copy_push;
  assign wb_push_o.write_clean = copy_push;
  assign wb_push_o.line = copy_push ? line2 : '0;
  assign wb_push_o.data = copy_push ? copy_data_q : '0;

  // stage C3: merge write of a partial store, marks, copy capture
  thread_t thread3;
  logic epoch_ok3;
  logic write_ok3;
  logic [3:0] macro3;
  logic [ChunkWidth-1:0] merged;
  line_access_t late_access;
  logic late_pop;

  assign thread3 = c3_q.op.thread;
  assign epoch_ok3 = c3_q.op.epoch == tx_state_i[thread3].epoch;
  assign write_ok3 = epoch_ok3 && !tx_abort_i[thread3];
  assign macro3 = op_macro(c3_q.op);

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
      late_access.row = row_of(set_of(op_line(c3_q.op)), c3_q.way);
      for (int bank = 0; bank < ChunksPerLine; bank++) begin
        late_access.data[bank] = late_access.banks[bank] ? merged : '0;
      end
      late_pop = 1'b1;
    end
  end

  assign access_o = late_access.valid ? late_access : early_access;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      sb_mark_o[thread].valid = c3_q.op.valid && c3_q.mark && epoch_ok3 &&
          thread3 == thread_t'(thread);
      sb_mark_o[thread].index = c3_q.op.index;
      sb_mark_o[thread].owned = c3_q.owned;
      sb_mark_o[thread].requested = c3_q.requested;
    end
  end

  // device stores
  logic device_busy_q;
  thread_t device_thread_q;
  logic device_req_done_q;
  logic device_dat_done_q;
  logic [NumThreads-1:0] device_wait_q;
  thread_t device_prefer_q;
  logic [NumThreads-1:0] device_ready;
  logic [NumThreads-1:0] device_pop;
  logic device_start;
  thread_t device_pick;
  paddr_t device_addr;
  logic [ChunkWidth-1:0] device_data;
  logic [ChunkBytes-1:0] device_mask;
  logic device_req_fire;
  logic device_dat_fire;
  logic device_sent;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      device_ready[thread] = sb_head_i[thread].valid && sb_head_i[thread].device &&
          !device_wait_q[thread];
      device_pop[thread] = device_ack_valid_i && device_wait_q[thread] &&
          device_ack_txn_i == TxnIdWidth'(TxnDeviceBase + thread);
    end
  end

  assign device_start = !device_busy_q && |device_ready;
  assign device_pick = device_ready[device_prefer_q] ? device_prefer_q : ~device_prefer_q;
  assign device_addr = sb_head_i[device_thread_q].addr;
  assign device_data = sb_head_i[device_thread_q].data;
  assign device_mask = sb_head_i[device_thread_q].mask;

  assign device_req_valid_o = device_busy_q && !device_req_done_q;
  assign device_dat_valid_o = device_busy_q && !device_dat_done_q;
  assign device_req_fire = device_req_valid_o && device_req_ready_i;
  assign device_dat_fire = device_dat_valid_o && device_dat_ready_i;
  assign device_sent = device_busy_q && (device_req_done_q || device_req_fire) &&
      (device_dat_done_q || device_dat_fire);

  always_comb begin
    device_req_o = '0;
    device_req_o.op = ReqWriteDevice;
    device_req_o.source = core_id_i;
    device_req_o.txn = TxnIdWidth'(TxnDeviceBase) + TxnIdWidth'(device_thread_q);
    device_req_o.addr = device_addr;
    device_req_o.size = SizeByte;
    device_req_o.tx = 1'b0;
  end

  // the chunk sits in its half of the 32-byte beat
  always_comb begin
    device_dat_o = '0;
    device_dat_o.snoop = 1'b0;
    device_dat_o.source = core_id_i;
    device_dat_o.id = SnoopIdWidth'(TxnDeviceBase) + SnoopIdWidth'(device_thread_q);
    device_dat_o.beat = device_addr[ChunkOffset+1];
    if (device_addr[ChunkOffset]) begin
      device_dat_o.data[BeatWidth-1:ChunkWidth] = device_data;
      device_dat_o.mask[BeatBytes-1:ChunkBytes] = device_mask;
    end else begin
      device_dat_o.data[ChunkWidth-1:0] = device_data;
      device_dat_o.mask[ChunkBytes-1:0] = device_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      device_busy_q <= 1'b0;
      device_thread_q <= '0;
      device_req_done_q <= 1'b0;
      device_dat_done_q <= 1'b0;
      device_wait_q <= '0;
      device_prefer_q <= '0;
    end else begin
      device_wait_q <= device_wait_q & ~device_pop;
      if (device_start) begin
        device_busy_q <= 1'b1;
        device_thread_q <= device_pick;
        device_prefer_q <= ~device_pick;
        device_req_done_q <= 1'b0;
        device_dat_done_q <= 1'b0;
      end else if (device_sent) begin
        device_busy_q <= 1'b0;
        device_wait_q[device_thread_q] <= 1'b1;
      end else begin
        device_req_done_q <= device_req_done_q || device_req_fire;
        device_dat_done_q <= device_dat_done_q || device_dat_fire;
      end
    end
  end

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
      copy_q <= '0;
      pointer_q <= '0;
    end else begin
      c1_q   <= ctrl_gnt_i ? request_op : '0;
      c2_q   <= c1_q;
      c3_q   <= late_next;
      copy_q <= copy_next;
      if (request_op.valid && !copy_request) begin
        pointer_q <= ctrl_gnt_i ? pick + candidate_t'(1) : pick;
      end
    end
  end

  // copy data arrives the cycle after the read
  always_ff @(posedge clk_i) begin
    if (c3_q.op.valid && c3_q.capture) begin
      for (int bank = 0; bank < ChunksPerLine; bank++) begin
        copy_data_q[ChunkWidth*bank+:ChunkWidth] <= macro_rdata_i[{bank[1:0], macro3[1:0]}];
      end
    end
  end

  // requester wins: the refusal tracker is not used
  assign refuse_query_o   = '0;
  assign refuse_take_o    = 1'b0;
  assign refuse_release_o = '0;

  // verilator lint_off UNUSEDSIGNAL
  // ages, modes and the tracker answer serve the older-wins policy, which the drain does not refuse in
  logic unused;
  assign unused = ^{tx_age_i, mode_i, refuse_allowed_i};
  // verilator lint_on UNUSEDSIGNAL

  if (NumThreads != 2) begin : g_thread_check
    $error("the drain pairs each thread with exactly one other");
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

  // a write-back push is only offered when it is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_push_valid_o |-> wb_push_ready_i);

  // device request and data hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   device_req_valid_o && !device_req_ready_i |=> device_req_valid_o &&
                   $stable(
      device_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   device_dat_valid_o && !device_dat_ready_i |=> device_dat_valid_o &&
                   $stable(
      device_dat_o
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
    // a committed store always finds its line owned
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     c2_q.valid && c2_q.kind == OpWrite && c2_q.thread == thread_t'(thread) &&
                     sb_head_i[thread].committed && epoch_ok2 |-> writable);
  end
`endif

endmodule

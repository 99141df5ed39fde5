module ewh_load_pipe
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type load_req_t = ewh_pkg::load_req_t,
    parameter type load_rsp_t = ewh_pkg::load_rsp_t,
    parameter type miss_req_t = ewh_pkg::miss_req_t,
    localparam int unsigned NumThreads = Threads,
    localparam int unsigned WaitWidth = $clog2(Cfg.ReserveWait + 1)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the asynchronous reset on the clock
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic      accept_i,
    input load_req_t req_i,

    input core_id_t   core_id_i,
    input timestamp_t time_i,

    input tx_state_t [NumThreads-1:0] tx_state_i,
    input logic      [NumThreads-1:0] tx_abort_i,
    input logic      [NumThreads-1:0] committing_i,
    input age_t      [NumThreads-1:0] tx_age_i,
    input logic                       older_wins_i,
    input logic                       thread0_older_i,

    output logic           tag_lookup_o,
    output set_t           tag_set_o,
    output tag_t           tag_tag_o,
    // verilator lint_off UNUSEDSIGNAL
    // a load needs no state bits, the hit implies a valid line
    input  lookup_result_t tag_result_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic           tag_read_set_o,
    output thread_t        tag_thread_o,
    output logic           tag_touch_o,

    // verilator lint_off UNUSEDSIGNAL
    // only the line address of an update is compared
    input state_update_t ctrl_update_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic          ctrl_line_valid_i,
    input line_addr_t    ctrl_line_i,

    input  reserve_t   [ReserveSources-1:0][NumThreads-1:0] reserve_i,
    output load_win_t  [    NumThreads-1:0]                 win_o,
    input  load_win_t  [    NumThreads-1:0]                 peer_win_i,
    output load_done_t                                      done_o,
    input  load_done_t                                      peer_done_i,

    output paddr_t                    forward_addr_o,
    input  forward_t [NumThreads-1:0] forward_i,

    output logic                                     macro_read_o,
    output macro_mask_t                              macro_select_o,
    output macro_row_t                               macro_row_o,
    input  logic        [Macros-1:0][ChunkWidth-1:0] macro_rdata_i,
    input  chunk_meta_t [Macros-1:0]                 macro_rmeta_i,

    output miss_req_t miss_req_o,
    input  logic      miss_ack_i,

    input  logic      fill_rsp_valid_i,
    input  load_rsp_t fill_rsp_i,
    input  logic      fill_rsp_tx_i,
    output logic      fill_rsp_ready_o,
    output logic      hold_o,

    output abort_req_t [NumThreads-1:0] abort_o,
    output logic       [NumThreads-1:0] tx_busy_o,

    output refuse_query_t refuse_query_o,
    input  logic          refuse_allowed_i,
    output logic          refuse_take_o,
    output logic          refuse_tx_o,
    output refuse_query_t refuse_release_o,

    output logic      rsp_valid_o,
    output load_rsp_t rsp_o,

    output ecc_report_t ecc_report_o
);

  localparam int unsigned LoadBytes = LoadDataWidth / 8;
  localparam int unsigned ChunkOffsetWidth = $clog2(ChunkBytes);

  typedef logic [LoadBytes-1:0] load_mask_t;
  typedef logic [LoadDataWidth-1:0] load_data_t;
  typedef logic [ChunkOffsetWidth-1:0] chunk_offset_t;

  typedef enum logic [1:0] {
    ActionNone,
    ActionData,
    ActionReplay,
    ActionMiss
  } action_e;

  function automatic load_mask_t size_mask(access_size_e size);
    case (size)
      SizeByte: return load_mask_t'(8'h01);
      SizeHalf: return load_mask_t'(8'h03);
      SizeWord: return load_mask_t'(8'h0f);
      default:  return load_mask_t'(8'hff);
    endcase
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // the shifted chunk is wider than the load
  function automatic load_data_t chunk_bytes(logic [ChunkWidth-1:0] chunk, chunk_offset_t offset);
    logic [ChunkWidth-1:0] shifted;
    shifted = chunk >> {offset, 3'b000};
    return shifted[LoadDataWidth-1:0];
  endfunction

  function automatic load_mask_t chunk_mask(logic [ChunkBytes-1:0] mask, chunk_offset_t offset);
    logic [ChunkBytes-1:0] shifted;
    shifted = mask >> offset;
    return shifted[LoadBytes-1:0];
  endfunction

  function automatic chunk_offset_t offset_of(paddr_t addr);
    return addr[ChunkOffsetWidth-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic killed(logic tx, logic abort, epoch_t epoch, epoch_t current);
    return tx && (abort || epoch != current);
  endfunction

  logic running_q;

  // c1
  logic c1_valid_q;
  logic c1_dead_q;
  logic c1_tx_q;
  load_req_t c1_req_q;
  epoch_t c1_epoch_q;

  // c2
  logic c2_valid_q;
  logic c2_dead_q;
  logic c2_tx_q;
  load_req_t c2_req_q;
  epoch_t c2_epoch_q;
  macro_mask_t c2_select_q;
  logic c2_forward_all_q;
  logic c2_forward_any_q;
  load_data_t c2_forward_data_q;
  load_mask_t c2_forward_mask_q;

  // c3
  logic c3_valid_q;
  logic c3_dead_q;
  logic c3_tx_q;
  action_e c3_action_q;
  load_req_t c3_req_q;
  epoch_t c3_epoch_q;
  load_data_t c3_forward_data_q;
  load_mask_t c3_forward_mask_q;
  logic c3_forward_all_q;
  way_t c3_way_q;
  logic [NumThreads-1:0] c3_holders_q;
  logic c3_clean_q;

  // c4
  logic rsp_valid_q;
  logic fill_drop_q;
  load_rsp_t rsp_q;
  logic [NumThreads-1:0] c4_busy_q;
  abort_req_t [NumThreads-1:0] abort_q;
  load_win_t [NumThreads-1:0] win_q;
  ecc_report_t report_q;

  logic [WaitWidth-1:0] fill_wait_q;
  logic [WaitWidth-1:0] fill_wait_d;

  // c0
  logic c0_launch;
  logic c0_tx;
  logic c0_dead;

  assign c0_tx = tx_state_i[req_i.thread].active && !tx_state_i[req_i.thread].aborted;
  assign c0_launch = accept_i && !tx_state_i[req_i.thread].aborted;
  assign c0_dead = c0_tx && tx_abort_i[req_i.thread];

  // c1: tag read and forward query
  logic c1_killed;
  forward_t c1_forward;
  logic [ChunkBytes-1:0] c1_need;
  logic [ChunkBytes-1:0] c1_covered;
  load_mask_t c1_forward_mask;

  assign tag_lookup_o = c1_valid_q && !c1_req_q.device;
  assign tag_set_o = set_of(line_of(c1_req_q.addr));
  assign forward_addr_o = c1_req_q.addr;

  assign c1_killed = killed(
      c1_tx_q, tx_abort_i[c1_req_q.thread], c1_epoch_q, tx_state_i[c1_req_q.thread].epoch
  );
  assign c1_forward = forward_i[c1_req_q.thread];
  assign c1_need = ChunkBytes'(size_mask(c1_req_q.size)) << offset_of(c1_req_q.addr);
  assign c1_covered = c1_forward.hit & c1_need;
  assign c1_forward_mask = chunk_mask(
      c1_forward.hit, offset_of(c1_req_q.addr)
  ) & size_mask(
      c1_req_q.size
  );

  // refusal query for c2
  thread_t c1_other;
  age_t c1_age;

  assign c1_other = ~c1_req_q.thread;

  always_comb begin
    c1_age = tx_age_i[c1_req_q.thread];
    if (!c1_tx_q) begin
      c1_age.timestamp = time_i;
      c1_age.core = core_id_i;
      c1_age.thread = c1_req_q.thread;
    end
  end

  always_comb begin
    refuse_query_o = '0;
    refuse_query_o.valid = older_wins_i && c1_valid_q && !c1_req_q.device &&
        tx_state_i[c1_other].active;
    refuse_query_o.requester = c1_age;
    refuse_query_o.line = line_of(c1_req_q.addr);
    refuse_query_o.holder = c1_other;
  end

  // c2: tag compare, state checks, macro read
  logic c2_killed;
  logic c2_live;
  logic c2_hit;
  logic c2_update_set;
  logic c2_update_way;
  logic c2_update_tag;
  logic c2_update_clash;
  logic c2_reserved;
  logic c2_tag_error;
  logic c2_aside;
  logic [NumThreads-1:0] c2_holder;
  thread_t c2_other;
  logic c2_conflict;
  logic c2_met;
  logic c2_holder_older;
  logic c2_refuse;
  logic c2_self_abort;
  logic c2_holder_abort;
  logic c2_same_win;
  logic c2_peer_win;
  logic c2_win_busy;
  logic c2_win;
  logic c2_release;
  logic c2_hit_done;
  action_e c2_action;
  abort_req_t [NumThreads-1:0] c2_abort;
  line_addr_t c2_line;

  assign c2_line = line_of(c2_req_q.addr);
  assign tag_tag_o = tag_of(c2_line);

  assign c2_killed = killed(
      c2_tx_q, tx_abort_i[c2_req_q.thread], c2_epoch_q, tx_state_i[c2_req_q.thread].epoch
  );
  assign c2_live = c2_valid_q && !c2_dead_q && !c2_killed;
  assign c2_hit = c2_valid_q && !c2_req_q.device && tag_result_i.hit;

  // The state changes under the load in this cycle, so its view is not ordered. A
  // transactional load also steps aside for any control-port operation on its line, because
  // a W bit set there now is not seen on the live flops.
  assign c2_update_set = ctrl_update_i.valid && (ctrl_update_i.set == set_of(c2_line));
  assign c2_update_way = tag_result_i.hit && (ctrl_update_i.way == tag_result_i.way);
  assign c2_update_tag = ctrl_update_i.tag_write && (ctrl_update_i.tag == tag_of(c2_line));
  assign c2_update_clash = (c2_update_set && (c2_update_way || c2_update_tag)) ||
      (c2_tx_q && ctrl_line_valid_i && (ctrl_line_i == c2_line));

  // A line kept for an operation that aborted this thread is not touched until that
  // operation's retry has performed, so the retry cannot meet the thread a second time.
  assign c2_reserved = c2_tx_q && line_reserved(reserve_i, c2_req_q.thread, c2_line);

  // a tag error in a counted way of the set leaves the whole lookup unused
  assign c2_tag_error = c2_valid_q && !c2_req_q.device && tag_result_i.tag_error;
  assign c2_aside = c2_update_clash || c2_reserved || c2_tag_error;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      c2_holder[thread] = tag_result_i.write[thread] && (c2_req_q.thread != thread_t'(thread));
    end
  end

  assign c2_conflict = c2_hit && (c2_holder != '0);
  assign c2_hit_done = c2_live && c2_hit && !c2_aside && !c2_conflict;

  // local conflict decision
  assign c2_other = ~c2_req_q.thread;
  assign c2_met = c2_live && c2_conflict && !c2_aside && !tx_state_i[c2_other].draining &&
      !committing_i[c2_other];
  assign c2_holder_older = !c2_tx_q || ((c2_other == thread_t'(0)) == thread0_older_i);
  assign c2_refuse = older_wins_i && c2_holder_older && refuse_allowed_i;
  assign c2_self_abort = older_wins_i && c2_holder_older && !refuse_allowed_i && c2_tx_q;
  assign c2_holder_abort = !c2_refuse && !c2_self_abort;

  // The port keeps one winning load per holder. A second load that would abort the same
  // holder replays without a decision until the first one has performed.
  assign c2_same_win = win_q[c2_other].valid && (win_q[c2_other].id == c2_req_q.id) &&
      (win_q[c2_other].line == c2_line);
  assign c2_peer_win = peer_win_i[c2_other].valid && (peer_win_i[c2_other].id == c2_req_q.id) &&
      (peer_win_i[c2_other].line == c2_line);
  assign c2_win_busy = win_q[c2_other].valid && !c2_same_win;
  assign c2_win = c2_met && c2_holder_abort && !c2_win_busy;

  assign refuse_take_o = c2_met && c2_refuse;
  assign refuse_tx_o = refuse_take_o && c2_tx_q;

  assign macro_read_o = c2_hit;
  assign macro_select_o = c2_select_q;
  assign macro_row_o = row_of(set_of(c2_line), tag_result_i.way);

  assign tag_read_set_o = c2_hit_done && c2_tx_q;
  assign tag_thread_o = c2_req_q.thread;
  assign tag_touch_o = c2_hit_done;

  always_comb begin
    if (!c2_live) begin
      c2_action = ActionNone;
    end else if (c2_req_q.device) begin
      if (c2_tx_q) c2_action = ActionNone;
      else if (c2_forward_any_q) c2_action = ActionReplay;
      else c2_action = ActionMiss;
    end else if (c2_aside || c2_conflict) begin
      c2_action = ActionReplay;
    end else if (c2_hit || c2_forward_all_q) begin
      c2_action = ActionData;
    end else if (c2_forward_any_q) begin
      c2_action = ActionReplay;
    end else begin
      c2_action = ActionMiss;
    end
  end

  // abort of the losing side
  always_comb begin
    c2_abort = '0;
    if (c2_win) begin
      c2_abort[c2_other].valid = 1'b1;
      c2_abort[c2_other].cause = CauseConflict;
      c2_abort[c2_other].line  = c2_line;
      c2_abort[c2_other].epoch = tx_state_i[c2_other].epoch;
      c2_abort[c2_other].winner_tx = c2_tx_q;
    end
    if (c2_met && c2_self_abort) begin
      c2_abort[c2_req_q.thread].valid = 1'b1;
      c2_abort[c2_req_q.thread].cause = CauseConflict;
      c2_abort[c2_req_q.thread].line  = c2_line;
      c2_abort[c2_req_q.thread].epoch = c2_epoch_q;
      c2_abort[c2_req_q.thread].winner_tx = 1'b1;
    end
    if (c2_live && c2_req_q.device && c2_tx_q) begin
      c2_abort[c2_req_q.thread].valid = 1'b1;
      c2_abort[c2_req_q.thread].cause = CauseDisallowed;
      c2_abort[c2_req_q.thread].line  = c2_line;
      c2_abort[c2_req_q.thread].epoch = c2_epoch_q;
    end
  end

  // A load that goes ahead releases its tracker entry, but not while the other thread
  // holds R on the line, because a store of its thread may be refused there.
  assign c2_release = older_wins_i && c2_live && !c2_req_q.device &&
      ((c2_action == ActionData) || (c2_action == ActionMiss)) &&
      !(c2_hit && tag_result_i.read[c2_other]);

  always_comb begin
    refuse_release_o = '0;
    refuse_release_o.valid = c2_release;
    refuse_release_o.requester.core = core_id_i;
    refuse_release_o.requester.thread = c2_req_q.thread;
    refuse_release_o.line = c2_line;
    refuse_release_o.holder = c2_other;
  end

  // c3: macro output, correction, alignment, forwarding merge, miss request
  logic c3_live;
  logic c3_due;
  logic c3_respond;
  load_data_t c3_cache_data;
  load_data_t c3_data;
  load_mask_t c3_size_mask;
  logic c3_poisoned;
  logic [MaxCheckWidth-1:0] c3_syndrome;
  logic c3_uncorrectable;
  logic c3_word_used;
  logic c3_error;
  logic c3_error_abort;
  logic [NumThreads-1:0] c3_lost_abort;
  logic fill_take;
  logic fill_drop;
  load_rsp_t rsp_d;
  abort_req_t [NumThreads-1:0] abort_d;
  ecc_report_t report_d;

  assign c3_live = !c3_dead_q && !killed(
      c3_tx_q, tx_abort_i[c3_req_q.thread], c3_epoch_q, tx_state_i[c3_req_q.thread].epoch
  );
  assign c3_size_mask = size_mask(c3_req_q.size);

  // Only the word of the load is decoded, which keeps the correction off the other word's bytes
  // and adds one decoder to the path into the response flops.
  ewh_load_check u_check (
      .chunk_i   (macro_rdata_i[macro_of(c3_req_q.addr)]),
      .meta_i    (macro_rmeta_i[macro_of(c3_req_q.addr)]),
      .addr_i    (c3_req_q.addr),
      .data_o    (c3_cache_data),
      .poisoned_o(c3_poisoned),
      .syndrome_o(c3_syndrome),
      .uncorrectable_o(c3_uncorrectable)
  );

  // a word wholly covered by forwarding is not used
  assign c3_word_used = c3_valid_q && c3_live && (c3_action_q == ActionData) && !c3_forward_all_q;
  assign c3_error = c3_word_used && c3_poisoned;
  assign c3_error_abort = c3_error && c3_tx_q;

  // An uncorrectable word also aborts every holder of the line, as the hit saw it in C2. A
  // poisoned word with a clean code is data and aborts only a transactional reader.
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      c3_lost_abort[thread] = c3_word_used && c3_uncorrectable && c3_holders_q[thread] &&
          tx_state_i[thread].active;
    end
  end

  always_comb begin
    abort_d = c2_abort;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (c3_lost_abort[thread]) begin
        abort_d[thread] = '0;
        abort_d[thread].valid = 1'b1;
        abort_d[thread].cause = CauseError;
        abort_d[thread].line = line_of(c3_req_q.addr);
        abort_d[thread].epoch = tx_state_i[thread].epoch;
      end
    end
    if (c3_error_abort) begin
      abort_d[c3_req_q.thread] = '0;
      abort_d[c3_req_q.thread].valid = 1'b1;
      abort_d[c3_req_q.thread].cause = CauseError;
      abort_d[c3_req_q.thread].line = line_of(c3_req_q.addr);
      abort_d[c3_req_q.thread].epoch = c3_epoch_q;
    end
  end

  always_comb begin
    report_d = '0;
    report_d.valid = c3_word_used && (c3_syndrome != '0);
    report_d.uncorrectable = c3_uncorrectable;
    report_d.set = set_of(line_of(c3_req_q.addr));
    report_d.way = c3_way_q;
    report_d.word = WordIndexWidth'(c3_req_q.addr[OffsetWidth-1:OffsetWidth-WordIndexWidth]);
    report_d.syndrome = c3_syndrome;
    report_d.line_known = 1'b1;
    report_d.line = line_of(c3_req_q.addr);
    if (!report_d.valid) begin
      report_d = '0;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LoadBytes; lane++) begin
      c3_data[8*lane+:8] = c3_forward_mask_q[lane] ? c3_forward_data_q[8*lane+:8]
                                                   : c3_cache_data[8*lane+:8];
      if (!c3_size_mask[lane]) c3_data[8*lane+:8] = '0;
    end
  end

  always_comb begin
    miss_req_o = '0;
    miss_req_o.valid = c3_valid_q && c3_live && (c3_action_q == ActionMiss);
    miss_req_o.kind = c3_req_q.device ? MissDevice : MissLoad;
    miss_req_o.thread = c3_req_q.thread;
    miss_req_o.tx = c3_tx_q;
    miss_req_o.epoch = c3_epoch_q;
    miss_req_o.id = c3_req_q.id;
    miss_req_o.addr = c3_req_q.addr;
    miss_req_o.size = c3_req_q.size;
  end

  // a winning load has performed once it returns data or its miss is taken
  always_comb begin
    done_o = '0;
    done_o.valid = c3_valid_q && c3_live && !c3_req_q.device &&
        ((c3_action_q == ActionData) || ((c3_action_q == ActionMiss) && miss_ack_i));
    done_o.thread = c3_req_q.thread;
    done_o.id = c3_req_q.id;
    done_o.line = line_of(c3_req_q.addr);
  end

  // Reservations of this port, by aborted thread. A plain winner's line is also let go once
  // its own thread aborts, because the core may drop a load replayed in the aborted state.
  load_win_t [NumThreads-1:0] win_d;

  function automatic logic done_matches(load_done_t done, thread_t thread, load_id_t id,
                                         line_addr_t line);
    return done.valid && (done.thread == thread) && (done.id == id) && (done.line == line);
  endfunction

  always_comb begin
    win_d = win_q;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (done_matches(done_o, win_q[thread].thread, win_q[thread].id, win_q[thread].line) ||
          done_matches(peer_done_i, win_q[thread].thread, win_q[thread].id, win_q[thread].line) ||
          tx_abort_i[win_q[thread].thread] || tx_state_i[win_q[thread].thread].aborted ||
          (win_q[thread].tx && (!tx_state_i[win_q[thread].thread].active ||
                                tx_state_i[win_q[thread].thread].epoch != win_q[thread].epoch))) begin
        win_d[thread] = '0;
      end
    end
    if (c2_win) begin
      win_d[c2_other].valid = 1'b1;
      win_d[c2_other].thread = c2_req_q.thread;
      win_d[c2_other].id = c2_req_q.id;
      win_d[c2_other].line = c2_line;
      win_d[c2_other].tx = c2_tx_q;
      win_d[c2_other].epoch = c2_epoch_q;
    end
  end

  assign win_o = win_q;

  // a load in c3 keeps its response slot even when the MSHR takes it, which keeps the
  // MSHR's acknowledge off the path to the miss-response ready
  assign c3_due = c3_valid_q && !c3_dead_q && (c3_action_q != ActionNone);
  assign c3_respond = c3_valid_q && c3_live && ((c3_action_q == ActionData)
      || (c3_action_q == ActionReplay) || (c3_action_q == ActionMiss && !miss_ack_i));

  assign fill_rsp_ready_o = running_q && !c3_due;
  assign fill_take = fill_rsp_valid_i && fill_rsp_ready_o;

  // A transactional miss response taken in its thread's abort cycle would leave after that
  // cycle, so it is taken and dropped. The drop has a flop of its own and gates the output,
  // which keeps the abort pulse out of the response valid flop.
  assign fill_drop = fill_rsp_tx_i && tx_abort_i[fill_rsp_i.thread];

  // A plain load of an uncorrectable word of a clean line replays, because the scrub it queues
  // drops the line and the load then refetches it.
  logic c3_refetch;

  assign c3_refetch = c3_error && !c3_tx_q && c3_uncorrectable && c3_clean_q;

  // the slot decides the payload, so the MSHR's acknowledge only reaches the valid flop
  always_comb begin
    if (c3_due) begin
      rsp_d = '0;
      rsp_d.thread = c3_req_q.thread;
      rsp_d.id = c3_req_q.id;
      if (c3_action_q == ActionData && c3_error) begin
        rsp_d.status = (c3_tx_q || c3_refetch) ? LoadReplay : LoadError;
      end else if (c3_action_q == ActionData) begin
        rsp_d.data   = c3_data;
        rsp_d.status = LoadOk;
      end else begin
        rsp_d.status = LoadReplay;
      end
    end else begin
      rsp_d = fill_rsp_i;
    end
  end

  // a miss response that waits too long holds off one load to free a slot
  assign hold_o = fill_rsp_valid_i && (fill_wait_q == WaitWidth'(Cfg.ReserveWait));

  always_comb begin
    if (!fill_rsp_valid_i || fill_take || hold_o) fill_wait_d = '0;
    else fill_wait_d = fill_wait_q + WaitWidth'(1);
  end

  // control flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      c1_valid_q <= 1'b0;
      c1_dead_q <= 1'b0;
      c1_tx_q <= 1'b0;
      c2_valid_q <= 1'b0;
      c2_dead_q <= 1'b0;
      c2_tx_q <= 1'b0;
      c3_valid_q <= 1'b0;
      c3_dead_q <= 1'b0;
      c3_tx_q <= 1'b0;
      c3_action_q <= ActionNone;
      rsp_valid_q <= 1'b0;
      fill_drop_q <= 1'b0;
      c4_busy_q <= '0;
      abort_q <= '0;
      win_q <= '0;
      report_q <= '0;
      fill_wait_q <= '0;
    end else begin
      running_q <= 1'b1;
      c1_valid_q <= c0_launch;
      c1_dead_q <= c0_dead;
      c1_tx_q <= c0_tx;
      c2_valid_q <= c1_valid_q;
      c2_dead_q <= c1_dead_q || c1_killed;
      c2_tx_q <= c1_tx_q;
      c3_valid_q <= c2_valid_q;
      c3_dead_q <= c2_dead_q || c2_killed;
      c3_tx_q <= c2_tx_q;
      c3_action_q <= c2_action;
      rsp_valid_q <= c3_respond || fill_take;
      fill_drop_q <= fill_take && fill_drop;
      c4_busy_q <= '0;
      if (c3_valid_q && c3_tx_q) c4_busy_q[c3_req_q.thread] <= 1'b1;
      abort_q <= abort_d;
      win_q <= win_d;
      report_q <= report_d;
      fill_wait_q <= fill_wait_d;
    end
  end

  // payload flops
  always_ff @(posedge clk_i) begin
    c1_req_q <= req_i;
    c1_epoch_q <= tx_state_i[req_i.thread].epoch;
    c2_req_q <= c1_req_q;
    c2_epoch_q <= c1_epoch_q;
    c2_select_q <= macro_mask_t'(1) << macro_of(c1_req_q.addr);
    c2_forward_all_q <= c1_covered == c1_need;
    c2_forward_any_q <= c1_covered != '0;
    c2_forward_data_q <= chunk_bytes(c1_forward.data, offset_of(c1_req_q.addr));
    c2_forward_mask_q <= c1_forward_mask;
    c3_req_q <= c2_req_q;
    c3_epoch_q <= c2_epoch_q;
    c3_forward_data_q <= c2_forward_data_q;
    c3_forward_mask_q <= c2_forward_mask_q;
    c3_forward_all_q <= c2_forward_all_q;
    c3_way_q <= tag_result_i.way;
    c3_holders_q <= tag_result_i.read | tag_result_i.write;
    c3_clean_q <= tag_result_i.state == MesiS ||
        (tag_result_i.state == MesiE && tag_result_i.write == '0);
    rsp_q <= rsp_d;
  end

  assign rsp_valid_o = rsp_valid_q && !fill_drop_q;
  assign rsp_o = rsp_q;
  assign abort_o = abort_q;
  assign ecc_report_o = report_q;

  always_comb begin
    tx_busy_o = c4_busy_q;
    if (accept_i && c0_tx) tx_busy_o[req_i.thread] = 1'b1;
    if (c1_valid_q && c1_tx_q) tx_busy_o[c1_req_q.thread] = 1'b1;
    if (c2_valid_q && c2_tx_q) tx_busy_o[c2_req_q.thread] = 1'b1;
    if (c3_valid_q && c3_tx_q) tx_busy_o[c3_req_q.thread] = 1'b1;
  end

  if (NumThreads != 2) begin : g_thread_check
    $error("a local conflict pairs each thread with exactly one other");
  end

`ifndef SYNTHESIS
  logic [2:0] accepted_q;
  load_id_t [3:0] accepted_id_q;
  logic hit_done_q;
  logic error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      accepted_id_q <= '0;
      hit_done_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      accepted_q <= {accepted_q[1:0], accept_i};
      accepted_id_q <= {accepted_id_q[2:0], req_i.id};
      hit_done_q <= c2_hit_done;
      error_q <= c3_error;
    end
  end

  // a hit accepted in cycle t answers in t+4, corrected or not
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accepted_q[2] && hit_done_q && c3_valid_q && c3_live
      |=> rsp_valid_o && (rsp_o.status == LoadOk || error_q) && rsp_o.id == accepted_id_q[3]);

  // a poisoned word gives no data, and a transactional load replays and aborts its thread
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && rsp_o.status == LoadError |-> rsp_o.data == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) c3_error |-> c3_respond);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c3_error_abort |-> abort_d[c3_req_q.thread].valid &&
                         abort_d[c3_req_q.thread].cause == CauseError);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c3_error_abort |=> rsp_o.status == LoadReplay && abort_o[rsp_o.thread].cause == CauseError);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c3_error && !c3_tx_q && !c3_refetch |=> rsp_o.status == LoadError);
  assert property (@(posedge clk_i) disable iff (!rst_ni) c3_refetch |=> rsp_o.status == LoadReplay);
  assert property (@(posedge clk_i) disable iff (!rst_ni) report_d.valid |-> c3_respond);

  // an uncorrectable word aborts every active holder of the line, a clean poisoned one no other
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_lost_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        c3_word_used && c3_uncorrectable && c3_holders_q[thread] && tx_state_i[thread].active
        |=> abort_o[thread].valid && abort_o[thread].cause == CauseError &&
            abort_o[thread].line == line_of($past(c3_req_q.addr)));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        c3_word_used && !c3_uncorrectable && c3_req_q.thread != thread_t'(thread)
        |-> abort_d[thread] == c2_abort[thread]);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(c3_respond && fill_take));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_take && fill_drop |=> !rsp_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_read_set_o |-> c2_epoch_q == tx_state_i[tag_thread_o].epoch
                         && !tx_abort_i[tag_thread_o]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      miss_req_o.valid && miss_req_o.tx |-> miss_req_o.epoch == tx_state_i[miss_req_o.thread].epoch
                                            && !tx_abort_i[miss_req_o.thread]);
  // from the second reset cycle, because a reset that is low from time zero
  // reaches these flops only at the first clock edge in simulation
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !fill_rsp_ready_o);

  // refusals only under older wins and never beside an abort
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refuse_take_o |-> older_wins_i && refuse_allowed_i && !tx_state_i[c2_other].draining);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refuse_take_o |-> c2_abort == '0 && c2_action == ActionReplay);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(refuse_take_o && refuse_release_o.valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !older_wins_i |-> !refuse_query_o.valid && !refuse_take_o && !refuse_release_o.valid);

  // one winning load aborts a holder at most once, and the holder stays off the kept line
  assert property (@(posedge clk_i) disable iff (!rst_ni) c2_win |-> !c2_same_win && !c2_peer_win);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_read_set_o |-> !line_reserved(reserve_i, tag_thread_o, c2_line));
`endif

endmodule

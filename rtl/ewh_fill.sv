module ewh_fill
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumThreads = Threads,
    localparam int unsigned Entries = Cfg.MshrEntries,
    localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned Slots = Cfg.FillBuffers,
    localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                        install_valid_i,
    output logic                        install_ready_o,
    input  logic       [EntryWidth-1:0] install_entry_i,
    input  logic       [ SlotWidth-1:0] install_slot_i,
    input  line_addr_t                  install_line_i,
    input  thread_t                     install_thread_i,
    input  logic                        install_tx_i,
    input  mesi_e                       install_grant_i,

    input logic [Entries-1:0]                   entry_live_i,
    input logic [Entries-1:0]                   entry_load_i,
    input logic [Entries-1:0][  NumThreads-1:0] entry_own_i,
    input logic [  Slots-1:0][   LineWidth-1:0] slot_data_i,
    input logic [  Slots-1:0][WordsPerLine-1:0] slot_poison_i,

    output logic                  done_valid_o,
    output logic [EntryWidth-1:0] done_entry_o,
    output logic                  done_retry_o,

    output ctrl_req_t                                   ctrl_req_o,
    input  logic                                        ctrl_gnt_i,
    output logic                                        ctrl_lookup_o,
    output set_t                                        ctrl_set_o,
    output tag_t                                        ctrl_tag_o,
    // verilator lint_off UNUSEDSIGNAL
    // the state of a hit way is replaced by the grant
    input  lookup_result_t                              ctrl_result_i,
    // verilator lint_on UNUSEDSIGNAL
    output thread_t                                     victim_thread_o,
    output logic           [  Ways-1:0]                 victim_mask_o,
    input  victim_t                                     victim_i,
    output state_update_t                               ctrl_update_o,
    output line_access_t                                access_o,
    input  logic           [Macros-1:0][ChunkWidth-1:0] macro_rdata_i,
    input  chunk_meta_t    [Macros-1:0]                 macro_rmeta_i,

    output logic                         wb_push_valid_o,
    input  logic                         wb_push_ready_i,
    output wb_push_t                     wb_push_o,
    input  logic     [Cfg.WbEntries-1:0] wb_busy_i,

    output logic       [NumThreads-1:0] own_grant_o,
    output line_addr_t                  own_grant_line_o,

    input tx_state_t [NumThreads-1:0] tx_state_i,
    input logic      [NumThreads-1:0] committing_i,
    input age_t      [NumThreads-1:0] tx_age_i,
    input logic                       thread0_older_i,
    // verilator lint_off UNUSEDSIGNAL
    // the budget is read by the agents that own a refusal tracker port
    input mode_cfg_t                  mode_i,
    // verilator lint_on UNUSEDSIGNAL

    output abort_req_t [NumThreads-1:0] abort_o,
    output reserve_t   [NumThreads-1:0] reserve_o,
    input  reserve_t   [NumThreads-1:0] drain_reserve_i,
    output logic       [NumThreads-1:0] sig_insert_o,
    output line_addr_t                  sig_insert_line_o,
    output line_addr_t                  sig_query_line_o,
    input  logic       [NumThreads-1:0] sig_query_hit_i,
    input  logic       [NumThreads-1:0] candidate_write_i,

    output ecc_report_t report_o
);

  localparam int unsigned WbEntries = Cfg.WbEntries;
  localparam int unsigned WbCountWidth = $clog2(WbEntries + 1);
  localparam int unsigned BackoffWidth = $clog2(Cfg.ReserveWait + 1);

  typedef struct packed {
    logic                  valid;
    logic [EntryWidth-1:0] entry;
    logic [SlotWidth-1:0]  slot;
    line_addr_t            line;
    thread_t               thread;
    logic                  tx;
    mesi_e                 grant;
  } op_t;

  typedef struct packed {
    logic                  valid;
    logic [EntryWidth-1:0] entry;
    logic [SlotWidth-1:0]  slot;
    line_addr_t            line;
    logic                  install;
    way_t                  way;
    logic                  dirty;
    line_addr_t            victim_line;
    logic [NumThreads-1:0] own_grant;
    logic                  retry;
    logic [NumThreads-1:0] victim_read;
  } result_t;

  // fill that aborted a holder and waits for its retry, by aborted thread
  typedef struct packed {
    logic                  valid;
    logic [EntryWidth-1:0] entry;
    line_addr_t            line;
  } win_t;

  op_t arm_q;
  op_t c1_q;
  op_t c2_q;
  result_t c3_q;
  abort_req_t [NumThreads-1:0] abort_q;
  win_t [NumThreads-1:0] win_q;
  logic [BackoffWidth-1:0] backoff_q;

  // request for the control port
  logic [WbCountWidth-1:0] wb_free;
  logic wb_room;
  logic request;
  logic granted;
  set_t arm_set;

  always_comb begin
    wb_free = '0;
    for (int index = 0; index < WbEntries; index++) begin
      wb_free = wb_free + WbCountWidth'(!wb_busy_i[index]);
    end
  end

  // a dirty victim is pushed three cycles after the grant, so an op starts only while
  // the write-back buffer has an entry left over after the push of the op before it.
  assign wb_room = (c3_q.valid && c3_q.dirty) ? (wb_free >= WbCountWidth'(2)) : wb_push_ready_i;
  assign request = arm_q.valid && !c1_q.valid && !c2_q.valid && wb_room;
  assign granted = request && ctrl_gnt_i;
  assign arm_set = set_of(arm_q.line);

  always_comb begin
    ctrl_req_o = '0;
    ctrl_req_o.valid = request;
    ctrl_req_o.tag_port = 1'b1;
    ctrl_req_o.macros_first = line_macros(arm_set);
    ctrl_req_o.macros_second = line_macros(arm_set);
  end

  assign install_ready_o = !arm_q.valid && (backoff_q == '0);

  // C1 tag read and signature query
  assign ctrl_lookup_o = c1_q.valid;
  assign ctrl_set_o = c1_q.valid ? set_of(c1_q.line) : '0;
  assign sig_query_line_o = c1_q.valid ? c1_q.line : '0;

  // C2 decision on the live state
  set_t c2_set;
  logic [EntryWidth-1:0] c2_entry;
  logic c2_live;
  logic c2_load;
  logic [NumThreads-1:0] c2_own;
  logic c2_hit;
  logic c2_tag_error;
  logic c2_way_found;
  logic c2_install;
  logic c2_defer;
  logic c2_drop;
  logic c2_evict;
  logic c2_dirty;
  way_t c2_way;
  line_addr_t c2_victim_line;
  logic c2_wants_write;
  logic c2_requester_older;
  logic [NumThreads-1:0] c2_holder;
  logic [NumThreads-1:0] c2_holder_wins;
  logic c2_lost;
  logic [NumThreads-1:0] c2_read_set;
  logic [NumThreads-1:0] c2_write_set;
  logic [NumThreads-1:0] c2_own_grant;
  logic [NumThreads-1:0] c2_spilled;
  logic [NumThreads-1:0] c2_capacity;
  line_addr_t c2_capacity_line;
  logic [Ways-1:0] c2_mask;

  assign c2_set = set_of(c2_q.line);
  assign c2_entry = c2_q.entry;
  assign c2_live = entry_live_i[c2_entry];
  assign c2_load = entry_load_i[c2_entry];
  assign c2_own = entry_own_i[c2_entry];
  assign c2_hit = ctrl_result_i.hit;

  // a tag error leaves the lookup and the victim unused, and the fill waits in its buffer
  assign c2_tag_error = c2_q.valid && ctrl_result_i.tag_error;
  assign c2_way_found = c2_hit || victim_i.valid;
  assign c2_install = c2_way_found && !c2_defer && !c2_tag_error;
  assign c2_drop = !c2_way_found && c2_q.tx && !c2_live && !c2_tag_error;
  assign c2_evict = !c2_hit && victim_i.valid && (victim_i.state != MesiI) && !c2_defer &&
      !c2_tag_error;
  assign c2_dirty = c2_evict && (victim_i.state == MesiM);
  assign c2_way = c2_hit ? ctrl_result_i.way : victim_i.way;
  assign c2_victim_line = {victim_i.tag, c2_set};
  assign c2_mask = (mode_i.capacity == CapacityWayMasks) ? mode_i.way_mask[c2_q.thread] : '1;

  // the W bit of a ReadUnique install meets the other thread's R bit, signature and W bit,
  // on a present line (an upgrade) or one installed into a new way. The fill cannot be refused
  // and retried, so a requester that would be refused aborts instead and the line is installed
  // without W.
  assign c2_wants_write = c2_q.tx && c2_live && c2_own[c2_q.thread];

  // The retry of a fill that aborted a holder ignores that holder's signature hit on the line,
  // and so does any fill of a line that the drain keeps from the holder. The holder has not
  // read such a line since its abort, so the hit is a false positive.
  logic [NumThreads-1:0] c2_same_win;
  logic [NumThreads-1:0] c2_drain_kept;
  logic [NumThreads-1:0] c2_win_busy;
  logic [NumThreads-1:0] c2_sig_hit;
  logic [NumThreads-1:0] c2_keep;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      c2_same_win[thread] = win_q[thread].valid && (win_q[thread].entry == c2_entry) &&
          (win_q[thread].line == c2_q.line);
      c2_drain_kept[thread] = drain_reserve_i[thread].valid &&
          (drain_reserve_i[thread].line == c2_q.line);
      c2_win_busy[thread] = win_q[thread].valid && !c2_same_win[thread];
      c2_sig_hit[thread] = sig_query_hit_i[thread] && !c2_same_win[thread] &&
          !c2_drain_kept[thread];
    end
  end

  // two ages never compare equal, so one order bit serves both directions
  assign c2_requester_older = (c2_q.thread == thread_t'(0)) == thread0_older_i;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      // a holder at its commit point counts as committed, so only its W bit meets the fill
      c2_holder[thread] = c2_wants_write && (thread_t'(thread) != c2_q.thread) &&
          ((tx_state_i[thread].active && !committing_i[thread] &&
            (c2_sig_hit[thread] ||
             (c2_hit && (ctrl_result_i.read[thread] || ctrl_result_i.write[thread])))) ||
           ((tx_state_i[thread].draining || committing_i[thread]) &&
            c2_hit && ctrl_result_i.write[thread]));
      c2_holder_wins[thread] = c2_holder[thread] && (tx_state_i[thread].draining ||
          committing_i[thread] ||
          ((mode_i.policy == PolicyOlderWins) && !c2_requester_older));
    end
  end

  assign c2_lost = |c2_holder_wins;

  // A fill that aborts a holder is retried, and installs once the abort has landed.
  assign c2_defer = c2_way_found && !c2_lost && (c2_holder != '0) && !c2_tag_error;

  logic [NumThreads-1:0] c2_abortable;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      c2_abortable[thread] = tx_state_i[thread].active && !tx_state_i[thread].draining &&
          !committing_i[thread];
    end
  end

  always_comb begin
    c2_read_set = '0;
    c2_write_set = '0;
    c2_own_grant = '0;
    c2_capacity = '0;
    c2_spilled = '0;
    c2_capacity_line = c2_q.line;

    if (c2_install) begin
      c2_read_set[c2_q.thread]  = c2_q.tx && c2_live && c2_load;
      c2_write_set[c2_q.thread] = c2_wants_write && !c2_lost;
      if (c2_q.tx) begin
        c2_own_grant = c2_write_set;
      end else begin
        c2_own_grant = c2_own;
      end
    end

    for (int thread = 0; thread < NumThreads; thread++) begin
      // a holder already kept from another fill's line is left alone, and this fill retries
      c2_keep[thread] = c2_q.valid && c2_defer && c2_holder[thread] && !c2_win_busy[thread];
      c2_spilled[thread]  = c2_evict && victim_i.read[thread];
    end

    // read-set lines leaving the cache
    if (c2_evict && (mode_i.overflow == OverflowAbort)) begin
      c2_capacity = c2_spilled;
      c2_capacity_line = c2_victim_line;
    end

    // no evictable way
    if (!c2_way_found && !c2_drop && !c2_tag_error) begin
      if (c2_q.tx) begin
        c2_capacity[c2_q.thread] = 1'b1;
      end else begin
        c2_capacity = c2_abortable & candidate_write_i;
      end
    end
  end

  assign victim_thread_o = c2_q.valid ? c2_q.thread : '0;
  assign victim_mask_o = c2_q.valid ? c2_mask : '0;
  assign ctrl_tag_o = c2_q.valid ? tag_of(c2_q.line) : '0;

  always_comb begin
    ctrl_update_o = '0;
    if (c2_q.valid && c2_install) begin
      ctrl_update_o.valid = 1'b1;
      ctrl_update_o.set = c2_set;
      ctrl_update_o.way = c2_way;
      ctrl_update_o.tag_write = !c2_hit;
      ctrl_update_o.tag = tag_of(c2_q.line);
      ctrl_update_o.state_write = 1'b1;
      ctrl_update_o.state = c2_q.grant;
      ctrl_update_o.read_set = c2_read_set;
      ctrl_update_o.write_set = c2_write_set;
      ctrl_update_o.read_clear = c2_hit ? '0 : ~c2_read_set;
      ctrl_update_o.write_clear = c2_hit ? '0 : ~c2_write_set;
      ctrl_update_o.touch = 1'b1;
    end
  end

  // the evicted line goes into the signature in the cycle it leaves the cache, so a
  // snoop or drain lookup decided in the next cycle already sees it.
  assign sig_insert_o = (c2_q.valid && (mode_i.overflow == OverflowSpill)) ? c2_spilled : '0;
  assign sig_insert_line_o = c2_q.valid ? c2_victim_line : '0;

  // victim read in C2, fill write in C3
  set_t c3_set;
  chunk_meta_t [ChunksPerLine-1:0] install_meta;

  assign c3_set = set_of(c3_q.line);

  for (genvar word = 0; word < WordsPerLine; word++) begin : g_install_encode
    logic poison;
    logic [DataCheckWidth-1:0] check;

    assign poison = slot_poison_i[c3_q.slot][word];

    ewh_secded_enc #(
        .PayloadWidth(DataPayloadWidth),
        .CheckWidth  (DataCheckWidth),
        .Columns     (DataCodeColumns)
    ) u_encode (
        .payload_i({poison, slot_data_i[c3_q.slot][word*WordWidth+:WordWidth]}),
        .check_o  (check)
    );

    assign install_meta[word/WordsPerChunk][word%WordsPerChunk].poison = poison;
    assign install_meta[word/WordsPerChunk][word%WordsPerChunk].check  = check;
  end

  always_comb begin
    access_o = '0;
    if (c2_q.valid && c2_dirty) begin
      access_o.valid = 1'b1;
      access_o.set_low = c2_set[1:0];
      access_o.banks = '1;
      access_o.row = row_of(c2_set, victim_i.way);
    end else if (c3_q.valid && c3_q.install) begin
      access_o.valid = 1'b1;
      access_o.write = 1'b1;
      access_o.set_low = c3_set[1:0];
      access_o.banks = '1;
      access_o.row = row_of(c3_set, c3_q.way);
      for (int bank = 0; bank < ChunksPerLine; bank++) begin
        access_o.data[bank] = slot_data_i[c3_q.slot][bank*ChunkWidth+:ChunkWidth];
      end
      access_o.meta = install_meta;
    end
  end

  // C3 eviction push, every word corrected
  logic [LineWidth-1:0] victim_raw;
  chunk_meta_t [ChunksPerLine-1:0] victim_meta;
  logic [LineWidth-1:0] victim_data;
  logic [WordsPerLine-1:0] victim_poison;
  logic victim_error;
  logic victim_uncorrectable;
  logic victim_lost;
  logic [WordIndexWidth-1:0] victim_word;
  logic [MaxCheckWidth-1:0] victim_syndrome;

  always_comb begin
    for (int bank = 0; bank < ChunksPerLine; bank++) begin
      victim_raw[bank*ChunkWidth+:ChunkWidth] = macro_rdata_i[{bank[1:0], c3_q.victim_line[1:0]}];
      victim_meta[bank] = macro_rmeta_i[{bank[1:0], c3_q.victim_line[1:0]}];
    end
  end

  ewh_line_check u_victim_check (
      .data_i(victim_raw),
      .meta_i(victim_meta),
      .data_o(victim_data),
      .poison_o(victim_poison),
      .error_o(victim_error),
      .uncorrectable_o(victim_uncorrectable),
      .lost_o(victim_lost),
      .word_o(victim_word),
      .syndrome_o(victim_syndrome)
  );

  always_comb begin
    wb_push_valid_o = c3_q.valid && c3_q.dirty;
    wb_push_o = '0;
    wb_push_o.write_clean = 1'b0;
    wb_push_o.line = c3_q.victim_line;
    wb_push_o.data = victim_data;
    wb_push_o.poison = victim_poison;
  end

  // the report leaves from a flop a cycle after the push
  ecc_report_t report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
    end else begin
      report_q <= '0;
      if (wb_push_valid_o && victim_error) begin
        report_q.valid <= 1'b1;
        report_q.uncorrectable <= victim_uncorrectable;
        report_q.set <= c3_set;
        report_q.way <= c3_q.way;
        report_q.word <= victim_word;
        report_q.syndrome <= victim_syndrome;
        report_q.line_known <= 1'b1;
        report_q.line <= c3_q.victim_line;
      end
    end
  end

  assign report_o = report_q;

  assign own_grant_o = c3_q.valid ? c3_q.own_grant : '0;
  assign own_grant_line_o = (c3_q.valid && (c3_q.own_grant != '0)) ? c3_q.line : '0;

  assign done_valid_o = c3_q.valid;
  assign done_entry_o = c3_q.entry;
  assign done_retry_o = c3_q.retry;

  assign abort_o = abort_q;

  // a kept line is released when its fill installs or is dropped
  win_t [NumThreads-1:0] win_d;

  always_comb begin
    win_d = win_q;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (c2_q.valid && c2_same_win[thread] && (c2_install || c2_drop)) begin
        win_d[thread] = '0;
      end
      // only a deferring fill keeps a line, one that loses installs at once
      if (c2_keep[thread]) begin
        win_d[thread].valid = 1'b1;
        win_d[thread].entry = c2_entry;
        win_d[thread].line = c2_q.line;
      end
      reserve_o[thread].valid = win_q[thread].valid;
      reserve_o[thread].line = win_q[thread].line;
    end
  end

  // stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q <= '0;
      c1_q <= '0;
      c2_q <= '0;
      c3_q <= '0;
      abort_q <= '0;
      win_q <= '0;
      backoff_q <= '0;
    end else begin
      if (install_valid_i && install_ready_o) begin
        arm_q.valid <= 1'b1;
        arm_q.entry <= install_entry_i;
        arm_q.slot <= install_slot_i;
        arm_q.line <= install_line_i;
        arm_q.thread <= install_thread_i;
        arm_q.tx <= install_tx_i;
        arm_q.grant <= install_grant_i;
      end else if (granted) begin
        arm_q.valid <= 1'b0;
      end

      c1_q <= granted ? arm_q : '0;
      c2_q <= c1_q;
      win_q <= win_d;

      c3_q <= '0;
      if (c2_q.valid) begin
        c3_q.valid <= 1'b1;
        c3_q.entry <= c2_entry;
        c3_q.slot <= c2_q.slot;
        c3_q.line <= c2_q.line;
        c3_q.install <= c2_install;
        c3_q.way <= c2_way;
        c3_q.dirty <= c2_dirty;
        c3_q.victim_line <= c2_victim_line;
        c3_q.own_grant <= c2_own_grant;
        c3_q.retry <= !c2_install && !c2_drop;
        c3_q.victim_read <= c2_dirty ? victim_i.read : '0;
      end

      // An uncorrectable word of a written-back victim aborts the victim's readers. One op is in
      // flight from grant to fill write, so this C3 abort never meets a C2 decision.
      for (int thread = 0; thread < NumThreads; thread++) begin
        abort_q[thread] <= '0;
        if (wb_push_valid_o && victim_lost && c3_q.victim_read[thread] &&
            tx_state_i[thread].active) begin
          abort_q[thread].valid <= 1'b1;
          abort_q[thread].cause <= CauseError;
          abort_q[thread].line  <= c3_q.victim_line;
          abort_q[thread].epoch <= tx_state_i[thread].epoch;
        end else if (c2_keep[thread] || (c2_q.valid && c2_install && c2_lost &&
                                c2_q.thread == thread_t'(thread))) begin
          abort_q[thread].valid <= 1'b1;
          abort_q[thread].cause <= CauseConflict;
          abort_q[thread].line  <= c2_q.line;
          abort_q[thread].epoch <= tx_state_i[thread].epoch;
          abort_q[thread].winner_tx <= 1'b1;
        end else if (c2_q.valid && c2_capacity[thread]) begin
          abort_q[thread].valid <= 1'b1;
          abort_q[thread].cause <= CauseCapacity;
          abort_q[thread].line  <= c2_capacity_line;
          abort_q[thread].epoch <= tx_state_i[thread].epoch;
        end
      end

      // A retried install without a way waits for the capacity aborts it raised to take effect.
      // One that waits for a holder's abort comes back at once, to meet the line before the
      // aborted holder can begin again and read it.
      if (c2_q.valid && !c2_way_found && !c2_drop && !c2_tag_error) begin
        backoff_q <= BackoffWidth'(Cfg.ReserveWait);
      end else if (backoff_q != '0) begin
        backoff_q <= backoff_q - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // one op from grant to fill write
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {c1_q.valid, c2_q.valid, c3_q.valid}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_gnt_i |-> ctrl_req_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_push_valid_o |-> wb_push_ready_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arm_q.valid && !granted |=> arm_q.valid && $stable(
      arm_q
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_q.valid |-> (c2_q.grant == MesiS) || (c2_q.grant == MesiE));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_q.valid && (c2_own != '0) |-> (c2_q.grant == MesiE));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_q.valid && c2_wants_write |-> (c2_holder_wins & ~c2_holder) == '0);

  // the age order read by a decision is that of the ages one cycle earlier
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_q.valid && (c2_holder != '0) |->
      thread0_older_i == age_older(
      $past(tx_age_i[0]), $past(tx_age_i[1])
  ));

  // a plain fill with no evictable way finds a W line in every candidate way
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_q.valid && !c2_way_found && !c2_q.tx |-> candidate_write_i != '0);

  // an uncorrectable word of a written-back victim aborts its active readers in the next cycle
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_lost_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wb_push_valid_o && victim_lost && c3_q.victim_read[thread] && tx_state_i[thread].active
        |=> abort_o[thread].valid && abort_o[thread].cause == CauseError &&
            abort_o[thread].line == $past(c3_q.victim_line));
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_lost && wb_push_valid_o |->
      victim_error);

  // one fill aborts a holder at most once
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_win_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        c2_keep[thread] |-> !c2_same_win[thread]);
  end

  // a fill that aborts a holder changes nothing until a retry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_q.valid && c2_defer |-> !ctrl_update_o.valid && (sig_insert_o == '0));

  // a capacity abort of a plain fill only meets threads with W in the candidate ways
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_q.valid && !c2_way_found && !c2_q.tx |-> (c2_capacity & ~candidate_write_i) == '0);
`endif

endmodule

module ewh_snoop
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type fab_snp_t = ewh_pkg::fab_snp_t,
    parameter type fab_rsp_out_t = ewh_pkg::fab_rsp_out_t,
    parameter type fab_dat_out_t = ewh_pkg::fab_dat_out_t,
    localparam int unsigned NumThreads = Threads
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input core_id_t core_id_i,

    input  logic     snp_valid_i,
    output logic     snp_ready_o,
    input  fab_snp_t snp_i,

    output logic         rsp_valid_o,
    input  logic         rsp_ready_i,
    output fab_rsp_out_t rsp_o,

    output logic         dat_valid_o,
    input  logic         dat_ready_i,
    output fab_dat_out_t dat_o,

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

    output logic                          wb_lookup_o,
    output logic                          wb_cached_o,
    output line_addr_t                    wb_line_o,
    input  logic                          wb_hit_i,
    input  logic       [   LineWidth-1:0] wb_data_i,
    input  logic       [WordsPerLine-1:0] wb_poison_i,

    output line_addr_t  probe_line_o,
    // verilator lint_off UNUSEDSIGNAL
    // only the entry's owner and transaction matter to the refusal
    input  mshr_probe_t probe_i,
    // verilator lint_on UNUSEDSIGNAL

    output line_addr_t                  sig_query_line_o,
    input  logic       [NumThreads-1:0] sig_query_hit_i,

    input tx_state_t [NumThreads-1:0] tx_state_i,
    input logic      [NumThreads-1:0] committing_i,
    input age_t      [NumThreads-1:0] tx_age_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the policy is used here
    input mode_cfg_t                  mode_i,
    // verilator lint_on UNUSEDSIGNAL

    output abort_req_t [NumThreads-1:0] abort_o,

    output refuse_query_t                  refuse_query_o,
    input  logic                           refuse_allowed_i,
    output logic                           refuse_take_o,
    output logic          [NumThreads-1:0] refused_by_o,
    output refuse_query_t                  refuse_release_o,

    output ecc_report_t report_o
);

  // a snoop holds its entry from acceptance until its answer and data have left
  localparam int unsigned Entries = 4;
  localparam int unsigned EntryWidth = $clog2(Entries);

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [SnoopIdWidth-1:0] snoop_id_t;
  typedef logic [LineWidth-1:0] line_data_t;
  typedef logic [WordsPerLine-1:0] line_poison_t;

  if (Entries != 2 ** EntryWidth) begin : g_entries_check
    $error("the snoop entry count must be a power of two");
  end

  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // entries
  logic [Entries-1:0] entry_valid_q;
  logic [Entries-1:0] issued_q;
  logic [Entries-1:0] decided_q;
  logic [Entries-1:0] settled_q;
  logic [Entries-1:0] has_data_q;
  logic [Entries-1:0] rsp_done_q;
  logic [Entries-1:0] dat_done_q;
  fab_snp_op_e [Entries-1:0] op_q;
  snoop_id_t [Entries-1:0] id_q;
  line_addr_t [Entries-1:0] line_q;
  age_t [Entries-1:0] age_q;
  logic [Entries-1:0] tx_q;
  fab_rsp_out_op_e [Entries-1:0] answer_q;
  line_data_t [Entries-1:0] data_q;
  line_poison_t [Entries-1:0] poison_q;

  entry_t alloc_ptr_q;
  entry_t issue_ptr_q;
  entry_t rsp_ptr_q;
  entry_t dat_ptr_q;
  logic dat_beat_q;

  logic accept;
  logic issue;
  logic rsp_take;
  logic dat_take;
  logic dat_pending;
  logic dat_skip;
  logic [Entries-1:0] entry_free;

  assign snp_ready_o = ready_q && !entry_valid_q[alloc_ptr_q];
  assign accept = snp_valid_i && snp_ready_o;

  // control-port request, one line read per snoop
  set_t issue_set;

  assign issue_set = set_of(line_q[issue_ptr_q]);

  always_comb begin
    ctrl_req_o = '0;
    if (entry_valid_q[issue_ptr_q] && !issued_q[issue_ptr_q]) begin
      ctrl_req_o.valid = 1'b1;
      ctrl_req_o.tag_port = 1'b1;
      ctrl_req_o.macros_first = line_macros(issue_set);
    end
  end

  assign issue = ctrl_req_o.valid && ctrl_gnt_i;

  // pipeline
  logic   c1_valid_q;
  entry_t c1_entry_q;
  logic   c2_valid_q;
  entry_t c2_entry_q;
  logic   c3_valid_q;
  entry_t c3_entry_q;
  logic   c3_from_cache_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_entry_q <= '0;
      c2_valid_q <= 1'b0;
      c2_entry_q <= '0;
      c3_valid_q <= 1'b0;
      c3_entry_q <= '0;
    end else begin
      c1_valid_q <= issue;
      c1_entry_q <= issue_ptr_q;
      c2_valid_q <= c1_valid_q;
      c2_entry_q <= c1_entry_q;
      c3_valid_q <= c2_valid_q;
      c3_entry_q <= c2_entry_q;
    end
  end

  // C1 tag read
  assign ctrl_lookup_o = c1_valid_q;
  assign ctrl_set_o = c1_valid_q ? set_of(line_q[c1_entry_q]) : '0;

  // C1 age compares and tracker query
  age_t c1_age;
  logic [NumThreads-1:0] c1_older;
  logic [NumThreads-1:0] c2_older_q;

  assign c1_age = age_q[c1_entry_q];

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      c1_older[thread] = c1_valid_q && (mode_i.policy == PolicyOlderWins) &&
          tx_state_i[thread].active && age_older(tx_age_i[thread], c1_age);
    end
  end

  // A thread that makes an outer BEGIN in C1 is no candidate there. It is active in C2 but
  // holds no R, W or signature bit yet, so it cannot meet the snoop and needs no age compare.
  always_comb begin
    refuse_query_o = '0;
    refuse_query_o.valid = c1_older != '0;
    refuse_query_o.requester = c1_age;
    refuse_query_o.line = line_q[c1_entry_q];
    for (int thread = NumThreads - 1; thread >= 0; thread--) begin
      if (c1_older[thread]) begin
        refuse_query_o.holder = thread_t'(thread);
      end
    end
  end

  // A holder whose own transactional request of the line is in the MSHR file waits at the home
  // node behind this snoop's request, so a refusal could only end when the budget runs out.
  logic [NumThreads-1:0] c1_waits;
  logic [NumThreads-1:0] c2_waits_q;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      c1_waits[thread] = c1_valid_q && probe_i.hit && probe_i.tx &&
          (probe_i.thread == thread_t'(thread));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_older_q <= '0;
      c2_waits_q <= '0;
    end else begin
      c2_older_q <= c1_older;
      c2_waits_q <= c1_waits;
    end
  end

  // C2 decision on the live state
  line_addr_t c2_line;
  set_t c2_set;
  logic c2_unique;
  logic [NumThreads-1:0] holds_read;
  logic [NumThreads-1:0] holds_write;
  logic [NumThreads-1:0] committed_write;
  logic [NumThreads-1:0] commits;
  logic [NumThreads-1:0] meets;
  logic [NumThreads-1:0] defends;
  logic [NumThreads-1:0] loses;
  logic tag_error;
  logic retry;
  logic refused;
  logic budget_left;
  logic refuse_now;
  logic speculative;
  logic line_valid;
  logic from_cache;
  logic from_wb;
  logic change_state;
  fab_rsp_out_op_e answer;

  assign c2_line = line_q[c2_entry_q];
  assign c2_set = set_of(c2_line);
  assign c2_unique = op_q[c2_entry_q] == SnpUnique;

  // A thread at its commit point in this cycle counts as committed, so an abort decided here,
  // which leaves a cycle late, never meets a commit point.
  assign commits = committing_i;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      holds_read[thread] = ctrl_result_i.hit && ctrl_result_i.read[thread];
      holds_write[thread] = ctrl_result_i.hit && ctrl_result_i.write[thread];
      committed_write[thread] = holds_write[thread] &&
          (!tx_state_i[thread].active || commits[thread]);
      meets[thread] = tx_state_i[thread].active && !commits[thread] &&
          (holds_write[thread] || (c2_unique && (holds_read[thread] || sig_query_hit_i[thread])));
    end
  end

  // A W line left by a committed transaction is held until its drain ends. A lookup with a tag
  // error is not used, so the snoop is answered SnpRetry without a refusal.
  assign tag_error = c2_valid_q && ctrl_result_i.tag_error;
  assign retry = |committed_write || tag_error;

  // an older holder refuses within the budget, and past it refuses only a transactional requester
  assign defends = meets & c2_older_q;
  assign budget_left = refuse_allowed_i;
  assign refused = !retry && (defends != '0) && (budget_left || tx_q[c2_entry_q]);
  assign refuse_now = tx_q[c2_entry_q] && ((defends & c2_waits_q) != '0);

  // every other holder that the snoop meets aborts, unless the snoop is held off
  assign loses = (retry || refused) ? '0 : meets;

  // a losing holder's W line carries speculative data and is answered as invalid
  assign speculative = |(loses & holds_write);
  assign line_valid = ctrl_result_i.hit && !speculative && !tag_error;
  assign from_cache = line_valid && (ctrl_result_i.state == MesiM);
  assign from_wb = !line_valid && wb_hit_i;
  assign change_state = ctrl_result_i.hit && !retry && !refused &&
      (c2_unique || speculative || (ctrl_result_i.state != MesiS));

  always_comb begin
    if (retry) begin
      answer = RspSnpRetry;
    end else if (refused) begin
      answer = (budget_left && !refuse_now) ? RspSnpRetry : RspSnpRefuse;
    end else if (from_cache || from_wb) begin
      answer = RspSnpAckData;
    end else begin
      answer = RspSnpAck;
    end
  end

  always_comb begin
    ctrl_update_o = '0;
    if (c2_valid_q && change_state) begin
      ctrl_update_o.valid = 1'b1;
      ctrl_update_o.set = c2_set;
      ctrl_update_o.way = ctrl_result_i.way;
      ctrl_update_o.state_write = 1'b1;
      if (c2_unique || speculative) begin
        ctrl_update_o.state = MesiI;
        ctrl_update_o.read_clear = '1;
        ctrl_update_o.write_clear = '1;
      end else begin
        ctrl_update_o.state = MesiS;
      end
    end
  end

  // Aborts leave from flops in C3, each with the epoch it was decided in. The manager drops one
  // whose thread another cause aborted in C2. An uncorrectable word that the snoop in C3 sends
  // aborts the line's holders that did not lose, ahead of the C2 decision of the next snoop.
  abort_req_t [NumThreads-1:0] abort_q;
  logic [NumThreads-1:0] c3_holders_q;
  logic [NumThreads-1:0] c3_lost;
  logic cache_lost;
  line_addr_t c3_line;

  assign c3_line = line_q[c3_entry_q];

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      c3_lost[thread] = c3_from_cache_q && cache_lost && c3_holders_q[thread] &&
          tx_state_i[thread].active;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
      c3_holders_q <= '0;
    end else begin
      c3_holders_q <= (c2_valid_q && from_cache) ? (holds_read | holds_write) & ~loses : '0;
      for (int thread = 0; thread < NumThreads; thread++) begin
        abort_q[thread] <= '0;
        if (c3_lost[thread]) begin
          abort_q[thread].valid <= 1'b1;
          abort_q[thread].cause <= CauseError;
          abort_q[thread].line <= c3_line;
          abort_q[thread].epoch <= tx_state_i[thread].epoch;
        end else if (c2_valid_q && loses[thread]) begin
          abort_q[thread].valid <= 1'b1;
          abort_q[thread].cause <= CauseConflict;
          abort_q[thread].line <= c2_line;
          abort_q[thread].epoch <= tx_state_i[thread].epoch;
          abort_q[thread].winner_tx <= tx_q[c2_entry_q];
        end
      end
    end
  end

  assign abort_o = abort_q;

  // C2 line read, write-back, signature and MSHR lookups
  always_comb begin
    access_o = '0;
    if (c2_valid_q) begin
      access_o.valid = 1'b1;
      access_o.set_low = c2_set[1:0];
      access_o.banks = '1;
      access_o.row = row_of(c2_set, ctrl_result_i.way);
    end
  end

  assign ctrl_tag_o = c2_valid_q ? tag_of(c2_line) : '0;
  assign wb_lookup_o = c2_valid_q && !tag_error;
  assign wb_cached_o = c2_valid_q && line_valid && !retry && !refused;
  assign wb_line_o = c2_valid_q ? c2_line : '0;
  assign sig_query_line_o = c1_valid_q ? line_q[c1_entry_q] : '0;
  assign probe_line_o = c1_valid_q ? line_q[c1_entry_q] : '0;

  way_t c3_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c3_from_cache_q <= 1'b0;
      c3_way_q <= '0;
    end else begin
      c3_from_cache_q <= c2_valid_q && from_cache;
      c3_way_q <= ctrl_result_i.way;
    end
  end

  // C3 line data from the macros, every word corrected. Only a dirty line is sent, so a clean
  // line's words are never checked and its answer carries no data, as for an invalid line.
  line_data_t cache_raw;
  chunk_meta_t [ChunksPerLine-1:0] cache_meta;
  line_data_t cache_line;
  line_poison_t cache_poison;
  logic cache_error;
  logic cache_uncorrectable;
  logic [WordIndexWidth-1:0] cache_word;
  logic [MaxCheckWidth-1:0] cache_syndrome;
  logic [1:0] c3_set_low;

  assign c3_set_low = line_q[c3_entry_q][1:0];

  always_comb begin
    for (int bank = 0; bank < ChunksPerLine; bank++) begin
      cache_raw[bank*ChunkWidth+:ChunkWidth] = macro_rdata_i[{bank[1:0], c3_set_low}];
      cache_meta[bank] = macro_rmeta_i[{bank[1:0], c3_set_low}];
    end
  end

  ewh_line_check u_line_check (
      .data_i(cache_raw),
      .meta_i(cache_meta),
      .data_o(cache_line),
      .poison_o(cache_poison),
      .error_o(cache_error),
      .uncorrectable_o(cache_uncorrectable),
      .lost_o(cache_lost),
      .word_o(cache_word),
      .syndrome_o(cache_syndrome)
  );

  ecc_report_t report_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
    end else begin
      report_q <= '0;
      if (c3_from_cache_q && cache_error) begin
        report_q.valid <= 1'b1;
        report_q.uncorrectable <= cache_uncorrectable;
        report_q.set <= set_of(line_q[c3_entry_q]);
        report_q.way <= c3_way_q;
        report_q.word <= cache_word;
        report_q.syndrome <= cache_syndrome;
        report_q.line_known <= 1'b1;
        report_q.line <= line_q[c3_entry_q];
      end
    end
  end

  assign report_o = report_q;

  // The write-back data is taken for every snoop and overwritten by cache data in C3, so
  // the late decision drives no enable of the wide registers.
  always_ff @(posedge clk_i) begin
    if (c2_valid_q) begin
      data_q[c2_entry_q]   <= wb_data_i;
      poison_q[c2_entry_q] <= wb_poison_i;
    end
    if (c3_from_cache_q) begin
      data_q[c3_entry_q]   <= cache_line;
      poison_q[c3_entry_q] <= cache_poison;
    end
  end

  // answers
  assign rsp_valid_o = entry_valid_q[rsp_ptr_q] && decided_q[rsp_ptr_q] && !rsp_done_q[rsp_ptr_q];
  assign rsp_take = rsp_valid_o && rsp_ready_i;

  always_comb begin
    rsp_o = '0;
    rsp_o.op = answer_q[rsp_ptr_q];
    rsp_o.source = core_id_i;
    rsp_o.id = id_q[rsp_ptr_q];
  end

  // data beats in snoop order, passing over entries without data
  assign dat_pending = entry_valid_q[dat_ptr_q] && settled_q[dat_ptr_q] && !dat_done_q[dat_ptr_q];
  assign dat_valid_o = dat_pending && has_data_q[dat_ptr_q];
  assign dat_skip = dat_pending && !has_data_q[dat_ptr_q];
  assign dat_take = dat_valid_o && dat_ready_i;

  always_comb begin
    dat_o = '0;
    dat_o.snoop = 1'b1;
    dat_o.source = core_id_i;
    dat_o.id = id_q[dat_ptr_q];
    dat_o.beat = dat_beat_q;
    dat_o.data = dat_beat_q ? data_q[dat_ptr_q][LineWidth-1:BeatWidth] :
        data_q[dat_ptr_q][BeatWidth-1:0];
    dat_o.mask = '1;
    dat_o.poison = dat_beat_q ? poison_q[dat_ptr_q][WordsPerLine-1:WordsPerBeat] :
        poison_q[dat_ptr_q][WordsPerBeat-1:0];
  end

  // an entry is free from the cycle after its last answer leaves
  logic [Entries-1:0] rsp_finish;
  logic [Entries-1:0] dat_finish;

  always_comb begin
    rsp_finish = rsp_done_q;
    dat_finish = dat_done_q;
    if (rsp_take) begin
      rsp_finish[rsp_ptr_q] = 1'b1;
    end
    if (dat_skip || (dat_take && dat_beat_q)) begin
      dat_finish[dat_ptr_q] = 1'b1;
    end
  end

  assign entry_free = entry_valid_q & rsp_finish & dat_finish;

  // entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      issued_q <= '0;
      decided_q <= '0;
      settled_q <= '0;
      has_data_q <= '0;
      rsp_done_q <= '0;
      dat_done_q <= '0;
      answer_q <= '0;
      alloc_ptr_q <= '0;
      issue_ptr_q <= '0;
      rsp_ptr_q <= '0;
      dat_ptr_q <= '0;
      dat_beat_q <= 1'b0;
    end else begin
      entry_valid_q <= entry_valid_q & ~entry_free;

      if (accept) begin
        entry_valid_q[alloc_ptr_q] <= 1'b1;
        issued_q[alloc_ptr_q] <= 1'b0;
        decided_q[alloc_ptr_q] <= 1'b0;
        settled_q[alloc_ptr_q] <= 1'b0;
        has_data_q[alloc_ptr_q] <= 1'b0;
        rsp_done_q[alloc_ptr_q] <= 1'b0;
        dat_done_q[alloc_ptr_q] <= 1'b0;
        alloc_ptr_q <= alloc_ptr_q + entry_t'(1);
      end

      if (issue) begin
        issued_q[issue_ptr_q] <= 1'b1;
        issue_ptr_q <= issue_ptr_q + entry_t'(1);
      end

      if (c2_valid_q) begin
        decided_q[c2_entry_q]  <= 1'b1;
        has_data_q[c2_entry_q] <= answer == RspSnpAckData;
        answer_q[c2_entry_q]   <= answer;
      end

      if (c3_valid_q) begin
        settled_q[c3_entry_q] <= 1'b1;
      end

      if (rsp_take) begin
        rsp_done_q[rsp_ptr_q] <= 1'b1;
        rsp_ptr_q <= rsp_ptr_q + entry_t'(1);
      end

      if (dat_skip || (dat_take && dat_beat_q)) begin
        dat_done_q[dat_ptr_q] <= 1'b1;
        dat_ptr_q <= dat_ptr_q + entry_t'(1);
      end

      if (dat_take) begin
        dat_beat_q <= !dat_beat_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      op_q[alloc_ptr_q]   <= snp_i.op;
      id_q[alloc_ptr_q]   <= snp_i.id;
      line_q[alloc_ptr_q] <= snp_i.line;
      age_q[alloc_ptr_q]  <= snp_i.age;
      tx_q[alloc_ptr_q]   <= snp_i.tx;
    end
  end

  // tracker take and release, both from flops in C3
  logic take;
  logic take_q;
  logic [NumThreads-1:0] refused_by_q;
  refuse_query_t release_q;

  assign take = c2_valid_q && refused && budget_left && !refuse_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
      refused_by_q <= '0;
      release_q <= '0;
    end else begin
      take_q <= take;
      refused_by_q <= take ? defends : '0;
      release_q.valid <= c2_valid_q && (answer != RspSnpRetry);
      release_q.requester <= age_q[c2_entry_q];
      release_q.line <= c2_line;
      release_q.holder <= '0;
    end
  end

  assign refuse_take_o = take_q;
  assign refused_by_o = refused_by_q;
  assign refuse_release_o = release_q;

`ifndef SYNTHESIS
  // answers hold until taken
  logic rsp_stall;
  logic dat_stall;

  assign rsp_stall = rsp_valid_o && !rsp_ready_i;
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_stall |=> rsp_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_stall |=> $stable(rsp_o));

  assign dat_stall = dat_valid_o && !dat_ready_i;
  assert property (@(posedge clk_i) disable iff (!rst_ni) dat_stall |=> dat_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) dat_stall |=> $stable(dat_o));

  // the second beat follows the first beat of the same snoop with no other beat between
  logic beat_open_q;
  snoop_id_t beat_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_open_q <= 1'b0;
      beat_id_q   <= '0;
    end else if (dat_take) begin
      beat_open_q <= !dat_o.beat;
      beat_id_q   <= dat_o.id;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dat_valid_o |-> (dat_o.beat == beat_open_q) && (!dat_o.beat || (dat_o.id == beat_id_q)));

  // every snoop is answered exactly once
  logic [EntryWidth:0] unanswered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unanswered_q <= '0;
    end else begin
      unanswered_q <= unanswered_q + (EntryWidth + 1)'(accept) - (EntryWidth + 1)'(rsp_take);
    end
  end

  int unsigned waiting;

  assign waiting = $countones(entry_valid_q & ~rsp_done_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(unanswered_q) == waiting);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(unanswered_q) <= Entries);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_take |-> entry_valid_q[rsp_ptr_q] && !rsp_done_q[rsp_ptr_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !entry_valid_q[alloc_ptr_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_take && (rsp_o.op == RspSnpAckData) |-> has_data_q[rsp_ptr_q]);

  // the home node keeps snoop IDs unique among unanswered snoops
  for (genvar entry = 0; entry < Entries; entry++) begin : g_id_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept && entry_valid_q[entry] && !rsp_done_q[entry] |-> id_q[entry] != snp_i.id);
  end

  // control port
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_gnt_i |-> ctrl_req_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_update_o.valid |-> c2_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_valid_q && retry |-> !ctrl_update_o.valid && (loses == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_valid_q && refused |-> !ctrl_update_o.valid && (loses == '0) && !wb_cached_o);

  // refusals: only under older wins, a take only for an allowed SnpRetry, none for a drain
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_valid_q && refused |-> $past(mode_i.policy) == PolicyOlderWins);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> refuse_allowed_i && (answer == RspSnpRetry) && !retry);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refuse_take_o |-> refused_by_o != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_valid_q && (answer == RspSnpRefuse) |->
      refused && (!budget_left || refuse_now) && tx_q[c2_entry_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refuse_release_o.valid |-> $past(c2_valid_q) && ($past(answer) != RspSnpRetry));

  // an outer BEGIN between C1 and C2 leaves the thread holding nothing in C2, so the age
  // compared in C1 is the age of every transaction that the C2 decision can meet
  logic [NumThreads-1:0] c2_active_q;
  age_t [NumThreads-1:0] c2_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_active_q <= '0;
      c2_age_q <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        c2_active_q[thread] <= tx_state_i[thread].active;
        c2_age_q[thread] <= tx_age_i[thread];
      end
    end
  end

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_age_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        c2_valid_q && tx_state_i[thread].active && !c2_active_q[thread] |-> !meets[thread]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        c2_valid_q && tx_state_i[thread].active && c2_active_q[thread] |->
        (tx_age_i[thread] == c2_age_q[thread]));
  end
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_abort_check
    // a committing thread is never met
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        c2_valid_q && commits[thread] |-> !meets[thread] && !loses[thread]);

    // the registered abort names the thread's transaction of its decision
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        abort_o[thread].valid |->
        ($past(c2_valid_q && loses[thread] && tx_state_i[thread].active) ||
         $past(c3_lost[thread])) &&
        (abort_o[thread].epoch == $past(tx_state_i[thread].epoch)));

    // an uncorrectable word sent from the cache aborts the line's active holders, with its line
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        c3_lost[thread] |=> abort_o[thread].valid && abort_o[thread].cause == CauseError &&
        abort_o[thread].line == $past(c3_line));
  end
`endif

endmodule

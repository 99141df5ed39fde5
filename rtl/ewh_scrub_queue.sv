module ewh_scrub_queue
  import ewh_pkg::*;
#(
    parameter int unsigned Sources = 4,
    parameter int unsigned TagSources = 3,
    localparam int unsigned DataEntries = ScrubDataEntries,
    localparam int unsigned EntryWidth = ScrubEntryWidth,
    localparam int unsigned InstallDelay = 2,
    localparam int unsigned History = ScrubHistory,
    localparam int unsigned Kept = DataEntries
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // verilator lint_off UNUSEDSIGNAL
    // a report names its row, an install its set and way
    input ecc_report_t [Sources-1:0] report_i,
    input state_update_t             install_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                      retire_room_i,

    output scrub_op_t                  op_o,
    output logic                       op_lost_o,
    output logic      [EntryWidth-1:0] op_entry_o,
    output logic                       op_busy_o,
    input  logic                       take_i,
    input  scrub_done_t                done_i,

    // verilator lint_off UNUSEDSIGNAL
    // a tag report names its set and way, and the word and syndrome are not kept
    input  ecc_report_t [TagSources-1:0] tag_report_i,
    // verilator lint_on UNUSEDSIGNAL
    output scrub_op_t                    tag_o,
    input  logic                         tag_take_i,
    input  logic                         tag_done_i,
    input  logic                         tag_lost_i
);

  typedef logic [DataEntries-1:0] entries_t;
  typedef logic [EntryWidth-1:0] index_t;
  typedef logic [$clog2(Sources)-1:0] source_t;

  typedef struct packed {
    logic       valid;
    logic       lost;
    logic       busy;
    logic       stale;
    logic       retire;
    set_t       set;
    way_t       way;
    logic [1:0] chunk;
    line_addr_t line;
  } entry_t;

  typedef struct packed {
    logic valid;
    set_t set;
    way_t way;
  } install_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [1:0] chunk_of(ecc_report_t report);
    return report.word[WordIndexWidth-1:WordIndexWidth-2];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // index plus an offset below DataEntries, wrapped without a modulo
  function automatic index_t wrap_add(index_t index, int unsigned offset);
    int unsigned sum;
    sum = int'(index) + offset;
    return index_t'((sum >= DataEntries) ? sum - DataEntries : sum);
  endfunction

  // a row or way whose scrub completed, and for a way the tag copies that reported it
  typedef struct packed {
    logic                  valid;
    logic                  tag;
    set_t                  set;
    way_t                  way;
    logic [1:0]            chunk;
    logic [TagSources-1:0] copies;
  } history_t;

  function automatic logic same_way(install_t install, set_t set, way_t way);
    return install.valid && install.set == set && install.way == way;
  endfunction

  entry_t [DataEntries-1:0] entries_q;
  entry_t [DataEntries-1:0] entries_d;
  install_t [InstallDelay:0] installs;
  install_t [InstallDelay-1:0] installs_q;
  index_t pointer_q;
  index_t pointer_d;
  logic present_valid_q;
  index_t present_q;

  // installs of this cycle and of the cycles whose reports of the old line are still due
  always_comb begin
    installs[0].valid = install_i.valid && install_i.tag_write;
    installs[0].set = install_i.set;
    installs[0].way = install_i.way;
    installs[InstallDelay:1] = installs_q;
  end

  // last completed scrubs
  // A report reaches the queue two cycles after its read, so a completion is compared from the
  // second cycle after the scrub's write, when no report of a read before that write is due.
  // A tag scrub and a data pass can end in one cycle, so the history takes two a cycle.
  scrub_op_t tag_q;
  logic [TagSources-1:0] tag_copies_q;
  logic data_done;
  history_t [History-1:0] history_q;
  history_t completed_q;
  history_t completed;
  history_t tag_completed_q;
  history_t tag_completed;

  assign data_done = done_i.valid && done_i.entry != index_t'(Kept);

  always_comb begin
    completed = '0;
    if (data_done && done_i.outcome == ScrubFree && !entries_q[done_i.entry].stale &&
        !entries_q[done_i.entry].retire) begin
      completed.valid = 1'b1;
      completed.set = entries_q[done_i.entry].set;
      completed.way = entries_q[done_i.entry].way;
      completed.chunk = entries_q[done_i.entry].chunk;
    end

    // a way whose three tag copies are lost goes to the retire operation, which invalidates it
    // without a table entry, so the reports until then are no recurrence
    tag_completed = '0;
    if (tag_done_i && !tag_lost_i) begin
      tag_completed.valid = 1'b1;
      tag_completed.tag = 1'b1;
      tag_completed.set = tag_q.set;
      tag_completed.way = tag_q.way;
      tag_completed.copies = tag_copies_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completed_q <= '0;
      tag_completed_q <= '0;
      history_q <= '0;
    end else begin
      completed_q <= completed;
      tag_completed_q <= tag_completed;
      if (completed_q.valid && tag_completed_q.valid) begin
        history_q <= {history_q[History-3:0], tag_completed_q, completed_q};
      end else if (completed_q.valid) begin
        history_q <= {history_q[History-2:0], completed_q};
      end else if (tag_completed_q.valid) begin
        history_q <= {history_q[History-2:0], tag_completed_q};
      end
    end
  end

  // reports: merge into a matching entry, or take the first new one; a report of a row whose
  // scrub completed retires the way
  logic [Sources-1:0] report_recur;
  logic [Sources-1:0] report_live;
  logic [Sources-1:0] report_new;
  logic [Sources-1:0][DataEntries-1:0] report_match;
  entries_t free;
  logic take_new;
  source_t new_source;
  index_t new_entry;

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      report_live[source] = report_i[source].valid && !report_i[source].tag;
      for (int stage = 0; stage <= InstallDelay; stage++) begin
        if (same_way(installs[stage], report_i[source].set, report_i[source].way)) begin
          report_live[source] = 1'b0;
        end
      end
      for (int entry = 0; entry < DataEntries; entry++) begin
        report_match[source][entry] = entries_q[entry].valid &&
            entries_q[entry].set == report_i[source].set &&
            entries_q[entry].way == report_i[source].way &&
            entries_q[entry].chunk == chunk_of(report_i[source]);
      end
      report_new[source] = report_live[source] && report_match[source] == '0;
      report_recur[source] = 1'b0;
      for (int entry = 0; entry < History; entry++) begin
        if (history_q[entry].valid && !history_q[entry].tag &&
            history_q[entry].set == report_i[source].set &&
            history_q[entry].way == report_i[source].way &&
            history_q[entry].chunk == chunk_of(report_i[source])) begin
          report_recur[source] = 1'b1;
        end
      end
    end

    for (int entry = 0; entry < DataEntries; entry++) begin
      free[entry] = !entries_q[entry].valid;
    end

    take_new = 1'b0;
    new_source = '0;
    for (int source = Sources - 1; source >= 0; source--) begin
      if (report_new[source]) begin
        take_new = 1'b1;
        new_source = source_t'(source);
      end
    end
    take_new = take_new && free != '0;

    new_entry = '0;
    for (int entry = DataEntries - 1; entry >= 0; entry--) begin
      if (free[entry]) new_entry = index_t'(entry);
    end
  end

  // entry presented to the scrub or retire, kept until it is granted; the kept entry's retire
  // goes first, and a retire waits out of the choice while the write-back buffer lacks room
  logic tag_busy_q;
  logic kept_retire;
  logic [DataEntries:0] waiting;
  logic choice_valid;
  index_t choice;
  logic present_valid;
  index_t present;

  assign kept_retire = tag_q.valid && tag_q.kind == ScrubRetire;

  always_comb begin
    for (int entry = 0; entry < DataEntries; entry++) begin
      waiting[entry] = entries_q[entry].valid && !entries_q[entry].busy &&
          (!entries_q[entry].retire || retire_room_i);
    end
    waiting[Kept] = kept_retire && !tag_busy_q && retire_room_i;

    choice_valid = 1'b0;
    choice = '0;
    for (int step = DataEntries - 1; step >= 0; step--) begin
      index_t candidate;
      candidate = wrap_add(pointer_q, step);
      if (waiting[candidate]) begin
        choice_valid = 1'b1;
        choice = candidate;
      end
    end

    if (present_valid_q && waiting[present_q]) begin
      present_valid = 1'b1;
      present = present_q;
    end else if (waiting[Kept]) begin
      present_valid = 1'b1;
      present = index_t'(Kept);
    end else begin
      present_valid = choice_valid;
      present = choice;
    end
  end

  always_comb begin
    op_o = '0;
    op_lost_o = 1'b0;
    op_entry_o = present;
    if (present_valid && present == index_t'(Kept)) begin
      op_o = tag_q;
    end else if (present_valid) begin
      op_o.valid = 1'b1;
      op_o.kind = entries_q[present].retire ? ScrubRetire : ScrubData;
      op_o.set = entries_q[present].set;
      op_o.way = entries_q[present].way;
      op_o.chunk = entries_q[present].chunk;
      op_o.line_known = 1'b1;
      op_o.line = entries_q[present].line;
      op_lost_o = entries_q[present].lost;
    end
  end

  assign pointer_d = (take_i && present_valid && present != index_t'(Kept)) ?
      wrap_add(present, 1) : pointer_q;

  // entry updates: take, pass outcome, install, merge, then the new report
  always_comb begin
    entries_d = entries_q;

    if (take_i && present_valid && present != index_t'(Kept)) begin
      entries_d[present].busy = 1'b1;
    end

    if (data_done) begin
      entries_d[done_i.entry].busy = 1'b0;
      case (done_i.outcome)
        ScrubAgain: begin
          if (!entries_q[done_i.entry].retire) begin
            entries_d[done_i.entry].lost = 1'b1;
          end
        end
        ScrubDemote: entries_d[done_i.entry].retire = 1'b0;
        default: entries_d[done_i.entry].valid = 1'b0;
      endcase
      if (entries_q[done_i.entry].stale) begin
        entries_d[done_i.entry] = '0;
      end
    end

    for (int entry = 0; entry < DataEntries; entry++) begin
      if (entries_q[entry].valid && same_way(installs[0], entries_q[entry].set,
                                             entries_q[entry].way)) begin
        if (entries_d[entry].busy) begin
          entries_d[entry].stale = 1'b1;
        end else begin
          entries_d[entry] = '0;
        end
      end
      for (int source = 0; source < Sources; source++) begin
        if (report_live[source] && report_match[source][entry] && !entries_d[entry].busy &&
            report_i[source].uncorrectable && entries_d[entry].valid) begin
          entries_d[entry].lost = 1'b1;
        end
        if (report_live[source] && report_match[source][entry] && !entries_d[entry].busy &&
            report_recur[source] && entries_d[entry].valid) begin
          entries_d[entry].retire = 1'b1;
        end
      end
      if (!entries_d[entry].valid) begin
        entries_d[entry] = '0;
      end
    end

    if (take_new) begin
      entries_d[new_entry].valid = 1'b1;
      entries_d[new_entry].lost = report_i[new_source].uncorrectable;
      entries_d[new_entry].retire = report_recur[new_source];
      entries_d[new_entry].set = report_i[new_source].set;
      entries_d[new_entry].way = report_i[new_source].way;
      entries_d[new_entry].chunk = chunk_of(report_i[new_source]);
      entries_d[new_entry].line = report_i[new_source].line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      installs_q <= '0;
      pointer_q <= '0;
      present_valid_q <= 1'b0;
      present_q <= '0;
    end else begin
      entries_q <= entries_d;
      installs_q <= installs[InstallDelay-1:0];
      pointer_q <= pointer_d;
      present_valid_q <= present_valid && !take_i;
      present_q <= present;
    end
  end

  // entry kept for tag scrubs and the retire of a way whose tag error recurs
  scrub_op_t tag_d;
  logic tag_busy_d;
  logic tag_stale_q;
  logic tag_stale_d;
  logic kept_done;
  logic [TagSources-1:0] tag_live;
  logic [TagSources-1:0] tag_recur;
  logic tag_new;
  logic tag_new_recur;
  // verilator lint_off UNUSEDSIGNAL
  // the kept entry holds the set, way and line of a report
  ecc_report_t tag_report;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int source = 0; source < TagSources; source++) begin
      tag_live[source] = tag_report_i[source].valid && tag_report_i[source].tag;
      for (int stage = 0; stage <= InstallDelay; stage++) begin
        if (same_way(installs[stage], tag_report_i[source].set, tag_report_i[source].way)) begin
          tag_live[source] = 1'b0;
        end
      end
      // a stuck bit stays in its copy, so only a report of a copy that reported before recurs
      tag_recur[source] = 1'b0;
      for (int entry = 0; entry < History; entry++) begin
        if (history_q[entry].valid && history_q[entry].tag && history_q[entry].copies[source] &&
            history_q[entry].set == tag_report_i[source].set &&
            history_q[entry].way == tag_report_i[source].way) begin
          tag_recur[source] = 1'b1;
        end
      end
    end

    tag_new = 1'b0;
    tag_new_recur = 1'b0;
    tag_report = '0;
    for (int source = TagSources - 1; source >= 0; source--) begin
      if (tag_live[source]) begin
        tag_new = 1'b1;
        tag_new_recur = tag_recur[source];
        tag_report = tag_report_i[source];
      end
    end
  end

  assign kept_done = done_i.valid && done_i.entry == index_t'(Kept);

  // A report that meets an entry in use is merged when it names the same way and dropped when it
  // does not. The entry is freed a cycle after the scrub's write, so a report of a lookup that
  // read the old codeword in the write cycle is still merged. A retire that is not made leaves
  // a tag scrub of the way.
  logic kept_take;
  logic [TagSources-1:0] tag_copies_d;

  assign kept_take = tag_take_i || (take_i && present_valid && present == index_t'(Kept));

  always_comb begin
    tag_d = tag_q;
    tag_busy_d = tag_busy_q;
    tag_stale_d = tag_stale_q;
    if (tag_done_i || (kept_done && (tag_stale_q || done_i.outcome == ScrubFree))) begin
      tag_d = '0;
      tag_busy_d = 1'b0;
      tag_stale_d = 1'b0;
    end else if (kept_done) begin
      tag_busy_d = 1'b0;
      if (done_i.outcome == ScrubDemote) begin
        tag_d.kind = ScrubTag;
      end
    end else if (tag_q.valid) begin
      tag_busy_d = tag_busy_q || kept_take;
    end else if (tag_new) begin
      tag_d.valid = 1'b1;
      tag_d.kind = tag_new_recur ? ScrubRetire : ScrubTag;
      tag_d.set = tag_report.set;
      tag_d.way = tag_report.way;
      tag_d.chunk = '0;
      tag_d.line_known = tag_report.line_known;
      tag_d.line = tag_report.line;
    end

    // an install drops a waiting entry of its way, and a retire in flight ends with it
    if (tag_d.valid && same_way(installs[0], tag_d.set, tag_d.way)) begin
      if (!tag_busy_d) begin
        tag_d = '0;
        tag_stale_d = 1'b0;
      end else if (tag_d.kind == ScrubRetire) begin
        tag_stale_d = 1'b1;
      end
    end

    // copies that reported the way
    tag_copies_d = (tag_d.valid && tag_q.valid) ? tag_copies_q : '0;
    for (int source = 0; source < TagSources; source++) begin
      if (tag_d.valid && tag_live[source] && tag_report_i[source].set == tag_d.set &&
          tag_report_i[source].way == tag_d.way) begin
        tag_copies_d[source] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
      tag_busy_q <= 1'b0;
      tag_stale_q <= 1'b0;
      tag_copies_q <= '0;
    end else begin
      tag_q <= tag_d;
      tag_copies_q <= tag_copies_d;
      tag_busy_q <= tag_busy_d;
      tag_stale_q <= tag_stale_d;
    end
  end

  assign tag_o = (tag_q.valid && tag_q.kind == ScrubTag && !tag_busy_q) ? tag_q : '0;

  // the data scrub and the retire operation share one agent, one pass at a time
  always_comb begin
    op_busy_o = kept_retire && tag_busy_q;
    for (int entry = 0; entry < DataEntries; entry++) begin
      op_busy_o = op_busy_o || entries_q[entry].busy;
    end
  end

  if (DataEntries < 2 || Sources < 2 || History < 2) begin : g_size_check
    $error("the scrub queue needs two data entries, two sources and two completions");
  end
  if (Kept >= (1 << EntryWidth)) begin : g_index_check
    $error("the entry index must number the kept entry");
  end

`ifndef SYNTHESIS
  // no two data entries hold the same row
  for (genvar first = 0; first < DataEntries; first++) begin : g_unique_check
    for (genvar second = first + 1; second < DataEntries; second++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(entries_q[first].valid && entries_q[second].valid &&
                         entries_q[first].set == entries_q[second].set &&
                         entries_q[first].way == entries_q[second].way &&
                         entries_q[first].chunk == entries_q[second].chunk));
    end
  end

  // a pass ends only for an entry handed out, one at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_done |-> entries_q[done_i.entry].valid && entries_q[done_i.entry].busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept_done |-> kept_retire && tag_busy_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> present_valid);
  entries_t busy;

  always_comb begin
    for (int entry = 0; entry < DataEntries; entry++) begin
      busy[entry] = entries_q[entry].busy;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $onehot0({busy, kept_retire && tag_busy_q}));

  // no pass returns a hold
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_i.valid |-> done_i.outcome inside {ScrubFree, ScrubAgain, ScrubDemote});

  // a presented entry stays presented until it is taken, unless it leaves the queue
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_o.valid && !take_i ##1 waiting[$past(op_entry_o)] |->
                   op_o.valid && op_entry_o == $past(op_entry_o));

  // a retire is presented only with room in the write-back buffer
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_o.valid && op_o.kind == ScrubRetire |-> retire_room_i);

  // a lost tag ends the tag scrub's pass
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_lost_i |-> tag_done_i);

  // the kept entry is taken only while presented and ends only while busy
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_take_i |-> tag_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tag_done_i |-> tag_q.valid && tag_busy_q && tag_q.kind == ScrubTag);
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_busy_q |-> tag_q.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tag_q.valid |-> tag_q.kind inside {ScrubTag, ScrubRetire});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tag_stale_q |-> kept_retire && tag_busy_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_q.valid == (tag_copies_q != '0));

  // the kept entry becomes a retire only on a report of a way whose tag scrub completed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !tag_q.valid && tag_d.valid && tag_d.kind == ScrubRetire |-> tag_new_recur);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_o.valid && op_entry_o == index_t'(Kept) |->
                   kept_retire && op_o.kind == ScrubRetire);

  // only stale or finished entries are freed while busy
  for (genvar entry = 0; entry < DataEntries; entry++) begin : g_entry_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     entries_q[entry].stale |-> entries_q[entry].busy);
  end
`endif

endmodule

module ewh_retire
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumThreads = Threads,
    localparam int unsigned NumWays = Ways,
    localparam int unsigned LoadPorts = 2,
    localparam int unsigned EntryWidth = ScrubEntryWidth,
    localparam int unsigned KeptEntry = ScrubDataEntries
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // verilator lint_off UNUSEDSIGNAL
    // the way is named by set and way
    input  scrub_op_t                    op_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [EntryWidth-1:0] op_entry_i,
    output logic                         take_o,
    output scrub_done_t                  done_o,
    // verilator lint_off UNUSEDSIGNAL
    // a lost way is named by set and way
    input  scrub_op_t                    lost_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         others_busy_i,
    output logic                         busy_o,
    output logic                         room_o,
    output logic                         fatal_o,

    output ctrl_req_t               ctrl_req_o,
    input  logic                    ctrl_gnt_i,
    output logic                    ctrl_lookup_o,
    output set_t                    ctrl_set_o,
    input  tag_t      [NumWays-1:0] ctrl_tags_i,
    input  logic      [NumWays-1:0] ctrl_tags_lost_i,
    output tag_pin_t                pin_o,

    output logic [LoadPorts-1:0] load_block_o,
    output logic [LoadPorts-1:0] steal_o,
    output set_t                 steal_set_o,
    output logic                 load_read_o,
    output way_t                 load_way_o,
    input  tag_t [LoadPorts-1:0] load_tags_i,
    input  logic [LoadPorts-1:0] load_tags_lost_i,

    output set_t                            probe_set_o,
    output way_t                            probe_way_o,
    // verilator lint_off UNUSEDSIGNAL
    // the state, R and W bits are read
    input  lookup_result_t                  probe_i,
    input  tx_state_t      [NumThreads-1:0] tx_state_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [NumThreads-1:0] committing_i,

    output set_t table_set_o,
    output way_t table_way_o,
    input  logic table_room_i,
    input  logic table_known_i,
    output logic table_enter_o,
    output logic refused_o,

    output state_update_t                              ctrl_update_o,
    output line_access_t                               access_o,
    input  logic          [Macros-1:0][ChunkWidth-1:0] macro_rdata_i,
    input  chunk_meta_t   [Macros-1:0]                 macro_rmeta_i,

    input  logic     [Cfg.WbEntries-1:0] wb_busy_i,
    output logic                         wb_hold_o,
    output logic                         wb_push_valid_o,
    input  logic                         wb_push_ready_i,
    output wb_push_t                     wb_push_o,

    output abort_req_t [NumThreads-1:0] abort_o
);

  localparam int unsigned WbEntries = Cfg.WbEntries;
  localparam int unsigned WbCountWidth = $clog2(WbEntries + 1);

  // Entries the write-back buffer must have free at the request: the push of this operation,
  // one the drain decided a cycle earlier, and two of the fill path, whose own room check
  // counts only its own pushes.
  localparam int unsigned WbNeed = 4;

  typedef logic [EntryWidth-1:0] index_t;
  typedef logic [NumThreads-1:0] threads_t;

  typedef struct packed {
    logic       valid;
    logic       lost;
    index_t     entry;
    set_t       set;
    way_t       way;
    line_addr_t line;
  } op_t;

  typedef struct packed {
    logic           valid;
    index_t         entry;
    scrub_outcome_e outcome;
    logic           push;
    line_addr_t     line;
  } late_t;

  op_t c1_q;
  op_t c2_q;
  late_t c3_q;
  logic busy;
  logic [WbCountWidth-1:0] wb_free;
  logic wb_room;

  always_comb begin
    wb_free = '0;
    for (int index = 0; index < WbEntries; index++) begin
      wb_free = wb_free + WbCountWidth'(!wb_busy_i[index]);
    end
  end

  // request, one operation in flight
  assign busy = c1_q.valid || c2_q.valid || c3_q.valid;
  assign wb_room = wb_free >= WbCountWidth'(WbNeed);

  // The queue presents a retire only while the room of the last cycle is there, so that a
  // retire waiting for the buffer holds no data scrub back.
  logic wb_room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_room_q <= 1'b0;
    end else begin
      wb_room_q <= wb_room;
    end
  end

  assign room_o = wb_room_q;

  // A way whose three tag copies the tag scrub found lost is kept until the agent is free, and
  // goes ahead of the queue. It needs neither the tags nor the macros.
  op_t  lost_q;
  logic lost_request;

  assign lost_request = lost_q.valid && !busy && !others_busy_i;
  assign busy_o = busy || lost_q.valid;

  // A queued retire blocks the load ports for a cycle before it asks, so that its C1 can take
  // their lookups of the set. A way whose control copy is uncorrectable then still has its tag.
  logic ask;
  logic block_q;

  assign ask = op_i.valid && op_i.kind == ScrubRetire && !busy && wb_room && !lost_q.valid;
  assign load_block_o = {LoadPorts{block_q}};

  always_comb begin
    ctrl_req_o = '0;
    if (lost_request) begin
      ctrl_req_o.valid = 1'b1;
    end else if (ask && block_q) begin
      ctrl_req_o.valid = 1'b1;
      ctrl_req_o.tag_port = 1'b1;
      ctrl_req_o.macros_first = line_macros(op_i.set);
    end
  end

  assign take_o = ctrl_gnt_i && !lost_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= 1'b0;
    end else begin
      block_q <= ask && !take_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else if (ctrl_gnt_i && lost_request) begin
      lost_q <= '0;
    end else if (lost_i.valid && !lost_q.valid) begin
      lost_q.valid <= 1'b1;
      lost_q.lost  <= 1'b1;
      lost_q.set   <= lost_i.set;
      lost_q.way   <= lost_i.way;
      lost_q.line  <= lost_i.line;
    end
  end

  // The drain takes no entry of the write-back buffer from the request to the push.
  assign wb_hold_o = ctrl_req_o.valid || c1_q.valid || c2_q.valid;

  // C1 tag read of the set
  assign ctrl_lookup_o = c1_q.valid && !c1_q.lost;
  assign ctrl_set_o = ctrl_lookup_o ? c1_q.set : '0;
  assign steal_o = {LoadPorts{ctrl_lookup_o}};
  assign steal_set_o = ctrl_set_o;

  // The table is asked in C1 and its answer registered, because only this operation makes
  // entries and one operation is in flight. The entry is made in C2 with the same set and way.
  logic room_q;
  logic known_q;

  always_comb begin
    table_set_o = '0;
    table_way_o = '0;
    if (c1_q.valid) begin
      table_set_o = c1_q.set;
      table_way_o = c1_q.way;
    end else if (c2_q.valid) begin
      table_set_o = c2_q.set;
      table_way_o = c2_q.way;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q  <= 1'b0;
      known_q <= 1'b0;
    end else begin
      room_q  <= table_room_i;
      known_q <= table_known_i;
    end
  end

  // C2 decision on the state flops of the way and its corrected tag
  threads_t draining;
  threads_t abortable;
  threads_t holders;
  logic invalid;
  logic kept_write;
  logic dirty;
  logic retire;

  assign probe_set_o = c2_q.valid ? c2_q.set : '0;
  assign probe_way_o = c2_q.valid ? c2_q.way : '0;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      draining[thread]  = tx_state_i[thread].draining || committing_i[thread];
      abortable[thread] = tx_state_i[thread].active && !draining[thread];
    end
  end

  // A committed transaction's stores still to drain need their W lines in place, so such a way
  // is retired once they have drained. A W line of an active transaction leaves with the abort,
  // and the home node holds its data from before the transaction.
  assign invalid = probe_i.state == MesiI;
  assign holders = (probe_i.read | probe_i.write) & abortable;
  assign kept_write = !invalid && (probe_i.write & draining) != '0;
  assign dirty = !invalid && probe_i.state == MesiM && (probe_i.write & abortable) == '0;

  // the control copy's tag, else a load port's
  tag_t tag;
  logic tag_lost;

  assign load_read_o = c2_q.valid && !c2_q.lost;
  assign load_way_o  = load_read_o ? c2_q.way : '0;

  always_comb begin
    tag = ctrl_tags_i[c2_q.way];
    tag_lost = ctrl_tags_lost_i[c2_q.way];
    for (int port = 0; port < LoadPorts; port++) begin
      if (tag_lost && !load_tags_lost_i[port]) begin
        tag = load_tags_i[port];
        tag_lost = 1'b0;
      end
    end
  end

  assign retire = c2_q.valid && !c2_q.lost && !known_q && room_q && !kept_write &&
      !(dirty && tag_lost);

  line_addr_t abort_line;

  assign abort_line = {tag, c2_q.set};

  // A way kept for a draining thread's stores is pinned under its corrected tag, so the
  // control copy's lookups, the store writes among them, no longer stop at its stuck bit. The
  // pass then frees the kept entry, because a retire waiting there for the drain would keep
  // out the tag scrub of another way that the same drain may need. The pin ends with the
  // thread's W bits, and the error that comes back then retires the way.
  logic pin;

  assign pin = c2_q.valid && !c2_q.lost && (c2_q.entry == index_t'(KeptEntry)) && kept_write &&
      !tag_lost;

  always_comb begin
    pin_o = '0;
    if (pin) begin
      pin_o.valid  = 1'b1;
      pin_o.thread = thread_t'(probe_i.write[1] && draining[1]);
      pin_o.set    = c2_q.set;
      pin_o.way    = c2_q.way;
      pin_o.tag    = tag;
    end
  end

  // A way that must keep its line but lost its tag in all three copies goes back as a tag scrub,
  // which reports it lost.
  scrub_outcome_e outcome;

  always_comb begin
    outcome = ScrubFree;
    if (known_q || pin) begin
      outcome = ScrubFree;
    end else if (!room_q || ((dirty || kept_write) && tag_lost)) begin
      outcome = ScrubDemote;
    end else if (kept_write) begin
      outcome = ScrubAgain;
    end
  end

  assign table_enter_o = retire;
  assign refused_o = c2_q.valid && !c2_q.lost && !known_q && !room_q;

  // A lost tag invalidates its way whatever its state, because every lookup of the set fails
  // until then. The home node still records a dirty line here as its owner, and the committed
  // stores still to drain to a W line are dropped, so both are fatal.
  logic lost_way;

  assign lost_way = c2_q.valid && c2_q.lost;
  assign fatal_o  = lost_way && (dirty || kept_write);

  always_comb begin
    ctrl_update_o = '0;
    if ((retire || lost_way) && !invalid) begin
      ctrl_update_o.valid = 1'b1;
      ctrl_update_o.set = c2_q.set;
      ctrl_update_o.way = c2_q.way;
      ctrl_update_o.state_write = 1'b1;
      ctrl_update_o.state = MesiI;
      ctrl_update_o.read_clear = '1;
      ctrl_update_o.write_clear = '1;
    end
  end

  always_comb begin
    access_o = '0;
    if (retire && dirty) begin
      access_o.valid = 1'b1;
      access_o.set_low = c2_q.set[1:0];
      access_o.banks = '1;
      access_o.row = row_of(c2_q.set, c2_q.way);
    end
  end

  // C3 write-back, every word corrected and every lost word poisoned
  logic [LineWidth-1:0] line_raw;
  chunk_meta_t [ChunksPerLine-1:0] line_meta;
  logic [LineWidth-1:0] line_data;
  logic [WordsPerLine-1:0] line_poison;
  // verilator lint_off UNUSEDSIGNAL
  // a retire raises no error report of its own
  logic line_error;
  logic line_uncorrectable;
  logic line_lost;
  logic [WordIndexWidth-1:0] line_word;
  logic [MaxCheckWidth-1:0] line_syndrome;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int bank = 0; bank < ChunksPerLine; bank++) begin
      line_raw[bank*ChunkWidth+:ChunkWidth] = macro_rdata_i[{bank[1:0], c3_q.line[1:0]}];
      line_meta[bank] = macro_rmeta_i[{bank[1:0], c3_q.line[1:0]}];
    end
  end

  ewh_line_check u_line_check (
      .data_i(line_raw),
      .meta_i(line_meta),
      .data_o(line_data),
      .poison_o(line_poison),
      .error_o(line_error),
      .uncorrectable_o(line_uncorrectable),
      .lost_o(line_lost),
      .word_o(line_word),
      .syndrome_o(line_syndrome)
  );

  always_comb begin
    wb_push_valid_o = c3_q.valid && c3_q.push;
    wb_push_o = '0;
    if (wb_push_valid_o) begin
      wb_push_o.write_clean = 1'b0;
      wb_push_o.line = c3_q.line;
      wb_push_o.data = line_data;
      wb_push_o.poison = line_poison;
    end
  end

  always_comb begin
    done_o = '0;
    if (c3_q.valid) begin
      done_o.valid   = 1'b1;
      done_o.entry   = c3_q.entry;
      done_o.outcome = c3_q.outcome;
    end
  end

  // pipeline registers and the aborts, a cycle after the decision
  abort_req_t [NumThreads-1:0] abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_q <= '0;
      c2_q <= '0;
      c3_q <= '0;
      abort_q <= '0;
    end else begin
      c1_q <= '0;
      if (ctrl_gnt_i && lost_request) begin
        c1_q <= lost_q;
      end else if (ctrl_gnt_i) begin
        c1_q.valid <= 1'b1;
        c1_q.entry <= op_entry_i;
        c1_q.set   <= op_i.set;
        c1_q.way   <= op_i.way;
        c1_q.line  <= op_i.line;
      end
      c2_q <= c1_q;

      c3_q <= '0;
      if (c2_q.valid && !c2_q.lost) begin
        c3_q.valid <= 1'b1;
        c3_q.entry <= c2_q.entry;
        c3_q.outcome <= outcome;
        c3_q.push <= retire && dirty;
        c3_q.line <= abort_line;
      end

      for (int thread = 0; thread < NumThreads; thread++) begin
        abort_q[thread] <= '0;
        if ((retire || lost_way) && holders[thread]) begin
          abort_q[thread].valid <= 1'b1;
          abort_q[thread].cause <= CauseError;
          abort_q[thread].line <= (lost_way || tag_lost) ? c2_q.line : abort_line;
          abort_q[thread].epoch <= tx_state_i[thread].epoch;
        end
      end
    end
  end

  assign abort_o = abort_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_gnt_i |-> ctrl_req_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_gnt_i |-> !busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_push_valid_o |-> wb_push_ready_i);

  // a stolen lookup follows a cycle of low ready on both load ports
  assert property (@(posedge clk_i) disable iff (!rst_ni) steal_o != '0 |-> $past(block_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctrl_req_o.valid && !lost_request |-> block_q);

  // a queued retire asks only with room in the write-back buffer, which the queue saw a cycle
  // before as the room flag
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctrl_req_o.valid && !lost_request |-> wb_room);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 room_o == $past(wb_room));

  // a pass ends with the entry it took, the kept entry included
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctrl_gnt_i && !lost_request |-> ##3 done_o.valid && done_o.entry == $past(
                       op_entry_i, 3
                   ));

  // only a retired way is invalidated, and it enters the table in the same cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctrl_update_o.valid |-> (table_enter_o || lost_way) &&
                                           !ctrl_update_o.tag_write);
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_enter_o |-> table_room_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c2_q.valid |-> table_room_i == room_q && table_known_i == known_q);

  // a way retired with committed stores still to drain would lose them
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_enter_o |-> !kept_write);

  // a pinned way stays in place with the W bit of a draining thread
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pin_o.valid |-> !invalid && ((probe_i.write & draining) != '0) &&
                                   !table_enter_o && !ctrl_update_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pin_o.valid |-> {pin_o.tag, pin_o.set} == abort_line);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pin_o.valid |-> probe_i.write[pin_o.thread] && draining[pin_o.thread]);
  // the kept entry never waits in the queue for a drain
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c2_q.valid && c2_q.entry == index_t'(KeptEntry) |-> outcome != ScrubAgain);

  // outputs merged by OR at the top are zero while not valid
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_o.valid || access_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctrl_update_o.valid || ctrl_update_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o.valid || done_o == '0);
`endif

endmodule

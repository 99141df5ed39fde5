module ewh_scrub
  import ewh_pkg::*;
#(
    localparam int unsigned NumThreads = Threads,
    localparam int unsigned EntryWidth = ScrubEntryWidth
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // verilator lint_off UNUSEDSIGNAL
    // the row is named by set, way and chunk, the holders' aborts by line
    input  scrub_op_t                    op_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         op_lost_i,
    input  logic        [EntryWidth-1:0] op_entry_i,
    output logic                         take_o,
    output scrub_done_t                  done_o,

    output ctrl_req_t ctrl_req_o,
    input  logic      ctrl_gnt_i,

    output set_t                            probe_set_o,
    output way_t                            probe_way_o,
    // verilator lint_off UNUSEDSIGNAL
    // the state, R and W bits are read
    input  lookup_result_t                  probe_i,
    input  state_update_t                   install_i,
    input  tx_state_t      [NumThreads-1:0] tx_state_i,
    input  logic           [NumThreads-1:0] committing_i,
    // verilator lint_on UNUSEDSIGNAL

    output state_update_t                              ctrl_update_o,
    output line_access_t                               access_o,
    input  logic          [Macros-1:0][ChunkWidth-1:0] macro_rdata_i,
    input  chunk_meta_t   [Macros-1:0]                 macro_rmeta_i,

    output abort_req_t [NumThreads-1:0] abort_o
);

  typedef logic [EntryWidth-1:0] index_t;
  typedef logic [DataPayloadWidth-1:0] payload_t;
  typedef logic [DataCheckWidth-1:0] check_t;

  typedef struct packed {
    logic       valid;
    logic       cancel;
    logic       lost;
    index_t     entry;
    set_t       set;
    way_t       way;
    logic [1:0] chunk;
    line_addr_t line;
  } op_t;

  typedef struct packed {
    logic           valid;
    index_t         entry;
    set_t           set;
    way_t           way;
    logic [1:0]     chunk;
    logic           read;
    logic           kept;
    logic           clean;
    scrub_outcome_e outcome;
  } late_t;

  // verilator lint_off UNUSEDSIGNAL
  // helpers read only the fields they name
  function automatic logic [3:0] row_macro(set_t set, logic [1:0] chunk);
    return {chunk, set[1:0]};
  endfunction

  function automatic logic installs(state_update_t install, set_t set, way_t way);
    return install.valid && install.tag_write && install.set == set && install.way == way;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  op_t   c1_q;
  op_t   c2_q;
  late_t c3_q;
  logic  busy;

  // request, one operation in flight
  assign busy = c1_q.valid || c2_q.valid || c3_q.valid;

  always_comb begin
    ctrl_req_o = '0;
    if (op_i.valid && !busy) begin
      ctrl_req_o.valid = 1'b1;
      ctrl_req_o.macros_first[row_macro(op_i.set, op_i.chunk)] = 1'b1;
      ctrl_req_o.macros_second[row_macro(op_i.set, op_i.chunk)] = 1'b1;
    end
  end

  assign take_o = ctrl_gnt_i;

  // C2: decision on the state flops of the way
  logic invalid;
  logic active_write;
  logic kept;
  logic clean;
  logic [NumThreads-1:0] draining;
  logic drop;
  state_update_t update;
  line_access_t early_access;
  late_t late_next;

  assign probe_set_o = c2_q.valid ? c2_q.set : '0;
  assign probe_way_o = c2_q.valid ? c2_q.way : '0;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      draining[thread] = tx_state_i[thread].draining;
    end
  end

  assign invalid = probe_i.state == MesiI;
  assign active_write = (probe_i.write & ~draining) != '0;
  assign kept = !invalid && !active_write && (probe_i.state == MesiM || probe_i.write != '0);
  assign clean = !invalid && !active_write && !kept;
  assign drop = c2_q.valid && !c2_q.cancel && c2_q.lost && clean;

  always_comb begin
    update = '0;
    early_access = '0;
    late_next = '0;
    late_next.valid = c2_q.valid;
    late_next.entry = c2_q.entry;
    late_next.set = c2_q.set;
    late_next.way = c2_q.way;
    late_next.chunk = c2_q.chunk;
    late_next.kept = kept;
    late_next.clean = clean;
    late_next.outcome = ScrubFree;

    if (c2_q.valid && !c2_q.cancel && !invalid) begin
      if (drop) begin
        // the home node holds the line, so it is dropped rather than poisoned
        update.valid = 1'b1;
        update.set = c2_q.set;
        update.way = c2_q.way;
        update.state_write = 1'b1;
        update.state = MesiI;
        update.read_clear = probe_i.read;
      end else if (!(c2_q.lost && active_write)) begin
        late_next.read = 1'b1;
        early_access.valid = 1'b1;
        early_access.set_low = c2_q.set[1:0];
        early_access.banks = ChunksPerLine'(1) << c2_q.chunk;
        early_access.row = row_of(c2_q.set, c2_q.way);
      end
    end
  end

  assign ctrl_update_o = update;

  // A clean line has no W bit, so its holders are the threads with R. The abort is registered
  // like the other error aborts. A thread at its commit point in this cycle counts as committed,
  // and one that aborts in this cycle drops the request by its epoch.
  abort_req_t [NumThreads-1:0] abort_d;
  abort_req_t [NumThreads-1:0] abort_q;

  always_comb begin
    abort_d = '0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (drop && probe_i.read[thread] && tx_state_i[thread].active && !committing_i[thread]) begin
        abort_d[thread].valid = 1'b1;
        abort_d[thread].cause = CauseError;
        abort_d[thread].line  = c2_q.line;
        abort_d[thread].epoch = tx_state_i[thread].epoch;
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

  // C3: correct both words and write them back
  logic [WordsPerChunk-1:0] found;
  logic [WordsPerChunk-1:0] lost_word;
  logic [ChunkWidth-1:0] write_data;
  chunk_meta_t write_meta;
  logic write;
  line_access_t late_access;

  for (genvar word = 0; word < WordsPerChunk; word++) begin : g_word
    payload_t raw;
    payload_t corrected;
    payload_t written;
    check_t check;
    logic [MaxCheckWidth-1:0] syndrome;
    logic corrected_bit;
    word_meta_t meta;

    assign meta = macro_rmeta_i[row_macro(c3_q.set, c3_q.chunk)][word];
    assign raw = {
      meta.poison, macro_rdata_i[row_macro(c3_q.set, c3_q.chunk)][WordWidth*word+:WordWidth]
    };

    ewh_secded_dec #(
        .PayloadWidth(DataPayloadWidth),
        .CheckWidth  (DataCheckWidth),
        .Columns     (DataCodeColumns)
    ) u_decode (
        .payload_i      (raw),
        .check_i        (meta.check),
        .payload_o      (corrected),
        .syndrome_o     (syndrome),
        .corrected_o    (corrected_bit),
        .uncorrectable_o(lost_word[word])
    );

    // a lost word goes back poisoned under a clean code
    assign written = lost_word[word] ? {1'b1, raw[WordWidth-1:0]} : corrected;

    ewh_secded_enc #(
        .PayloadWidth(DataPayloadWidth),
        .CheckWidth  (DataCheckWidth),
        .Columns     (DataCodeColumns)
    ) u_encode (
        .payload_i(written),
        .check_o  (check)
    );

    assign found[word] = syndrome != '0;
    assign write_data[WordWidth*word+:WordWidth] = written[WordWidth-1:0];
    assign write_meta[word].poison = written[WordWidth];
    assign write_meta[word].check = check;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_corrected;
    assign unused_corrected = corrected_bit;
    // verilator lint_on UNUSEDSIGNAL
  end

  // a clean line with a lost word is left for the next pass to drop, and a line in an active
  // write set for its transaction
  assign write = c3_q.valid && c3_q.read && found != '0 && (lost_word == '0 || c3_q.kept);

  always_comb begin
    late_access = '0;
    if (write) begin
      late_access.valid = 1'b1;
      late_access.write = 1'b1;
      late_access.set_low = c3_q.set[1:0];
      late_access.banks = ChunksPerLine'(1) << c3_q.chunk;
      late_access.row = row_of(c3_q.set, c3_q.way);
      late_access.data[c3_q.chunk] = write_data;
      late_access.meta[c3_q.chunk] = write_meta;
    end
  end

  assign access_o = late_access.valid ? late_access : early_access;

  always_comb begin
    done_o = '0;
    done_o.valid = c3_q.valid;
    done_o.entry = c3_q.entry;
    done_o.outcome = c3_q.outcome;
    if (c3_q.valid && c3_q.read && lost_word != '0 && c3_q.clean) begin
      done_o.outcome = ScrubAgain;
    end
    if (!done_o.valid) begin
      done_o = '0;
    end
  end

  // pipeline registers; an install of the way before C2 cancels the operation
  op_t c1_d;

  always_comb begin
    c1_d = '0;
    if (ctrl_gnt_i) begin
      c1_d.valid = 1'b1;
      c1_d.cancel = installs(install_i, op_i.set, op_i.way);
      c1_d.lost = op_lost_i;
      c1_d.entry = op_entry_i;
      c1_d.set = op_i.set;
      c1_d.way = op_i.way;
      c1_d.chunk = op_i.chunk;
      c1_d.line = op_i.line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_q <= '0;
      c2_q <= '0;
      c3_q <= '0;
    end else begin
      c1_q <= c1_d;
      c2_q <= c1_q;
      if (c1_q.valid && installs(install_i, c1_q.set, c1_q.way)) begin
        c2_q.cancel <= 1'b1;
      end
      c3_q <= late_next;
    end
  end

`ifndef SYNTHESIS
  // one data access a cycle, the read in C2 and the write in C3
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(early_access.valid && late_access.valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_gnt_i |-> ctrl_req_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_gnt_i |-> !busy);

  // state changes only from C2, and only the invalidation of a clean line
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctrl_update_o.valid |-> drop && !ctrl_update_o.tag_write &&
                                           ctrl_update_o.state == MesiI);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drop |-> ctrl_update_o.valid && !early_access.valid);

  // every active holder of a dropped line aborts in the next cycle, and no other thread
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_abort_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     drop && probe_i.read[thread] && tx_state_i[thread].active &&
                     !committing_i[thread] |=>
                     abort_o[thread].valid && abort_o[thread].cause == CauseError &&
                     abort_o[thread].line == $past(
        c2_q.line
    ) && abort_o[thread].epoch == $past(
        tx_state_i[thread].epoch
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni) abort_o[thread].valid |-> $past(
        drop && probe_i.read[thread] && tx_state_i[thread].active && !committing_i[thread]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     abort_o[thread].valid || abort_o[thread] == '0);
  end

  // a pass frees its entry or keeps it, and never waits on an R bit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_o.valid |-> done_o.outcome inside {ScrubFree, ScrubAgain});

  // the two macro slots keep every install off the row between the read and the write
  assert property (@(posedge clk_i) disable iff (!rst_ni) c3_q.valid && c3_q.read |-> !installs(
      install_i, c3_q.set, c3_q.way
  ));

  // outputs merged by OR at the top are zero while not valid
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_o.valid || access_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctrl_update_o.valid || ctrl_update_o == '0);
`endif

endmodule

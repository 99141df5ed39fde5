module ewh_drain_late
  import ewh_pkg::*;
#(
    localparam int unsigned NumThreads = Threads,
    localparam int unsigned ChunkAddrWidth = PaddrWidth - $clog2(ChunkBytes)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input core_id_t core_id_i,

    input logic                         valid_i,
    input thread_t                      thread_i,
    input logic    [  SbIndexWidth-1:0] index_i,
    input logic    [ChunkAddrWidth-1:0] chunk_i,
    input logic                         tx_i,
    input epoch_t                       epoch_i,
    input way_t                         way_i,
    input logic                         merge_i,
    input logic                         mark_i,
    input logic                         owned_i,
    input logic                         requested_i,
    input logic                         push_i,
    input logic                         miss_i,
    input logic                         release_due_i,

    input epoch_t [NumThreads-1:0] tx_epoch_i,
    input logic   [NumThreads-1:0] tx_abort_i,
    input logic                    older_wins_i,
    input logic                    release_held_i,

    input logic        [NumThreads-1:0][ChunkBytes-1:0] sb_mask_i,
    input logic        [NumThreads-1:0][ChunkWidth-1:0] sb_data_i,
    input logic        [    Macros-1:0][ChunkWidth-1:0] macro_rdata_i,
    input chunk_meta_t [    Macros-1:0]                 macro_rmeta_i,

    output miss_req_t miss_req_o,
    input  logic      miss_taken_i,

    output refuse_query_t refuse_release_o,

    output line_access_t access_o,
    output logic         pop_o,

    output logic     wb_push_valid_o,
    output wb_push_t wb_push_o,

    output sb_mark_t [NumThreads-1:0] sb_mark_o,

    output ecc_report_t ecc_report_o,
    output logic        lost_o
);

  localparam int unsigned ChunkOffset = $clog2(ChunkBytes);

  logic epoch_ok;
  logic write_ok;
  line_addr_t line;
  logic [ChunkWidth-1:0] merged;
  chunk_meta_t merged_meta;
  logic merge;
  logic [ChunksPerLine-1:0][ChunkWidth-1:0] line_rdata;
  chunk_meta_t [ChunksPerLine-1:0] line_rmeta;
  logic [LineWidth-1:0] line_data;
  logic [WordsPerLine-1:0] line_poison;

  assign line = chunk_i[ChunkAddrWidth-1:OffsetWidth-ChunkOffset];
  assign epoch_ok = !tx_i || epoch_i == tx_epoch_i[thread_i];
  assign write_ok = epoch_ok && !(tx_i && tx_abort_i[thread_i]);

  // ownership miss, registered after the C2 lookup
  always_comb begin
    miss_req_o = '0;
    if (valid_i && miss_i && write_ok) begin
      miss_req_o.valid = 1'b1;
      miss_req_o.kind = MissOwn;
      miss_req_o.thread = thread_i;
      miss_req_o.tx = tx_i;
      miss_req_o.epoch = epoch_i;
      miss_req_o.id = load_id_t'(index_i);
      miss_req_o.addr = {chunk_i, ChunkOffset'(0)};
      miss_req_o.size = SizeByte;
    end
  end

  // refusal release
  always_comb begin
    refuse_release_o = '0;
    refuse_release_o.valid = older_wins_i && valid_i && !release_held_i &&
        (release_due_i || miss_taken_i);
    refuse_release_o.requester.core = core_id_i;
    refuse_release_o.requester.thread = thread_i;
    refuse_release_o.line = line;
    refuse_release_o.holder = ~thread_i;
  end

  // the line's macros as read in C2, corrected word by word
  always_comb begin
    for (int bank = 0; bank < ChunksPerLine; bank++) begin
      line_rdata[bank] = macro_rdata_i[{bank[1:0], line[1:0]}];
      line_rmeta[bank] = macro_rmeta_i[{bank[1:0], line[1:0]}];
    end
  end

  // merge write of a partial store
  assign merge = valid_i && merge_i && write_ok;

  ewh_drain_check u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .merge_i(merge),
      .push_i(wb_push_valid_o),
      .line_rdata_i(line_rdata),
      .line_rmeta_i(line_rmeta),
      .chunk_i(chunk_i[OffsetWidth-ChunkOffset-1:0]),
      .store_data_i(sb_data_i[thread_i]),
      .store_mask_i(sb_mask_i[thread_i]),
      .merged_o(merged),
      .merged_meta_o(merged_meta),
      .line_o(line_data),
      .line_poison_o(line_poison),
      .line_i(line),
      .way_i(way_i),
      .report_o(ecc_report_o),
      .lost_o(lost_o)
  );

  always_comb begin
    access_o = '0;
    pop_o = 1'b0;
    if (merge) begin
      access_o.valid = 1'b1;
      access_o.write = 1'b1;
      access_o.set_low = line[1:0];
      access_o.banks = ChunksPerLine'(1) << chunk_i[OffsetWidth-ChunkOffset-1:0];
      access_o.row = row_of(set_of(line), way_i);
      for (int bank = 0; bank < ChunksPerLine; bank++) begin
        access_o.data[bank] = access_o.banks[bank] ? merged : '0;
        access_o.meta[bank] = access_o.banks[bank] ? merged_meta : '0;
      end
      pop_o = 1'b1;
    end
  end

  // The push was promised room in C2 and goes out even in an abort cycle, because the
  // line may already have been invalidated with the W bit.
  always_comb begin
    wb_push_valid_o = valid_i && push_i;
    wb_push_o = '0;
    if (wb_push_valid_o) begin
      wb_push_o.write_clean = 1'b1;
      wb_push_o.line = line;
      wb_push_o.data = line_data;
      wb_push_o.poison = line_poison;
    end
  end

  // ownership marks
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      sb_mark_o[thread].valid = valid_i && (mark_i || miss_taken_i) && epoch_ok &&
          thread_i == thread_t'(thread);
      sb_mark_o[thread].index = index_i;
      sb_mark_o[thread].owned = owned_i;
      sb_mark_o[thread].requested = requested_i || miss_i;
    end
  end

`ifndef SYNTHESIS
  // no data write of a stale epoch or in the abort cycle of its thread
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(access_o.valid && !write_ok));

  // an ownership miss never leaves in the abort cycle of its transaction
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   miss_req_o.valid && miss_req_o.tx |-> !tx_abort_i[miss_req_o.thread]);
`endif

endmodule

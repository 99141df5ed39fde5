module ewh_drain_check
  import ewh_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // taken for a uniform parameter list
    parameter ewh_cfg_t Cfg = DefaultCfg,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned ChunkIndexWidth = $clog2(ChunksPerLine)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                            merge_i,
    input logic                                            push_i,
    input logic        [ChunksPerLine-1:0][ChunkWidth-1:0] line_rdata_i,
    input chunk_meta_t [ChunksPerLine-1:0]                 line_rmeta_i,

    input  logic        [ChunkIndexWidth-1:0] chunk_i,
    input  logic        [     ChunkWidth-1:0] store_data_i,
    input  logic        [     ChunkBytes-1:0] store_mask_i,
    output logic        [     ChunkWidth-1:0] merged_o,
    output chunk_meta_t                       merged_meta_o,

    output logic [   LineWidth-1:0] line_o,
    output logic [WordsPerLine-1:0] line_poison_o,

    input  line_addr_t  line_i,
    input  way_t        way_i,
    output ecc_report_t report_o,
    output logic        lost_o
);

  localparam int unsigned WordBytes = WordWidth / 8;

  typedef logic [DataPayloadWidth-1:0] payload_t;
  typedef logic [DataCheckWidth-1:0] check_t;

  function automatic word_meta_t meta_of(payload_t payload, check_t check);
    word_meta_t meta;
    meta.poison = payload[WordWidth];
    meta.check  = check;
    return meta;
  endfunction

  // every word of the line as read
  payload_t [WordsPerLine-1:0] corrected;
  check_t [WordsPerLine-1:0] syndrome;
  logic [WordsPerLine-1:0] uncorrectable;

  for (genvar word = 0; word < WordsPerLine; word++) begin : g_decode
    localparam int unsigned Chunk = word / WordsPerChunk;
    localparam int unsigned Lane = word % WordsPerChunk;
    payload_t payload;

    assign payload = {
      line_rmeta_i[Chunk][Lane].poison, line_rdata_i[Chunk][WordWidth*Lane+:WordWidth]
    };

    ewh_secded_dec #(
        .PayloadWidth(DataPayloadWidth),
        .CheckWidth  (DataCheckWidth),
        .Columns     (DataCodeColumns)
    ) u_decode (
        .payload_i      (payload),
        .check_i        (line_rmeta_i[Chunk][Lane].check),
        .payload_o      (corrected[word]),
        .syndrome_o     (syndrome[word]),
        // verilator lint_off PINCONNECTEMPTY
        // a nonzero syndrome is what counts here
        .corrected_o    (),
        // verilator lint_on PINCONNECTEMPTY
        .uncorrectable_o(uncorrectable[word])
    );

    assign line_o[WordWidth*word+:WordWidth] = corrected[word][WordWidth-1:0];
    assign line_poison_o[word] = corrected[word][WordWidth] || uncorrectable[word];
  end

  // merge of the store into the chunk it reads
  for (genvar lane = 0; lane < WordsPerChunk; lane++) begin : g_merge
    logic [WordBytes-1:0] mask;
    logic [WordIndexWidth-1:0] word;
    logic [WordWidth-1:0] keep;
    logic [WordWidth-1:0] raw;
    logic [WordWidth-1:0] flip;
    logic [WordWidth-1:0] data;
    payload_t payload;
    check_t store_check;
    check_t kept_check;
    check_t check;

    assign mask = store_mask_i[WordBytes*lane+:WordBytes];
    assign word = {chunk_i, 1'(lane)};
    assign raw  = line_rdata_i[chunk_i][WordWidth*lane+:WordWidth];

    always_comb begin
      for (int index = 0; index < WordWidth; index++) begin
        keep[index] = !mask[index/8];
        flip[index] = syndrome[word] == DataCodeColumns[index];
      end
      for (int index = 0; index < WordBytes; index++) begin
        data[8*index+:8] = mask[index] ? store_data_i[WordWidth*lane+8*index+:8]
                                       : corrected[word][8*index+:8];
      end
    end

    // a word the store covers is clean again, any other keeps its poison
    assign payload = {(mask != '1) && line_poison_o[word], data};

    // The check bits are encoded from the store bytes and the raw kept bytes, and a corrected
    // flip in a kept bit adds its column, which is the syndrome. The code is linear, so this
    // equals the code of the merged word and keeps the decoder out of the encoder's input.
    ewh_secded_enc #(
        .PayloadWidth(DataPayloadWidth),
        .CheckWidth  (DataCheckWidth),
        .Columns     (DataCodeColumns)
    ) u_store_code (
        .payload_i({1'b0, store_data_i[WordWidth*lane+:WordWidth] & ~keep}),
        .check_o  (store_check)
    );

    ewh_secded_enc #(
        .PayloadWidth(DataPayloadWidth),
        .CheckWidth  (DataCheckWidth),
        .Columns     (DataCodeColumns)
    ) u_kept_code (
        .payload_i({1'b0, raw & keep}),
        .check_o  (kept_check)
    );

    assign check = store_check ^ kept_check ^
        ((flip & keep) != '0 ? syndrome[word] : '0) ^
        (payload[WordWidth] ? DataCodeColumns[WordWidth] : '0);

    assign merged_o[WordWidth*lane+:WordWidth] = data;
    assign merged_meta_o[lane] = meta_of(payload, check);
  end

  // words in use: the chunk of a merge, or the whole line of a copy
  logic [WordsPerLine-1:0] used;
  logic [WordsPerLine-1:0] found;
  logic [WordsPerLine-1:0] first;
  logic [WordIndexWidth-1:0] first_index;
  ecc_report_t report_d;
  ecc_report_t report_q;

  always_comb begin
    used = '0;
    if (push_i) begin
      used = '1;
    end else if (merge_i) begin
      used[{chunk_i, 1'b0}+:WordsPerChunk] = '1;
    end
    for (int word = 0; word < WordsPerLine; word++) begin
      found[word] = used[word] && (syndrome[word] != '0);
    end
  end

  ewh_find_first #(
      .Cfg  (Cfg),
      .Width(WordsPerLine)
  ) u_first (
      .bits_i (found),
      .first_o(first),
      .index_o(first_index)
  );

  always_comb begin
    report_d = '0;
    report_d.valid = first != '0;
    report_d.uncorrectable = uncorrectable[first_index];
    report_d.set = set_of(line_i);
    report_d.way = way_i;
    report_d.word = first_index;
    report_d.syndrome = MaxCheckWidth'(syndrome[first_index]);
    report_d.line_known = 1'b1;
    report_d.line = line_i;
    if (!report_d.valid) begin
      report_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
    end else begin
      report_q <= report_d;
    end
  end

  assign report_o = report_q;
  assign lost_o = |(used & uncorrectable);

  if (WordsPerChunk * ChunksPerLine != WordsPerLine) begin : g_word_check
    $error("a line holds whole chunks of whole words");
  end

`ifndef SYNTHESIS
  // one operation in C3 at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(merge_i && push_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) report_d.valid |-> merge_i || push_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) lost_o |-> report_d.valid);
  for (genvar lane = 0; lane < WordsPerChunk; lane++) begin : g_poison_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     store_mask_i[WordBytes*lane+:WordBytes] == '1 |-> !merged_meta_o[lane].poison);
  end
`endif

endmodule

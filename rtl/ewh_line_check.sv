module ewh_line_check
  import ewh_pkg::*;
(
    input  logic        [     LineWidth-1:0] data_i,
    input  chunk_meta_t [ ChunksPerLine-1:0] meta_i,
    output logic        [     LineWidth-1:0] data_o,
    output logic        [  WordsPerLine-1:0] poison_o,
    output logic                             error_o,
    output logic                             uncorrectable_o,
    output logic                             lost_o,
    output logic        [WordIndexWidth-1:0] word_o,
    output logic        [ MaxCheckWidth-1:0] syndrome_o
);

  logic [WordsPerLine-1:0][DataCheckWidth-1:0] syndrome;
  logic [WordsPerLine-1:0] word_error;
  logic [WordsPerLine-1:0] word_uncorrectable;

  // per-word decode
  for (genvar word = 0; word < WordsPerLine; word++) begin : g_word
    word_meta_t meta;
    logic [DataPayloadWidth-1:0] payload;
    logic corrected;

    assign meta = meta_i[word/WordsPerChunk][word%WordsPerChunk];

    ewh_secded_dec #(
        .PayloadWidth(DataPayloadWidth),
        .CheckWidth  (DataCheckWidth),
        .Columns     (DataCodeColumns)
    ) u_decode (
        .payload_i({meta.poison, data_i[word*WordWidth+:WordWidth]}),
        .check_i(meta.check),
        .payload_o(payload),
        .syndrome_o(syndrome[word]),
        .corrected_o(corrected),
        .uncorrectable_o(word_uncorrectable[word])
    );

    assign data_o[word*WordWidth+:WordWidth] = payload[WordWidth-1:0];
    assign poison_o[word] = payload[WordWidth] || word_uncorrectable[word];
    assign word_error[word] = corrected || word_uncorrectable[word];
  end

  assign lost_o = |word_uncorrectable;

  // lowest word in error
  always_comb begin
    error_o = 1'b0;
    uncorrectable_o = 1'b0;
    word_o = '0;
    syndrome_o = '0;
    for (int word = WordsPerLine - 1; word >= 0; word--) begin
      if (word_error[word]) begin
        error_o = 1'b1;
        uncorrectable_o = word_uncorrectable[word];
        word_o = WordIndexWidth'(word);
        syndrome_o[DataCheckWidth-1:0] = syndrome[word];
      end
    end
  end

`ifndef SYNTHESIS
  // a nonzero syndrome is always either corrected or uncorrectable
  for (genvar word = 0; word < WordsPerLine; word++) begin : g_check
    always_comb begin
      assert (word_error[word] == (syndrome[word] != '0));
    end
  end
`endif

endmodule

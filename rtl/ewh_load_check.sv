module ewh_load_check
  import ewh_pkg::*;
(
    input  logic        [   ChunkWidth-1:0] chunk_i,
    input  chunk_meta_t                     meta_i,
    input  paddr_t                          addr_i,
    output logic        [LoadDataWidth-1:0] data_o,
    output logic                            poisoned_o,
    output logic        [MaxCheckWidth-1:0] syndrome_o,
    output logic                            uncorrectable_o
);

  localparam int unsigned WordOffsetWidth = $clog2(WordWidth / 8);
  localparam int unsigned ChunkOffsetWidth = $clog2(ChunkBytes);

  typedef logic [DataPayloadWidth-1:0] payload_t;

  // word of the load
  logic word_select;
  word_meta_t meta;
  payload_t payload;
  payload_t corrected;
  logic [DataCheckWidth-1:0] syndrome;
  logic [WordWidth-1:0] word;
  logic corrected_bit;

  assign word_select = addr_i[ChunkOffsetWidth-1];
  assign meta = meta_i[word_select];
  assign payload = {meta.poison, chunk_i[WordWidth*word_select+:WordWidth]};

  ewh_secded_dec #(
      .PayloadWidth(DataPayloadWidth),
      .CheckWidth  (DataCheckWidth),
      .Columns     (DataCodeColumns)
  ) u_decode (
      .payload_i      (payload),
      .check_i        (meta.check),
      .payload_o      (corrected),
      .syndrome_o     (syndrome),
      .corrected_o    (corrected_bit),
      .uncorrectable_o(uncorrectable_o)
  );

  assign syndrome_o = syndrome;

  // alignment within the word
  assign word = corrected[WordWidth-1:0] >> {addr_i[WordOffsetWidth-1:0], 3'b000};
  assign data_o = word;
  assign poisoned_o = corrected[WordWidth] || uncorrectable_o;

  // verilator lint_off UNUSEDSIGNAL
  // only the offset within the chunk selects
  logic unused_addr;
  assign unused_addr = ^addr_i[PaddrWidth-1:ChunkOffsetWidth];
  // verilator lint_on UNUSEDSIGNAL

  if (LoadDataWidth > WordWidth) begin : g_width_check
    $error("a load reads within one word");
  end

`ifndef SYNTHESIS
  always_comb begin
    assert final (!(corrected_bit && uncorrectable_o));
    assert final ((syndrome == '0) == !(corrected_bit || uncorrectable_o));
  end
`endif

endmodule

module ewh_data_array
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    localparam int unsigned MacroRows = (Sets / MacrosPerBank) * Ways
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        [Macros-1:0]                 macro_req_i,
    input  logic        [Macros-1:0]                 macro_write_i,
    input  macro_row_t  [Macros-1:0]                 macro_row_i,
    input  logic        [Macros-1:0][ChunkWidth-1:0] macro_wdata_i,
    input  chunk_meta_t [Macros-1:0]                 macro_wmeta_i,
    output logic        [Macros-1:0][ChunkWidth-1:0] macro_rdata_o,
    output chunk_meta_t [Macros-1:0]                 macro_rmeta_o,

    input  ecc_inject_t inject_i,
    output logic        inject_done_o
);

  localparam int unsigned MetaWidth = $bits(chunk_meta_t);

  typedef logic [DataCodeWidth-1:0] codeword_t;
  typedef logic [CheckMacroWidth-1:0] check_row_t;

  // injection into word 0 of the lowest macro written
  logic                   inject;
  codeword_t              inject_flip;
  logic      [Macros-1:0] inject_macro;

  always_comb begin
    for (int unsigned index = 0; index < DataCodeWidth; index++) begin
      inject_flip[index] = (inject_i.first == CodeBitWidth'(index)) ||
          (inject_i.two && (inject_i.second == CodeBitWidth'(index)));
    end
  end

  assign inject = inject_i.valid && !inject_i.tag && (macro_write_i != '0);
  assign inject_macro = macro_write_i & ~(macro_write_i - 1'b1);
  assign inject_done_o = inject;

  logic        [Macros-1:0][ChunkWidth-1:0] write_data;
  chunk_meta_t [Macros-1:0]                 write_meta;

  always_comb begin
    write_data = macro_wdata_i;
    write_meta = macro_wmeta_i;
    for (int macro = 0; macro < Macros; macro++) begin
      if (inject && inject_macro[macro]) begin
        write_data[macro][WordWidth-1:0] ^= inject_flip[WordWidth-1:0];
        write_meta[macro][0].poison ^= inject_flip[WordWidth];
        write_meta[macro][0].check ^= inject_flip[DataPayloadWidth+:DataCheckWidth];
      end
    end
  end

  // macro {bank, set[1:0]} holds row {set[SetWidth-1:2], way}, and its check macro the same row
  for (genvar macro = 0; macro < Macros; macro++) begin : g_macro
    // verilator lint_off UNUSEDSIGNAL
    // the check macro is wider than the meta of one row
    check_row_t check_rdata;
    // verilator lint_on UNUSEDSIGNAL

    ewh_sram_1rw #(
        .Cfg  (Cfg),
        .Rows (MacroRows),
        .Width(ChunkWidth)
    ) u_sram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (macro_req_i[macro]),
        .write_i(macro_write_i[macro]),
        .addr_i (macro_row_i[macro]),
        .wdata_i(write_data[macro]),
        .rdata_o(macro_rdata_o[macro])
    );

    ewh_sram_1rw #(
        .Cfg  (Cfg),
        .Rows (MacroRows),
        .Width(CheckMacroWidth)
    ) u_check (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (macro_req_i[macro]),
        .write_i(macro_write_i[macro]),
        .addr_i (macro_row_i[macro]),
        .wdata_i(check_row_t'(write_meta[macro])),
        .rdata_o(check_rdata)
    );

    assign macro_rmeta_o[macro] = check_rdata[MetaWidth-1:0];
  end

  if (MacroRows != 2 ** MacroRowWidth) begin : g_geometry_check
    $error("the data array geometry does not match the package widths");
  end

  if ((MetaWidth > CheckMacroWidth) || (DataCodeWidth > 2 ** CodeBitWidth)) begin : g_meta_check
    $error("the check macro or the injection index is too narrow for the data code");
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) (macro_write_i & ~macro_req_i) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) inject |-> $onehot(inject_macro));
`endif

endmodule

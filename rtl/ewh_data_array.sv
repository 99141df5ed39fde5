module ewh_data_array
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    localparam int unsigned MacroRows = (Sets / MacrosPerBank) * Ways
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       [Macros-1:0]                 macro_req_i,
    input  logic       [Macros-1:0]                 macro_write_i,
    input  macro_row_t [Macros-1:0]                 macro_row_i,
    input  logic       [Macros-1:0][ChunkWidth-1:0] macro_wdata_i,
    output logic       [Macros-1:0][ChunkWidth-1:0] macro_rdata_o
);

  // macro {bank, set[1:0]} holds row {set[SetWidth-1:2], way}
  for (genvar macro = 0; macro < Macros; macro++) begin : g_macro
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
        .wdata_i(macro_wdata_i[macro]),
        .rdata_o(macro_rdata_o[macro])
    );
  end

  if (MacroRows != 2 ** MacroRowWidth) begin : g_geometry_check
    $error("the data array geometry does not match the package widths");
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) (macro_write_i & ~macro_req_i) == '0);
`endif

endmodule

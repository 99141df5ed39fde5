// read data is left free, which covers every content of the tag rows
module ewh_regfile_1r1w
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter int unsigned Rows = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Rows > 1) ? $clog2(Rows) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 read_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,

    input logic                 write_i,
    input logic [AddrWidth-1:0] waddr_i,
    input logic [    Width-1:0] wdata_i,
    input logic [    Width-1:0] wmask_i
);

  (* anyseq *) logic [Width-1:0] free_data;

  assign rdata_o = free_data;

endmodule

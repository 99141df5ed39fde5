module ewh_regfile_1r1w
  import ewh_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // taken for a uniform parameter list, the geometry comes from Rows and Width
    parameter ewh_cfg_t Cfg = DefaultCfg,
    // verilator lint_on UNUSEDPARAM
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

`ifdef EWH_ASAP7_MACROS
  // The smaller arrays of the reduced build use the same macro, with the upper rows unused.
  localparam bit UseMacro = (Rows <= 128) && (Width == 64);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (read_i),
        .raddr_in (7'(raddr_i)),
        .rdata_out(rdata_o),
        .wclk     (clk_i),
        .wen_in   (write_i),
        .waddr_in (7'(waddr_i)),
        .wdata_in (wdata_i),
        .wmask_in (wmask_i)
    );
  end else begin : g_model
    logic [Width-1:0] mem_q[Rows];
    logic [Width-1:0] rdata_q;

    // a read of the row being written returns the old contents
    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
      if (read_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({read_i, write_i}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> !$isunknown(wmask_i));

  if (Rows != 2 ** AddrWidth) begin : g_range_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> 32'(raddr_i) < Rows);
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> 32'(waddr_i) < Rows);
  end
`endif

endmodule

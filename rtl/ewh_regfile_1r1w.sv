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
    logic [Width-1:0] write_mask;

`ifndef SYNTHESIS
    // testbench backdoor, where a stuck bit keeps its value through every write
    typedef logic [AddrWidth-1:0] row_t;
    typedef logic [$clog2(Width)-1:0] bit_t;

    logic [Width-1:0] stuck_mask[Rows];

    initial begin
      for (int row = 0; row < Rows; row++) begin
        stuck_mask[row] = '0;
      end
    end

    function automatic void backdoor_flip(row_t row, bit_t bit_index);
      if (!stuck_mask[row][bit_index]) begin
        mem_q[row][bit_index] = !mem_q[row][bit_index];
      end
    endfunction

    function automatic void backdoor_stick(row_t row, bit_t bit_index, logic value);
      stuck_mask[row][bit_index] = 1'b1;
      mem_q[row][bit_index] = value;
    endfunction

    function automatic void backdoor_release(row_t row, bit_t bit_index);
      stuck_mask[row][bit_index] = 1'b0;
    endfunction

    function automatic logic backdoor_read(row_t row, bit_t bit_index);
      return mem_q[row][bit_index];
    endfunction

    assign write_mask = wmask_i & ~stuck_mask[waddr_i];
`else
    assign write_mask = wmask_i;
`endif

    // a read of the row being written returns the old contents
    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem_q[waddr_i] <= (mem_q[waddr_i] & ~write_mask) | (wdata_i & write_mask);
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

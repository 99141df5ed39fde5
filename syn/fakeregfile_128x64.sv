module fakeregfile_128x64 #(
    parameter int unsigned Rows = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Rows)
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [    Width-1:0] rdata_out,

    input logic                 wclk,
    input logic                 wen_in,
    input logic [AddrWidth-1:0] waddr_in,
    input logic [    Width-1:0] wdata_in,
    input logic [    Width-1:0] wmask_in
);

  logic [Width-1:0] mem_q[Rows];

  // read port, known only in the cycle after a read
  always_ff @(posedge rclk) begin
    rdata_out <= 'x;
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

  // a read of the row being written returns the old contents
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule

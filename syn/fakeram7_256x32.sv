module fakeram7_256x32 #(
    parameter int unsigned Rows = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Rows)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] mem_q[Rows];

  // The output is known only in the cycle after a read, so it goes to X in every other
  // cycle to show a design that holds on to it.
  always_ff @(posedge clk) begin
    rd_out <= 'x;
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

endmodule

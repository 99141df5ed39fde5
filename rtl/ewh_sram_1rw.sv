module ewh_sram_1rw
  import ewh_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // taken for a uniform parameter list, the geometry comes from Rows and Width
    parameter ewh_cfg_t Cfg = DefaultCfg,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned Rows = 256,
    parameter int unsigned Width = 128,
    localparam int unsigned AddrWidth = (Rows > 1) ? $clog2(Rows) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 req_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef EWH_ASAP7_MACROS
  // The smaller arrays of the reduced build use the same macros, with the upper rows unused.
  localparam bit UseDataMacro = (Rows <= 256) && (Width == 128);
  localparam bit UseCheckMacro = (Rows <= 256) && (Width == 32);
`else
  localparam bit UseDataMacro = 1'b0;
  localparam bit UseCheckMacro = 1'b0;
`endif

  if (UseDataMacro) begin : g_macro
    fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (write_i),
        .addr_in(8'(addr_i)),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (UseCheckMacro) begin : g_check_macro
    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (write_i),
        .addr_in(8'(addr_i)),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : g_model
    logic [Width-1:0] mem_q[Rows];
    logic [Width-1:0] rdata_q;
    logic [Width-1:0] write_value;

`ifndef SYNTHESIS
    // testbench backdoor, where a stuck bit keeps its value through every write
    typedef logic [AddrWidth-1:0] row_t;
    typedef logic [$clog2(Width)-1:0] bit_t;

    logic [Width-1:0] stuck_mask [Rows];
    logic [Width-1:0] stuck_value[Rows];

    initial begin
      for (int row = 0; row < Rows; row++) begin
        stuck_mask[row]  = '0;
        stuck_value[row] = '0;
      end
    end

    function automatic void backdoor_flip(row_t row, bit_t bit_index);
      if (!stuck_mask[row][bit_index]) begin
        mem_q[row][bit_index] = !mem_q[row][bit_index];
      end
    endfunction

    function automatic void backdoor_stick(row_t row, bit_t bit_index, logic value);
      stuck_mask[row][bit_index] = 1'b1;
      stuck_value[row][bit_index] = value;
      mem_q[row][bit_index] = value;
    endfunction

    function automatic void backdoor_release(row_t row, bit_t bit_index);
      stuck_mask[row][bit_index] = 1'b0;
    endfunction

    function automatic logic backdoor_read(row_t row, bit_t bit_index);
      return mem_q[row][bit_index];
    endfunction

    assign write_value = (wdata_i & ~stuck_mask[addr_i]) | (stuck_value[addr_i] & stuck_mask[addr_i]);
`else
    assign write_value = wdata_i;
`endif

    // read data is held until the next read, the macro only guarantees the cycle after
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (write_i) begin
          mem_q[addr_i] <= write_value;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown({write_i, addr_i}));

  if (Rows != 2 ** AddrWidth) begin : g_range_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> 32'(addr_i) < Rows);
  end
`endif

endmodule

module ewh_rr_arb
  import ewh_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // taken for a uniform parameter list, the width comes from N
    parameter ewh_cfg_t Cfg = DefaultCfg,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned N = 2,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic [         N-1:0] req_i,
    input  logic                  accept_i,
    output logic [         N-1:0] gnt_o,
    output logic [IndexWidth-1:0] gnt_index_o
);

  typedef logic [N-1:0] vector_t;

  // requesters above the last accepted one go first
  vector_t above_q;
  vector_t masked;

  function automatic vector_t lowest(vector_t value);
    return value & (~value + 1'b1);
  endfunction

  assign masked = req_i & above_q;
  assign gnt_o  = (masked != '0) ? lowest(masked) : lowest(req_i);

  always_comb begin
    gnt_index_o = '0;
    for (int index = 0; index < N; index++) begin
      if (gnt_o[index]) begin
        gnt_index_o = IndexWidth'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (accept_i && (req_i != '0)) begin
      above_q <= ~(gnt_o | (gnt_o - 1'b1));
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (gnt_o != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i |-> (gnt_o != '0));
`endif

endmodule

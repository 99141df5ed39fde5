module ewh_rr_arb
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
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
  vector_t masked_first;
  vector_t request_first;
  logic [IndexWidth-1:0] masked_index;
  logic [IndexWidth-1:0] request_index;

  assign masked = req_i & above_q;

  ewh_find_first #(
      .Cfg  (Cfg),
      .Width(N)
  ) u_masked_first (
      .bits_i (masked),
      .first_o(masked_first),
      .index_o(masked_index)
  );

  ewh_find_first #(
      .Cfg  (Cfg),
      .Width(N)
  ) u_request_first (
      .bits_i (req_i),
      .first_o(request_first),
      .index_o(request_index)
  );

  assign gnt_o = (masked != '0) ? masked_first : request_first;
  assign gnt_index_o = (masked != '0) ? masked_index : request_index;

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

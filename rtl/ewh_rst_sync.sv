module ewh_rst_sync
  import ewh_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // taken for a uniform parameter list, the synchronizer has no configuration
    parameter ewh_cfg_t Cfg = DefaultCfg,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic rst_no
);

  // verilator lint_off SYNCASYNCNET
  // the released reset drives asynchronous resets and the assertions' disable iff downstream
  logic [Stages-1:0] sync_q;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  if (Stages < 2) begin : g_stages_check
    $error("a reset synchronizer needs at least two stages");
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no);
`endif

endmodule

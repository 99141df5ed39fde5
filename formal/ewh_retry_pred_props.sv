module ewh_retry_pred_props
  import ewh_pkg::*;
#(
    localparam int unsigned UnitMax = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // verilator lint_off UNUSEDSIGNAL
    // only the predictor fields are followed
    input mode_cfg_t mode_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic interrupt_i,
    input logic abort_i,
    input abort_cause_e abort_cause_i,
    input logic abort_winner_tx_i,
    input logic begin_hold_i,
    input logic [RunWidth-1:0] run_i
);

  localparam int unsigned HeldWidth = HoldWidth + 1;

  typedef logic [HeldWidth-1:0] held_t;
  typedef logic [BackoffLimitWidth-1:0] limit_t;

  // the last draw: its cap, the bound of its run with the largest unit, and the held cycles since
  logic draw;
  limit_t draw_bits;
  logic [RunWidth-1:0] run_next;

  logic drawn_q;
  held_t cap_q;
  held_t bound_q;
  held_t held_q;

  assign draw = abort_i && abort_cause_i == CauseConflict && abort_winner_tx_i && mode_i.predictor;
  assign run_next = (run_i == '1) ? run_i : run_i + 1'b1;
  assign draw_bits = (run_next < RunWidth'(mode_i.backoff_limit)) ? limit_t'(run_next) :
      mode_i.backoff_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drawn_q <= 1'b0;
      cap_q   <= '0;
      bound_q <= '0;
      held_q  <= '0;
    end else begin
      if (draw) begin
        drawn_q <= 1'b1;
        cap_q   <= held_t'(mode_i.hold_cap);
        bound_q <= held_t'((32'd1 << draw_bits) - 32'd1) * held_t'(UnitMax);
        held_q  <= '0;
      end else if (begin_hold_i && (held_q != '1)) begin
        held_q <= held_q + held_t'(1);
      end
    end
  end

  // a hold follows a draw, stays under the cap of that draw and under the bound of its run
  assert property (@(posedge clk_i) disable iff (!rst_ni) !begin_hold_i || drawn_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !begin_hold_i || (held_q < cap_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !begin_hold_i || (held_q < bound_q));

  // an interrupt or a predictor mode of 0 lets a BEGIN through at once
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !begin_hold_i || (mode_i.predictor && !interrupt_i));

endmodule

module ewh_retry_pred
  import ewh_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // taken for a uniform parameter list
    parameter ewh_cfg_t Cfg = DefaultCfg
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input core_id_t  core_id_i,
    input thread_t   thread_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the predictor fields are used here
    input mode_cfg_t mode_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic      interrupt_i,

    // verilator lint_off UNUSEDSIGNAL
    // the epoch, depth and drain flag are not needed
    input tx_state_t    tx_state_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic         begin_i,
    input logic         commit_i,
    input logic         abort_i,
    input abort_cause_e abort_cause_i,
    input logic         abort_winner_tx_i,
    input logic         ack_abandon_i,
    input logic         begin_presented_i,

    output logic                       begin_hold_o,
    output logic        [RunWidth-1:0] run_o,
    output retry_hint_e                hint_o,
    output logic                       held_cycle_o,
    output logic                       held_begin_o
);

  localparam int unsigned UnitWidth = 11;
  localparam int unsigned LfsrWidth = 16;
  localparam int unsigned DrawWidth = 6;
  localparam int unsigned UnitShift = 3;

  typedef logic [RunWidth-1:0] run_t;
  typedef logic [UnitWidth-1:0] unit_t;
  typedef logic signed [UnitWidth:0] unit_diff_t;
  typedef logic [LfsrWidth-1:0] lfsr_t;
  typedef logic [DrawWidth-1:0] draw_t;
  typedef logic [HoldWidth-1:0] hold_t;
  typedef logic [BackoffLimitWidth-1:0] limit_t;

  localparam unit_t UnitMin = unit_t'(16);
  localparam unit_t UnitMax = unit_t'(1024);
  localparam unit_t UnitReset = unit_t'(64);
  localparam lfsr_t LfsrTaps = 16'hB400;
  localparam lfsr_t SeedBase = 16'hACE1;
  localparam limit_t LimitMax = limit_t'(DrawWidth);

  // run of conflict aborts lost to a transactional winner
  run_t run_q;
  logic lost_to_tx;
  run_t run_next;

  assign lost_to_tx = abort_i && abort_cause_i == CauseConflict && abort_winner_tx_i;
  assign run_next   = (run_q == '1) ? run_q : run_q + run_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else begin
      if (abort_i) begin
        if (abort_cause_i != CauseConflict) begin
          run_q <= '0;
        end else if (abort_winner_tx_i) begin
          run_q <= run_next;
        end
      end else if (commit_i || ack_abandon_i) begin
        run_q <= '0;
      end
    end
  end

  assign run_o  = run_q;
  assign hint_o = (run_q >= mode_i.fallback_run) ? HintFallBack : HintRetry;

  // length of the running transaction, saturating at the largest unit
  unit_t length_q;
  unit_t length_clamped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q <= '0;
    end else begin
      if (begin_i) begin
        length_q <= unit_t'(1);
      end else if (length_q < UnitMax) begin
        length_q <= length_q + unit_t'(1);
      end
    end
  end

  assign length_clamped = (length_q < UnitMin) ? UnitMin : length_q;

  // unit: running average of committed lengths, weight one eighth
  unit_t unit_q;
  unit_diff_t unit_diff;
  unit_diff_t unit_step;

  assign unit_diff = unit_diff_t'({1'b0, length_clamped}) - unit_diff_t'({1'b0, unit_q});
  assign unit_step = unit_diff >>> UnitShift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_q <= UnitReset;
    end else begin
      if (commit_i) begin
        unit_q <= unit_t'(unit_diff_t'({1'b0, unit_q}) + unit_step);
      end
    end
  end

  // The seed depends on the core ID, so it is loaded in the first cycle after reset to keep a
  // constant value on the asynchronous reset.
  lfsr_t lfsr_q;
  logic  seeded_q;
  lfsr_t seed;

  assign seed = SeedBase ^ {1'b0, thread_i, core_id_i, 8'h00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seeded_q <= 1'b0;
      lfsr_q   <= SeedBase;
    end else begin
      seeded_q <= 1'b1;
      if (!seeded_q) begin
        lfsr_q <= seed;
      end else begin
        lfsr_q <= (lfsr_q >> 1) ^ (lfsr_q[0] ? LfsrTaps : '0);
      end
    end
  end

  // draw of the back-off in units
  limit_t limit;
  limit_t draw_bits;
  draw_t  draw_mask;
  draw_t  draw;
  logic   draw_hold;

  assign limit = (mode_i.backoff_limit > LimitMax) ? LimitMax : mode_i.backoff_limit;
  assign draw_bits = (run_next < run_t'(limit)) ? limit_t'(run_next) : limit;
  assign draw_mask = draw_t'((7'd1 << draw_bits) - 7'd1);
  assign draw = lfsr_q[DrawWidth-1:0] & draw_mask;
  assign draw_hold = lost_to_tx && mode_i.predictor;

  // hold counters: units left, cycles left of the current unit, cycles left under the cap
  draw_t units_left_q;
  unit_t unit_left_q;
  hold_t cap_left_q;
  logic  hold_active;
  logic  hold_end;

  assign hold_active = (units_left_q != '0) && (cap_left_q != '0);
  assign hold_end = interrupt_i || !mode_i.predictor || ack_abandon_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      units_left_q <= '0;
      unit_left_q  <= '0;
      cap_left_q   <= '0;
    end else begin
      if (draw_hold) begin
        units_left_q <= draw;
        unit_left_q  <= unit_q;
        cap_left_q   <= mode_i.hold_cap;
      end else if (hold_end) begin
        units_left_q <= '0;
        cap_left_q   <= '0;
      end else if (hold_active) begin
        cap_left_q <= cap_left_q - hold_t'(1);
        if (unit_left_q == unit_t'(1)) begin
          units_left_q <= units_left_q - draw_t'(1);
          unit_left_q  <= unit_q;
        end else begin
          unit_left_q <= unit_left_q - unit_t'(1);
        end
      end
    end
  end

  assign begin_hold_o = hold_active && mode_i.predictor && !interrupt_i;

  // held BEGINs and cycles
  logic held_cycle_q;

  assign held_cycle_o = begin_hold_o && begin_presented_i && !tx_state_i.active &&
      !tx_state_i.aborted;
  assign held_begin_o = held_cycle_o && !held_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_cycle_q <= 1'b0;
    end else begin
      held_cycle_q <= held_cycle_o;
    end
  end

`ifndef SYNTHESIS
  // hold drawn at the abort, its bound from the run, and the cycles it has lasted
  logic [31:0] expected_hold_q;
  logic [31:0] bound_hold_q;
  logic [31:0] elapsed_q;
  logic hold_active_d_q;
  logic hold_end_d_q;

  function automatic logic [31:0] min_hold(logic [31:0] cycles, hold_t cap);
    return (cycles < 32'(cap)) ? cycles : 32'(cap);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_hold_q <= '0;
      bound_hold_q <= '0;
      elapsed_q <= '0;
      hold_active_d_q <= 1'b0;
      hold_end_d_q <= 1'b0;
    end else begin
      hold_active_d_q <= hold_active;
      hold_end_d_q <= hold_end;
      if (draw_hold) begin
        expected_hold_q <= min_hold(32'(draw) * 32'(unit_q), mode_i.hold_cap);
        bound_hold_q <= min_hold(((32'd1 << draw_bits) - 32'd1) * 32'(unit_q), mode_i.hold_cap);
        elapsed_q <= '0;
      end else if (hold_active) begin
        elapsed_q <= elapsed_q + 32'd1;
      end
    end
  end

  // a hold never outlasts its draw, and the draw never exceeds the bound of the run
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !hold_active || (elapsed_q < expected_hold_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) expected_hold_q <= bound_hold_q);

  // a hold that is not cut short lasts exactly its draw
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(hold_active_d_q && !hold_active && !hold_end_d_q) ||
                   (elapsed_q == expected_hold_q));

  // no hold while the thread is in a transaction
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hold_active && tx_state_i.active));

  // the unit stays in range and the draw uses at least one bit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (unit_q >= UnitMin) && (unit_q <= UnitMax));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lost_to_tx || (draw_bits != '0));

  // the generator never reaches zero
  assert property (@(posedge clk_i) disable iff (!rst_ni) lfsr_q != '0);
`endif

endmodule

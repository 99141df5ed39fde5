module ewh_tag_array_props
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type state_update_t = ewh_pkg::state_update_t,
    localparam int unsigned NumThreads = Threads
) (
    input logic clk_i,
    input logic rst_ni,

    // the line that the properties follow, and its state flops
    input set_t                   select_set_i,
    input way_t                   select_way_i,
    input mesi_e                  line_state_i,
    input logic  [NumThreads-1:0] line_read_i,
    input logic  [NumThreads-1:0] line_write_i,

    // verilator lint_off UNUSEDSIGNAL
    // only the fields that reach the state flops are followed
    input state_update_t                  ctrl_update_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic          [NumThreads-1:0] commit_i,
    input logic          [NumThreads-1:0] abort_i,
    input logic          [NumThreads-1:0] release_i
);

  typedef logic [NumThreads-1:0] threads_t;

  // the line as the control update of this cycle leaves it, before the flash operations
  logic     on_line;
  mesi_e    state_after;
  threads_t write_after;
  logic     owned_after;
  logic     single_after;

  assign on_line = ctrl_update_i.valid && (ctrl_update_i.set == select_set_i) &&
      (ctrl_update_i.way == select_way_i);
  assign state_after = (on_line && ctrl_update_i.state_write) ? ctrl_update_i.state : line_state_i;
  assign write_after = on_line ?
      ((line_write_i & ~ctrl_update_i.write_clear) | ctrl_update_i.write_set) : line_write_i;
  assign owned_after = (state_after == MesiE) || (state_after == MesiM);
  assign single_after = $countones(write_after) <= 1;

  // previous cycle
  threads_t commit_q;
  threads_t abort_q;
  threads_t release_q;
  threads_t abort_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= '0;
      abort_q <= '0;
      release_q <= '0;
      abort_write_q <= '0;
    end else begin
      commit_q <= commit_i;
      abort_q <= abort_i;
      release_q <= release_i;
      abort_write_q <= abort_i & write_after;
    end
  end

  // control agents: W of one thread at a time, and W only on an owned line unless its thread
  // aborts in the same cycle
  assume property (@(posedge clk_i) disable iff (!rst_ni) !on_line || single_after);
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !on_line || ((write_after & ~abort_i) == '0) || owned_after);

  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread
    // abort clears the thread's R and W bits, also a W bit set in the abort cycle
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !abort_q[thread] || (!line_read_i[thread] && !line_write_i[thread]));

    // and invalidates the line
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !abort_write_q[thread] || (line_state_i == MesiI));

    // commit clears R, release clears W
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !commit_q[thread] || !line_read_i[thread]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !release_q[thread] || !line_write_i[thread]);
  end

  // one writer, on an owned line
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(line_write_i) <= 1);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (line_write_i == '0) || (line_state_i == MesiE) || (line_state_i == MesiM));

endmodule

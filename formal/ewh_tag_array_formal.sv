module ewh_tag_array_formal
  import ewh_pkg::*;
#(
    localparam int unsigned LoadPorts = 2,
    localparam int unsigned NumThreads = Threads,
    localparam int unsigned NumWays = Ways
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    [LoadPorts-1:0] load_lookup_i,
    input set_t    [LoadPorts-1:0] load_set_i,
    input tag_t    [LoadPorts-1:0] load_tag_i,
    input logic    [LoadPorts-1:0] load_read_set_i,
    input thread_t [LoadPorts-1:0] load_thread_i,
    input logic    [LoadPorts-1:0] load_touch_i,

    input logic                        ctrl_lookup_i,
    input set_t                        ctrl_set_i,
    input tag_t                        ctrl_tag_i,
    input thread_t                     victim_thread_i,
    input logic          [NumWays-1:0] victim_mask_i,
    input state_update_t               ctrl_update_i,
    input tag_pin_t                    pin_i,

    input logic [NumThreads-1:0] commit_i,
    input logic [NumThreads-1:0] abort_i,
    input logic [NumThreads-1:0] release_i,

    input set_t select_set_i,
    input way_t select_way_i
);

  // reset in the first cycle only, followed line fixed
  logic started_q = 1'b0;
  set_t select_set_q;
  way_t select_way_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    select_set_q <= select_set_i;
    select_way_q <= select_way_i;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (started_q) begin
      assume (select_set_i == select_set_q);
      assume (select_way_i == select_way_q);
    end
  end

  lookup_result_t [LoadPorts-1:0] load_result;
  lookup_result_t                 ctrl_result;
  victim_t                        victim;

  ewh_tag_array u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_lookup_i  (load_lookup_i),
      .load_set_i     (load_set_i),
      .load_tag_i     (load_tag_i),
      .load_result_o  (load_result),
      .load_read_set_i(load_read_set_i),
      .load_thread_i  (load_thread_i),
      .load_touch_i   (load_touch_i),
      .ctrl_lookup_i  (ctrl_lookup_i),
      .ctrl_set_i     (ctrl_set_i),
      .ctrl_tag_i     (ctrl_tag_i),
      .ctrl_result_o  (ctrl_result),
      .pin_i          (pin_i),
      .victim_thread_i(victim_thread_i),
      .victim_mask_i  (victim_mask_i),
      .victim_o       (victim),
      .ctrl_update_i  (ctrl_update_i),
      .commit_i       (commit_i),
      .abort_i        (abort_i),
      .release_i      (release_i),
      .inject_i       ('0)
  );

  ewh_tag_array_props u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .select_set_i (select_set_i),
      .select_way_i (select_way_i),
      .line_state_i (u_dut.lines_q[select_set_i][select_way_i].state),
      .line_read_i  (u_dut.lines_q[select_set_i][select_way_i].read),
      .line_write_i (u_dut.lines_q[select_set_i][select_way_i].write),
      .ctrl_update_i(ctrl_update_i),
      .commit_i     (commit_i),
      .abort_i      (abort_i),
      .release_i    (release_i)
  );

endmodule

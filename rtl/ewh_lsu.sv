module ewh_lsu
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type load_req_t = ewh_pkg::load_req_t,
    parameter type load_rsp_t = ewh_pkg::load_rsp_t,
    parameter type ctrl_req_t = ewh_pkg::ctrl_req_t,
    parameter type line_access_t = ewh_pkg::line_access_t,
    parameter type miss_req_t = ewh_pkg::miss_req_t,
    parameter type refuse_query_t = ewh_pkg::refuse_query_t,
    localparam int unsigned LoadPorts = 2,
    localparam int unsigned NumThreads = Threads
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the asynchronous reset on the clock
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input core_id_t   core_id_i,
    input timestamp_t time_i,

    input  logic      [LoadPorts-1:0] load_req_valid_i,
    output logic      [LoadPorts-1:0] load_req_ready_o,
    input  logic      [LoadPorts-1:0] load_block_i,
    input  load_req_t [LoadPorts-1:0] load_req_i,
    output logic      [LoadPorts-1:0] load_rsp_valid_o,
    output load_rsp_t [LoadPorts-1:0] load_rsp_o,

    output logic           [LoadPorts-1:0] tag_lookup_o,
    output set_t           [LoadPorts-1:0] tag_set_o,
    output tag_t           [LoadPorts-1:0] tag_tag_o,
    input  lookup_result_t [LoadPorts-1:0] tag_result_i,
    output logic           [LoadPorts-1:0] tag_read_set_o,
    output thread_t        [LoadPorts-1:0] tag_thread_o,
    output logic           [LoadPorts-1:0] tag_touch_o,

    input  ctrl_req_t     [CtrlAgents-1:0] ctrl_req_i,
    output logic          [CtrlAgents-1:0] ctrl_gnt_o,
    input  state_update_t                  ctrl_update_i,
    input  logic                           ctrl_lookup_i,
    input  set_t                           ctrl_set_i,
    input  tag_t                           ctrl_tag_i,
    input  line_access_t  [CtrlAgents-1:0] agent_access_i,

    output logic        [Macros-1:0]                 macro_req_o,
    output logic        [Macros-1:0]                 macro_write_o,
    output macro_row_t  [Macros-1:0]                 macro_row_o,
    output logic        [Macros-1:0][ChunkWidth-1:0] macro_wdata_o,
    output chunk_meta_t [Macros-1:0]                 macro_wmeta_o,
    input  logic        [Macros-1:0][ChunkWidth-1:0] macro_rdata_i,
    input  chunk_meta_t [Macros-1:0]                 macro_rmeta_i,

    output paddr_t   [ LoadPorts-1:0]                forward_addr_o,
    input  forward_t [NumThreads-1:0][LoadPorts-1:0] forward_i,

    output miss_req_t [LoadPorts-1:0] miss_req_o,
    input  logic      [LoadPorts-1:0] miss_ack_i,

    input  logic      [LoadPorts-1:0] fill_rsp_valid_i,
    input  load_rsp_t [LoadPorts-1:0] fill_rsp_i,
    input  logic      [LoadPorts-1:0] fill_rsp_tx_i,
    output logic      [LoadPorts-1:0] fill_rsp_ready_o,

    input tx_state_t [NumThreads-1:0] tx_state_i,
    input logic      [NumThreads-1:0] tx_abort_i,
    input logic      [NumThreads-1:0] committing_i,
    input age_t      [NumThreads-1:0] tx_age_i,
    input logic                       thread0_older_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the conflict policy is read here
    input mode_cfg_t                  mode_i,
    // verilator lint_on UNUSEDSIGNAL

    output abort_req_t [NumThreads-1:0] abort_o,
    output logic       [NumThreads-1:0] tx_loads_busy_o,

    input  reserve_t [ReserveSources-1:0][NumThreads-1:0] reserve_i,
    output reserve_t [     LoadPorts-1:0][NumThreads-1:0] reserve_o,

    output refuse_query_t [LoadPorts-1:0] refuse_query_o,
    input  logic          [LoadPorts-1:0] refuse_allowed_i,
    output logic          [LoadPorts-1:0] refuse_take_o,
    output logic          [LoadPorts-1:0] refuse_tx_o,
    output refuse_query_t [LoadPorts-1:0] refuse_release_o,

    output ecc_report_t [LoadPorts-1:0] ecc_report_o
);

  logic [LoadPorts-1:0] load_accept;
  logic [LoadPorts-1:0] load_hold;
  logic [LoadPorts-1:0] load_held;
  paddr_t [LoadPorts-1:0] load_addr;
  logic [LoadPorts-1:0] load_read;
  macro_mask_t [LoadPorts-1:0] load_select;
  macro_row_t [LoadPorts-1:0] load_row;
  abort_req_t [LoadPorts-1:0][NumThreads-1:0] port_abort;
  logic [LoadPorts-1:0][NumThreads-1:0] port_busy;
  forward_t [LoadPorts-1:0][NumThreads-1:0] port_forward;
  load_win_t [LoadPorts-1:0][NumThreads-1:0] port_win;
  load_done_t [LoadPorts-1:0] port_done;

  logic older_wins;

  assign older_wins  = mode_i.policy == PolicyOlderWins;
  assign load_accept = load_req_valid_i & load_req_ready_o;
  assign load_held   = load_hold | load_block_i;

  always_comb begin
    for (int port = 0; port < LoadPorts; port++) begin
      load_addr[port] = load_req_i[port].addr;
      for (int thread = 0; thread < NumThreads; thread++) begin
        port_forward[port][thread] = forward_i[thread][port];
      end
    end
  end

  // control port and data macros
  ewh_macro_sched #(
      .Cfg(Cfg),
      .ctrl_req_t(ctrl_req_t),
      .line_access_t(line_access_t)
  ) u_macro_sched (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .load_valid_i(load_req_valid_i),
      .load_addr_i(load_addr),
      .load_hold_i(load_held),
      .load_ready_o(load_req_ready_o),
      .ctrl_req_i(ctrl_req_i),
      .ctrl_gnt_o(ctrl_gnt_o),
      .load_read_i(load_read),
      .load_select_i(load_select),
      .load_row_i(load_row),
      .agent_access_i(agent_access_i),
      .macro_req_o(macro_req_o),
      .macro_write_o(macro_write_o),
      .macro_row_o(macro_row_o),
      .macro_wdata_o(macro_wdata_o),
      .macro_wmeta_o(macro_wmeta_o)
  );

  // control-port line in its decision stage, from the agents' registered addresses
  logic ctrl_line_valid_q;
  set_t ctrl_set_q;
  line_addr_t ctrl_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_line_valid_q <= 1'b0;
    end else begin
      ctrl_line_valid_q <= ctrl_lookup_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ctrl_set_q <= ctrl_set_i;
  end

  assign ctrl_line = {ctrl_tag_i, ctrl_set_q};

  // load pipes
  for (genvar port = 0; port < LoadPorts; port++) begin : g_port
    ewh_load_pipe #(
        .Cfg(Cfg),
        .load_req_t(load_req_t),
        .load_rsp_t(load_rsp_t),
        .miss_req_t(miss_req_t)
    ) u_load_pipe (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .accept_i(load_accept[port]),
        .req_i(load_req_i[port]),
        .core_id_i(core_id_i),
        .time_i(time_i),
        .tx_state_i(tx_state_i),
        .tx_abort_i(tx_abort_i),
        .committing_i(committing_i),
        .tx_age_i(tx_age_i),
        .older_wins_i(older_wins),
        .thread0_older_i(thread0_older_i),
        .tag_lookup_o(tag_lookup_o[port]),
        .tag_set_o(tag_set_o[port]),
        .tag_tag_o(tag_tag_o[port]),
        .tag_result_i(tag_result_i[port]),
        .tag_read_set_o(tag_read_set_o[port]),
        .tag_thread_o(tag_thread_o[port]),
        .tag_touch_o(tag_touch_o[port]),
        .ctrl_update_i(ctrl_update_i),
        .ctrl_line_valid_i(ctrl_line_valid_q),
        .ctrl_line_i(ctrl_line),
        .reserve_i(reserve_i),
        .win_o(port_win[port]),
        .peer_win_i(port_win[LoadPorts-1-port]),
        .done_o(port_done[port]),
        .peer_done_i(port_done[LoadPorts-1-port]),
        .forward_addr_o(forward_addr_o[port]),
        .forward_i(port_forward[port]),
        .macro_read_o(load_read[port]),
        .macro_select_o(load_select[port]),
        .macro_row_o(load_row[port]),
        .macro_rdata_i(macro_rdata_i),
        .macro_rmeta_i(macro_rmeta_i),
        .miss_req_o(miss_req_o[port]),
        .miss_ack_i(miss_ack_i[port]),
        .fill_rsp_valid_i(fill_rsp_valid_i[port]),
        .fill_rsp_i(fill_rsp_i[port]),
        .fill_rsp_tx_i(fill_rsp_tx_i[port]),
        .fill_rsp_ready_o(fill_rsp_ready_o[port]),
        .hold_o(load_hold[port]),
        .abort_o(port_abort[port]),
        .tx_busy_o(port_busy[port]),
        .refuse_query_o(refuse_query_o[port]),
        .refuse_allowed_i(refuse_allowed_i[port]),
        .refuse_take_o(refuse_take_o[port]),
        .refuse_tx_o(refuse_tx_o[port]),
        .refuse_release_o(refuse_release_o[port]),
        .rsp_valid_o(load_rsp_valid_o[port]),
        .rsp_o(load_rsp_o[port]),
        .ecc_report_o(ecc_report_o[port])
    );
  end

  // lines kept by winning loads, seen by the drain and by both ports
  always_comb begin
    for (int port = 0; port < LoadPorts; port++) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        reserve_o[port][thread].valid = port_win[port][thread].valid;
        reserve_o[port][thread].line  = port_win[port][thread].line;
      end
    end
  end

  // abort requests of both ports, the error cause first, then the lower cause code
  function automatic logic ranks_ahead(abort_cause_e first, abort_cause_e second);
    if (first == CauseError) return 1'b1;
    return second != CauseError && first <= second;
  endfunction

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      abort_o[thread] = port_abort[1][thread];
      if (port_abort[0][thread].valid && (!port_abort[1][thread].valid || ranks_ahead(
              port_abort[0][thread].cause, port_abort[1][thread].cause
          ))) begin
        abort_o[thread] = port_abort[0][thread];
      end
      tx_loads_busy_o[thread] = 1'b0;
      for (int port = 0; port < LoadPorts; port++) begin
        tx_loads_busy_o[thread] = tx_loads_busy_o[thread] | port_busy[port][thread];
      end
    end
  end

`ifndef SYNTHESIS
  logic [LoadPorts-1:0][2:0] misaligned;

  always_comb begin
    for (int port = 0; port < LoadPorts; port++) begin
      misaligned[port] = load_req_i[port].addr[2:0] & ~(3'b111 << load_req_i[port].size);
    end
  end

  for (genvar port = 0; port < LoadPorts; port++) begin : g_port_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_accept[port] |-> misaligned[port] == '0);
    // from the second reset cycle, because a reset that is low from time zero
    // reaches these flops only at the first clock edge in simulation
    assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !load_req_ready_o[port]);
  end
`endif

endmodule

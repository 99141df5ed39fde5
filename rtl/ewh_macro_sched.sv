module ewh_macro_sched
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type ctrl_req_t = ewh_pkg::ctrl_req_t,
    parameter type line_access_t = ewh_pkg::line_access_t,
    localparam int unsigned LoadPorts = 2,
    localparam int unsigned WaitWidth = $clog2(Cfg.ReserveWait + 1)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the asynchronous reset on the clock
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic   [LoadPorts-1:0] load_valid_i,
    input  paddr_t [LoadPorts-1:0] load_addr_i,
    input  logic   [LoadPorts-1:0] load_hold_i,
    output logic   [LoadPorts-1:0] load_ready_o,

    input ctrl_req_t [CtrlAgents-1:0] ctrl_req_i,
    output logic [CtrlAgents-1:0] ctrl_gnt_o,

    input logic        [LoadPorts-1:0] load_read_i,
    input macro_mask_t [LoadPorts-1:0] load_select_i,
    input macro_row_t  [LoadPorts-1:0] load_row_i,

    input line_access_t [CtrlAgents-1:0] agent_access_i,

    output logic [Macros-1:0] macro_req_o,
    output logic [Macros-1:0] macro_write_o,
    output macro_row_t [Macros-1:0] macro_row_o,
    output logic [Macros-1:0][ChunkWidth-1:0] macro_wdata_o,
    output chunk_meta_t [Macros-1:0] macro_wmeta_o
);

  typedef logic [$clog2(Macros)-1:0] macro_index_t;

  // the data scrub goes first, then the other agents by index
  function automatic int unsigned agent_at(int unsigned rank);
    return rank == 0 ? CtrlAgents - 1 : rank - 1;
  endfunction

  logic running_q;
  logic precedence_q;
  macro_mask_t claimed_q;
  macro_mask_t claimed_d;
  logic [CtrlAgents-1:0][WaitWidth-1:0] wait_q;
  logic [CtrlAgents-1:0][WaitWidth-1:0] wait_d;

  macro_index_t [LoadPorts-1:0] load_macro;
  macro_mask_t [LoadPorts-1:0] load_want;
  logic [LoadPorts-1:0] load_free;
  logic [LoadPorts-1:0] load_accept;
  logic same_chunk;
  logic clash;
  macro_mask_t load_claim;

  logic [CtrlAgents-1:0] fits;
  logic [CtrlAgents-1:0] requesting;
  logic reserve_valid;
  logic [CtrlAgents-1:0] reserve_agent;
  logic [CtrlAgents-1:0] reserve_agent_q;
  logic [CtrlAgents-1:0] reserve_agent_d;
  macro_mask_t reserved_q;
  macro_mask_t reserved_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      precedence_q <= 1'b0;
      claimed_q <= '0;
      wait_q <= '0;
      reserve_agent_q <= '0;
      reserved_q <= '0;
    end else begin
      running_q <= 1'b1;
      precedence_q <= !precedence_q;
      claimed_q <= claimed_d;
      wait_q <= wait_d;
      reserve_agent_q <= reserve_agent_d;
      reserved_q <= reserved_d;
    end
  end

  // The reservation is registered with the macros the agent asked for in the cycle before, so
  // that load ready never waits for an agent's request. An agent whose macros change in that
  // cycle may miss its grant once and reserves the new ones for the next cycle.
  always_comb begin
    reserve_agent_d = '0;
    reserved_d = '0;
    for (int unsigned rank = 0; rank < CtrlAgents; rank++) begin
      if (wait_d[agent_at(rank)] >= WaitWidth'(Cfg.ReserveWait) && reserve_agent_d == '0) begin
        reserve_agent_d[agent_at(rank)] = 1'b1;
        reserved_d = ctrl_req_i[agent_at(rank)].macros_first;
      end
    end
  end

  // the reserving agent still asks
  always_comb begin
    for (int agent = 0; agent < CtrlAgents; agent++) begin
      requesting[agent] = ctrl_req_i[agent].valid;
    end
  end

  assign reserve_agent = reserve_agent_q & requesting;

  if (int'(AgentScrub) != CtrlAgents - 1) begin : g_order_check
    $error("the data scrub is the last agent index and the first in the grant order");
  end
  assign reserve_valid = reserve_agent != '0;

  // load acceptance
  always_comb begin
    for (int port = 0; port < LoadPorts; port++) begin
      load_macro[port] = macro_of(load_addr_i[port]);
      load_want[port] = macro_mask_t'(1) << load_macro[port];
      load_free[port] = running_q && !load_hold_i[port]
          && !(|(load_want[port] & (reserved_q | claimed_q)));
    end
  end

  assign same_chunk = load_addr_i[0][PaddrWidth-1:4] == load_addr_i[1][PaddrWidth-1:4];
  assign clash = (load_macro[0] == load_macro[1]) && !same_chunk;

  // the port without precedence yields a shared macro to the other port
  assign load_ready_o[0] = load_free[0]
      && !(precedence_q && clash && load_valid_i[1] && load_free[1]);
  assign load_ready_o[1] = load_free[1]
      && !(!precedence_q && clash && load_valid_i[0] && load_free[0]);

  assign load_accept = load_valid_i & load_ready_o;

  always_comb begin
    load_claim = '0;
    for (int port = 0; port < LoadPorts; port++) begin
      if (load_accept[port]) load_claim = load_claim | load_want[port];
    end
  end

  // control-port grant, one agent a cycle
  always_comb begin
    ctrl_gnt_o = '0;
    claimed_d  = '0;
    for (int agent = 0; agent < CtrlAgents; agent++) begin
      fits[agent] = running_q && ctrl_req_i[agent].valid
          && !(|(ctrl_req_i[agent].macros_first & (claimed_q | load_claim)));
    end

    // a reserving agent blocks the others until it is served
    if (reserve_valid) begin
      ctrl_gnt_o = reserve_agent & fits;
    end else begin
      for (int unsigned rank = 0; rank < CtrlAgents; rank++) begin
        if (fits[agent_at(rank)] && ctrl_gnt_o == '0) ctrl_gnt_o[agent_at(rank)] = 1'b1;
      end
    end

    for (int agent = 0; agent < CtrlAgents; agent++) begin
      if (ctrl_gnt_o[agent]) claimed_d = ctrl_req_i[agent].macros_second;
    end
  end

  always_comb begin
    for (int agent = 0; agent < CtrlAgents; agent++) begin
      if (!ctrl_req_i[agent].valid || ctrl_gnt_o[agent]) begin
        wait_d[agent] = '0;
      end else if (wait_q[agent] >= WaitWidth'(Cfg.ReserveWait)) begin
        wait_d[agent] = wait_q[agent];
      end else begin
        wait_d[agent] = wait_q[agent] + WaitWidth'(1);
      end
    end
  end

  // macro mux
  always_comb begin
    for (int macro = 0; macro < Macros; macro++) begin
      macro_req_o[macro]   = 1'b0;
      macro_write_o[macro] = 1'b0;
      macro_row_o[macro]   = '0;
      macro_wdata_o[macro] = '0;
      macro_wmeta_o[macro] = '0;

      for (int agent = 0; agent < CtrlAgents; agent++) begin
        if (agent_access_i[agent].valid
            && agent_access_i[agent].set_low == macro[1:0]
            && agent_access_i[agent].banks[macro[3:2]]) begin
          macro_req_o[macro]   = 1'b1;
          macro_write_o[macro] = macro_write_o[macro] | agent_access_i[agent].write;
          macro_row_o[macro]   = macro_row_o[macro] | agent_access_i[agent].row;
          macro_wdata_o[macro] = macro_wdata_o[macro] | agent_access_i[agent].data[macro[3:2]];
          macro_wmeta_o[macro] = macro_wmeta_o[macro] | agent_access_i[agent].meta[macro[3:2]];
        end
      end

      // two loads on one macro read the same chunk of the same line, so their rows are equal
      for (int port = 0; port < LoadPorts; port++) begin
        if (load_read_i[port] && load_select_i[port][macro]) begin
          macro_req_o[macro] = 1'b1;
          macro_row_o[macro] = macro_row_o[macro] | load_row_i[port];
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [Macros-1:0][CtrlAgents:0] macro_users;
  macro_mask_t [CtrlAgents-1:0] agent_macros;
  macro_mask_t [CtrlAgents-1:0][1:0] granted_first_q;
  macro_mask_t [CtrlAgents-1:0][2:0] granted_second_q;
  logic [CtrlAgents-1:0] tag_port;

  macro_mask_t reserved_macros;

  always_comb begin
    reserved_macros = '0;
    for (int agent = 0; agent < CtrlAgents; agent++) begin
      if (reserve_agent[agent]) reserved_macros = ctrl_req_i[agent].macros_first;
    end
  end

  always_comb begin
    for (int macro = 0; macro < Macros; macro++) begin
      for (int agent = 0; agent < CtrlAgents; agent++) begin
        macro_users[macro][agent] = agent_access_i[agent].valid
            && agent_access_i[agent].set_low == macro[1:0]
            && agent_access_i[agent].banks[macro[3:2]];
        agent_macros[agent][macro] = macro_users[macro][agent];
      end
      macro_users[macro][CtrlAgents] = 1'b0;
      for (int port = 0; port < LoadPorts; port++) begin
        macro_users[macro][CtrlAgents] |= load_read_i[port] && load_select_i[port][macro];
      end
    end
    for (int agent = 0; agent < CtrlAgents; agent++) begin
      tag_port[agent] = ctrl_req_i[agent].tag_port;
    end
  end

  // granted macros by age of the grant, to check the agents' accesses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_first_q  <= '0;
      granted_second_q <= '0;
    end else begin
      for (int agent = 0; agent < CtrlAgents; agent++) begin
        granted_first_q[agent][0]  <= ctrl_gnt_o[agent] ? ctrl_req_i[agent].macros_first : '0;
        granted_first_q[agent][1]  <= granted_first_q[agent][0];
        granted_second_q[agent][0] <= ctrl_gnt_o[agent] ? ctrl_req_i[agent].macros_second : '0;
        granted_second_q[agent][1] <= granted_second_q[agent][0];
        granted_second_q[agent][2] <= granted_second_q[agent][1];
      end
    end
  end

  for (genvar macro = 0; macro < Macros; macro++) begin : g_macro_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(macro_users[macro]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_read_i[0] && load_select_i[0][macro] && load_read_i[1] && load_select_i[1][macro]
        |-> load_row_i[0] == load_row_i[1]);
  end

  for (genvar agent = 0; agent < CtrlAgents; agent++) begin : g_agent_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctrl_gnt_o[agent] |-> ctrl_req_i[agent].valid);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (agent_macros[agent] & ~(granted_first_q[agent][1] | granted_second_q[agent][2])) == '0);
  end

  for (genvar port = 0; port < LoadPorts; port++) begin : g_port_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_accept[port] |-> !(|(load_want[port] & (reserved_q | claimed_q))));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ctrl_gnt_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ctrl_gnt_o & tag_port));
  assert property (@(posedge clk_i) disable iff (!rst_ni) &load_accept |-> !clash);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reserve_valid && !(|(reserved_macros & ~reserved_q)) && !(|(reserved_macros & claimed_q))
      |-> (ctrl_gnt_o & reserve_agent) != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(reserve_agent_q));
  // from the second reset cycle, because a reset that is low from time zero
  // reaches these flops only at the first clock edge in simulation
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> load_ready_o == '0);
`endif

endmodule

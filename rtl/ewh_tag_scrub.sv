module ewh_tag_scrub
  import ewh_pkg::*;
#(
    localparam int unsigned LoadPorts = 2,
    localparam int unsigned Ports = LoadPorts + 1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // verilator lint_off UNUSEDSIGNAL
    // a tag scrub names its way by set and way
    input  scrub_op_t op_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic      take_o,
    output logic      done_o,
    output logic      busy_o,
    output scrub_op_t lost_o,

    output ctrl_req_t     ctrl_req_o,
    input  logic          ctrl_gnt_i,
    output logic          ctrl_lookup_o,
    output set_t          ctrl_set_o,
    output logic          ctrl_quiet_o,
    output state_update_t ctrl_update_o,

    output logic [LoadPorts-1:0] load_block_o,
    output logic [LoadPorts-1:0] steal_o,
    output set_t                 steal_set_o,
    output way_t                 way_o,
    input  tag_t [    Ports-1:0] tag_i,
    input  logic [    Ports-1:0] lost_i,
    input  logic [    Ports-1:0] present_i,

    // verilator lint_off UNUSEDSIGNAL
    // only the set, way and tag write of an install are compared
    input state_update_t install_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned CtrlCopy = LoadPorts;

  typedef logic [$clog2(LoadPorts)-1:0] port_t;

  typedef enum logic [2:0] {
    StepPass,
    StepWrite,
    StepBlock,
    StepSteal,
    StepCheck
  } step_e;

  typedef struct packed {
    logic       valid;
    logic       cancel;
    set_t       set;
    way_t       way;
    logic       line_known;
    line_addr_t line;
    tag_t       tag;
  } op_t;

  typedef struct packed {
    logic valid;
    logic write;
  } pass_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic installs(state_update_t install, set_t set, way_t way);
    return install.valid && install.tag_write && install.set == set && install.way == way;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  op_t op_q;
  op_t op_d;
  step_e step_q;
  step_e step_d;
  port_t port_q;
  port_t port_d;
  pass_t c1_q;
  pass_t c2_q;
  pass_t c1_d;
  logic done_q;
  logic done_d;
  scrub_op_t lost_d;
  scrub_op_t lost_q;

  // the stolen copy
  tag_t [LoadPorts-1:0] load_tag;
  logic [LoadPorts-1:0] load_lost;
  logic [LoadPorts-1:0] load_present;

  assign load_tag = tag_i[LoadPorts-1:0];
  assign load_lost = lost_i[LoadPorts-1:0];
  assign load_present = present_i[LoadPorts-1:0];

  // read pass from idle, write pass once a good codeword is held
  logic request;

  assign request = op_q.valid ? (step_q == StepWrite) : op_i.valid;

  always_comb begin
    ctrl_req_o = '0;
    ctrl_req_o.valid = request;
    ctrl_req_o.tag_port = 1'b1;
  end

  assign take_o = ctrl_gnt_i && !op_q.valid;

  // C1 lookups on the control copy and the stolen load-port lookups, which report nothing
  assign ctrl_lookup_o = c1_q.valid;
  assign ctrl_set_o = c1_q.valid ? op_q.set : '0;
  assign ctrl_quiet_o = c1_q.valid;
  assign steal_set_o = op_q.set;
  assign way_o = op_q.way;

  always_comb begin
    load_block_o = '0;
    steal_o = '0;
    if (op_q.valid && step_q == StepBlock) begin
      load_block_o[port_q] = 1'b1;
    end
    if (op_q.valid && step_q == StepSteal) begin
      steal_o[port_q] = 1'b1;
    end
  end

  // C2 of each pass and of a stolen lookup
  always_comb begin
    op_d = op_q;
    step_d = step_q;
    port_d = port_q;
    c1_d = '0;
    done_d = 1'b0;
    lost_d = '0;
    ctrl_update_o = '0;

    if (!op_q.valid) begin
      if (take_o) begin
        op_d = '0;
        op_d.valid = 1'b1;
        op_d.set = op_i.set;
        op_d.way = op_i.way;
        op_d.line_known = op_i.line_known;
        op_d.line = op_i.line;
        step_d = StepPass;
        port_d = '0;
        c1_d.valid = 1'b1;
      end
    end else begin
      case (step_q)
        StepWrite: begin
          if (ctrl_gnt_i) begin
            step_d = StepPass;
            c1_d.valid = 1'b1;
            c1_d.write = 1'b1;
          end
        end

        StepBlock: step_d = StepSteal;

        StepSteal: step_d = StepCheck;

        StepCheck: begin
          if (op_q.cancel || !load_present[port_q]) begin
            done_d = 1'b1;
          end else if (!load_lost[port_q]) begin
            op_d.tag = load_tag[port_q];
            step_d   = StepWrite;
          end else if (port_q != port_t'(LoadPorts - 1)) begin
            port_d = port_q + port_t'(1);
            step_d = StepBlock;
          end else begin
            // all three copies lost the way's tag
            done_d = 1'b1;
            lost_d.valid = 1'b1;
            lost_d.kind = ScrubTag;
            lost_d.set = op_q.set;
            lost_d.way = op_q.way;
            lost_d.line_known = op_q.line_known;
            lost_d.line = op_q.line;
          end
        end

        default: begin
          if (c2_q.valid && !c2_q.write) begin
            if (op_q.cancel || !present_i[CtrlCopy]) begin
              done_d = 1'b1;
            end else if (!lost_i[CtrlCopy]) begin
              op_d.tag = tag_i[CtrlCopy];
              step_d   = StepWrite;
            end else begin
              step_d = StepBlock;
            end
          end
          if (c2_q.valid && c2_q.write) begin
            done_d = 1'b1;
            if (!op_q.cancel && present_i[CtrlCopy]) begin
              ctrl_update_o.valid = 1'b1;
              ctrl_update_o.set = op_q.set;
              ctrl_update_o.way = op_q.way;
              ctrl_update_o.tag_write = 1'b1;
              ctrl_update_o.tag = op_q.tag;
            end
          end
        end
      endcase

      // an install of the way after the read would be overwritten by the old tag
      if (installs(install_i, op_q.set, op_q.way)) begin
        op_d.cancel = 1'b1;
      end
      if (done_d) begin
        op_d = '0;
      end
    end

    if (take_o && installs(install_i, op_i.set, op_i.way)) begin
      op_d.cancel = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q   <= '0;
      step_q <= StepPass;
      port_q <= '0;
      c1_q   <= '0;
      c2_q   <= '0;
      done_q <= 1'b0;
      lost_q <= '0;
    end else begin
      op_q   <= op_d;
      step_q <= step_d;
      port_q <= port_d;
      c1_q   <= c1_d;
      c2_q   <= c1_q;
      done_q <= done_d;
      lost_q <= lost_d;
    end
  end

  // the queue frees the entry a cycle after the write
  assign done_o = done_q;
  assign busy_o = op_q.valid;
  assign lost_o = lost_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_gnt_i |-> ctrl_req_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) c1_q.valid |-> op_q.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) c2_q.valid |-> op_q.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({c1_q.valid, c2_q.valid}));

  // a stolen lookup follows one cycle of low ready on its port
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(load_block_o | steal_o));
  for (genvar port = 0; port < LoadPorts; port++) begin : g_steal_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) steal_o[port] |-> $past(
        load_block_o[port]
    ));
  end

  // the tag is written only in the write pass, with no state change
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctrl_update_o.valid |-> c2_q.valid && c2_q.write && !ctrl_update_o.state_write &&
                                           ctrl_update_o.read_set == '0 &&
                                           ctrl_update_o.write_set == '0 &&
                                           ctrl_update_o.read_clear == '0 &&
                                           ctrl_update_o.write_clear == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lost_d.valid && ctrl_update_o.valid));

  // outputs merged by OR at the top are zero while not valid
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctrl_update_o.valid || ctrl_update_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_lookup_o || ctrl_set_o == '0);
`endif

endmodule

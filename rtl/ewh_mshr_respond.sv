module ewh_mshr_respond
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type load_rsp_t = ewh_pkg::load_rsp_t,
    localparam int unsigned LoadPorts = 2,
    localparam int unsigned NumThreads = Threads,
    localparam int unsigned Entries = Cfg.MshrEntries,
    localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned Targets = Cfg.MshrTargets,
    localparam int unsigned Slots = Cfg.FillBuffers
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Slots-1:0]                   slot_request_i,
    input logic [Slots-1:0][  EntryWidth-1:0] slot_entry_i,
    input logic [Slots-1:0][   LineWidth-1:0] slot_data_i,
    input logic [Slots-1:0][WordsPerLine-1:0] slot_poison_i,

    input logic         [Entries-1:0]                               entry_tx_i,
    input logic         [Entries-1:0]                               entry_current_i,
    input epoch_t       [Entries-1:0]                               entry_epoch_i,
    input line_addr_t   [Entries-1:0]                               entry_line_i,
    input logic         [Entries-1:0][Targets-1:0]                  target_valid_i,
    input thread_t      [Entries-1:0][Targets-1:0]                  target_thread_i,
    input load_id_t     [Entries-1:0][Targets-1:0]                  target_id_i,
    input logic         [Entries-1:0][Targets-1:0][OffsetWidth-1:0] target_offset_i,
    input access_size_e [Entries-1:0][Targets-1:0]                  target_size_i,

    output logic [EntryWidth-1:0] clear_entry_o,
    output logic [   Targets-1:0] clear_targets_o,

    // verilator lint_off UNUSEDSIGNAL
    // only the epoch decides whether a held response is still wanted
    input tx_state_t [NumThreads-1:0] tx_state_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic       [ LoadPorts-1:0] fill_rsp_valid_o,
    output load_rsp_t  [ LoadPorts-1:0] fill_rsp_o,
    output logic       [ LoadPorts-1:0] fill_rsp_tx_o,
    input  logic       [ LoadPorts-1:0] fill_rsp_ready_i,
    output logic       [NumThreads-1:0] tx_pending_o,
    output abort_req_t [NumThreads-1:0] abort_o
);

  localparam int unsigned TargetWidth = (Targets > 1) ? $clog2(Targets) : 1;
  localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1;

  typedef logic [Targets-1:0] target_mask_t;

  // load data from a line, zero above the loaded bytes
  function automatic logic [LoadDataWidth-1:0] extract(
      logic [LineWidth-1:0] line, logic [OffsetWidth-1:0] offset, access_size_e size);
    logic [LoadDataWidth-1:0] word;
    logic [LoadDataWidth-1:0] shifted;
    word = line[offset[OffsetWidth-1:3]*LoadDataWidth+:LoadDataWidth];
    shifted = word >> {offset[2:0], 3'b000};
    case (size)
      SizeByte: return {56'b0, shifted[7:0]};
      SizeHalf: return {48'b0, shifted[15:0]};
      SizeWord: return {32'b0, shifted[31:0]};
      default:  return shifted;
    endcase
  endfunction

  // one fill buffer answers at a time, up to one target a port and cycle
  logic [Slots-1:0] slot_dead;
  logic [Slots-1:0] slot_ready;
  logic [Slots-1:0] slot_pick;
  logic [SlotWidth-1:0] slot;
  logic [EntryWidth-1:0] entry;
  logic dead;
  logic take;
  target_mask_t pending;
  target_mask_t first;
  target_mask_t second;
  logic [TargetWidth-1:0] first_index;
  logic [TargetWidth-1:0] second_index;
  target_mask_t clear;
  logic [LineWidth-1:0] line_data;
  logic [WordsPerLine-1:0] line_poison;
  logic [LoadPorts-1:0] rsp_poisoned;
  thread_t [Targets-1:0] list_thread;
  load_id_t [Targets-1:0] list_id;
  logic [Targets-1:0][OffsetWidth-1:0] list_offset;
  access_size_e [Targets-1:0] list_size;
  logic [LoadPorts-1:0] rsp_valid_q;
  load_rsp_t [LoadPorts-1:0] rsp_q;
  logic [LoadPorts-1:0] rsp_tx_q;
  epoch_t [LoadPorts-1:0] rsp_epoch_q;
  line_addr_t [LoadPorts-1:0] rsp_line_q;
  logic [LoadPorts-1:0] rsp_live;
  logic [LoadPorts-1:0] rsp_free;
  logic [LoadPorts-1:0] rsp_load;
  load_rsp_t [LoadPorts-1:0] rsp_next;
  logic [LoadPorts-1:0][TargetWidth-1:0] rsp_target;

  // Dead targets need no port, so their buffers are not held behind busy ports. Targets
  // of an abort in this cycle are still answered into the port registers, which drop
  // them in the next cycle by their epoch.
  always_comb begin
    for (int index = 0; index < Slots; index++) begin
      slot_dead[index] = entry_tx_i[slot_entry_i[index]] && !entry_current_i[slot_entry_i[index]];
    end
    slot_ready = slot_request_i & (slot_dead | {Slots{rsp_free != '0}});
  end

  ewh_rr_arb #(
      .Cfg(Cfg),
      .N  (Slots)
  ) u_slot_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(slot_ready),
      .accept_i(take),
      .gnt_o(slot_pick),
      .gnt_index_o(slot)
  );

  assign entry = slot_entry_i[slot];
  assign dead = entry_tx_i[entry] && !entry_current_i[entry];
  assign pending = target_valid_i[entry];

  ewh_find_first #(
      .Cfg  (Cfg),
      .Width(Targets)
  ) u_first (
      .bits_i (pending),
      .first_o(first),
      .index_o(first_index)
  );

  ewh_find_first #(
      .Cfg  (Cfg),
      .Width(Targets)
  ) u_second (
      .bits_i (pending & ~first),
      .first_o(second),
      .index_o(second_index)
  );

  // one read of the chosen entry's targets and line, shared by both ports
  assign line_data = slot_data_i[slot];
  assign line_poison = slot_poison_i[slot];
  assign list_thread = target_thread_i[entry];
  assign list_id = target_id_i[entry];
  assign list_offset = target_offset_i[entry];
  assign list_size = target_size_i[entry];

  // A held response is dropped from the cycle after its transaction aborts. The abort pulse
  // stays out of the port choice, so no target flop depends on it, and a load port drops a
  // transactional response that it takes in the abort cycle (fill_rsp_tx_o).
  always_comb begin
    for (int port = 0; port < LoadPorts; port++) begin
      rsp_live[port] = !rsp_tx_q[port] ||
          (rsp_epoch_q[port] == tx_state_i[rsp_q[port].thread].epoch);
      rsp_free[port] = !rsp_valid_q[port] || !rsp_live[port] || fill_rsp_ready_i[port];
    end
  end

  // targets of an aborted transaction leave without a response
  always_comb begin
    rsp_load = '0;
    rsp_target = '0;
    clear = '0;
    if (slot_pick != '0) begin
      if (dead) begin
        clear = pending;
      end else if (rsp_free[0]) begin
        rsp_load[0] = 1'b1;
        rsp_target[0] = first_index;
        clear = first;
        if (rsp_free[1] && (second != '0)) begin
          rsp_load[1] = 1'b1;
          rsp_target[1] = second_index;
          clear = first | second;
        end
      end else if (rsp_free[1]) begin
        rsp_load[1] = 1'b1;
        rsp_target[1] = first_index;
        clear = first;
      end
    end
    take = clear != '0;

    // a load of a poisoned word gets no data
    for (int port = 0; port < LoadPorts; port++) begin
      rsp_poisoned[port] = line_poison[list_offset[rsp_target[port]][OffsetWidth-1:3]];
      rsp_next[port] = '0;
      rsp_next[port].thread = list_thread[rsp_target[port]];
      rsp_next[port].id = list_id[rsp_target[port]];
      rsp_next[port].data =
          extract(line_data, list_offset[rsp_target[port]], list_size[rsp_target[port]]);
      rsp_next[port].status = LoadOk;
      if (rsp_poisoned[port]) begin
        rsp_next[port].data   = '0;
        rsp_next[port].status = entry_tx_i[entry] ? LoadReplay : LoadError;
      end
    end
  end

  assign clear_entry_o   = entry;
  assign clear_targets_o = clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_q <= '0;
      rsp_tx_q <= '0;
      rsp_epoch_q <= '0;
      rsp_line_q <= '0;
    end else begin
      // the payload loads whenever its port is free, so the pick enables only the valid flop
      for (int port = 0; port < LoadPorts; port++) begin
        if (rsp_free[port]) begin
          rsp_valid_q[port] <= rsp_load[port];
          rsp_q[port] <= rsp_next[port];
          rsp_tx_q[port] <= entry_tx_i[entry];
          rsp_epoch_q[port] <= entry_epoch_i[entry];
          rsp_line_q[port] <= entry_line_i[entry];
        end
      end
    end
  end

  always_comb begin
    tx_pending_o = '0;
    for (int port = 0; port < LoadPorts; port++) begin
      fill_rsp_valid_o[port] = rsp_valid_q[port] && rsp_live[port];
      if (rsp_valid_q[port] && rsp_tx_q[port] && rsp_live[port]) begin
        tx_pending_o[rsp_q[port].thread] = 1'b1;
      end
    end
  end

  assign fill_rsp_o = rsp_q;
  assign fill_rsp_tx_o = rsp_tx_q;

  // The replay of a transactional load of a poisoned word aborts its thread when a port takes
  // it, so the replay leaves in the abort cycle.
  abort_req_t [NumThreads-1:0] abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= '0;
      for (int port = 0; port < LoadPorts; port++) begin
        if (fill_rsp_valid_o[port] && fill_rsp_ready_i[port] && rsp_tx_q[port] &&
            (rsp_q[port].status == LoadReplay)) begin
          abort_q[rsp_q[port].thread].valid <= 1'b1;
          abort_q[rsp_q[port].thread].cause <= CauseError;
          abort_q[rsp_q[port].thread].line  <= rsp_line_q[port];
          abort_q[rsp_q[port].thread].epoch <= rsp_epoch_q[port];
        end
      end
    end
  end

  assign abort_o = abort_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) (clear & ~pending) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_pick != '0) |-> (pending != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_pick != '0) |-> take);
  for (genvar port = 0; port < LoadPorts; port++) begin : g_port_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fill_rsp_valid_o[port] && !fill_rsp_ready_i[port] |=>
        rsp_valid_q[port] && $stable(
        rsp_q[port]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fill_rsp_valid_o[port] && fill_rsp_ready_i[port] && fill_rsp_tx_o[port] &&
        (fill_rsp_o[port].status == LoadReplay) |=> abort_o[$past(
        fill_rsp_o[port].thread
    )].valid);
  end
`endif

endmodule

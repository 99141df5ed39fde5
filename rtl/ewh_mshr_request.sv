module ewh_mshr_request
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type fab_req_t = ewh_pkg::fab_req_t,
    localparam int unsigned Entries = Cfg.MshrEntries,
    localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned WbEntries = Cfg.WbEntries
) (
    input logic clk_i,
    input logic rst_ni,

    input core_id_t core_id_i,

    input logic         [Entries-1:0]                  entry_request_i,
    input logic         [Entries-1:0]                  entry_unique_i,
    input logic         [Entries-1:0]                  entry_device_i,
    input logic         [Entries-1:0]                  entry_tx_i,
    input line_addr_t   [Entries-1:0]                  entry_line_i,
    input thread_t      [Entries-1:0]                  entry_thread_i,
    input timestamp_t   [Entries-1:0]                  entry_timestamp_i,
    input logic         [Entries-1:0][OffsetWidth-1:0] device_offset_i,
    input access_size_e [Entries-1:0]                  device_size_i,

    input logic       [WbEntries-1:0] wb_busy_i,
    input line_addr_t [WbEntries-1:0] wb_line_i,
    input logic                       wb_push_valid_i,
    input line_addr_t                 wb_push_line_i,

    output logic     fab_req_valid_o,
    input  logic     fab_req_ready_i,
    output fab_req_t fab_req_o,

    output logic                  sent_o,
    output logic [EntryWidth-1:0] sent_entry_o
);

  typedef logic [Entries-1:0] entry_mask_t;

  fab_req_t out_q;
  logic out_valid_q;
  logic [EntryWidth-1:0] out_entry_q;
  entry_mask_t send_request;
  entry_mask_t send_pick;
  logic [EntryWidth-1:0] send_index;
  logic send_unique;
  logic send_device;
  line_addr_t send_line;
  thread_t send_thread;
  logic send_blocked;
  logic send_load;
  logic send_done;
  fab_req_t send_req;

  // entry pick
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      send_request[entry] = entry_request_i[entry] &&
          !(out_valid_q && (out_entry_q == EntryWidth'(entry)));
    end
  end

  ewh_rr_arb #(
      .Cfg(Cfg),
      .N  (Entries)
  ) u_send_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(send_request),
      .accept_i(send_load || send_blocked),
      .gnt_o(send_pick),
      .gnt_index_o(send_index)
  );

  // a coherent request waits for every write-back of its line, including one pushed now
  assign send_unique = entry_unique_i[send_index];
  assign send_device = entry_device_i[send_index];
  assign send_line   = entry_line_i[send_index];
  assign send_thread = entry_thread_i[send_index];

  always_comb begin
    send_blocked = 1'b0;
    if ((send_pick != '0) && !send_device) begin
      for (int index = 0; index < WbEntries; index++) begin
        if (wb_busy_i[index] && (wb_line_i[index] == send_line)) begin
          send_blocked = 1'b1;
        end
      end
      if (wb_push_valid_i && (wb_push_line_i == send_line)) begin
        send_blocked = 1'b1;
      end
    end
  end

  assign send_done = out_valid_q && fab_req_ready_i;
  assign send_load = (send_pick != '0) && !send_blocked && (!out_valid_q || fab_req_ready_i);

  // source, core and ID are added at the output
  always_comb begin
    send_req = '0;
    send_req.age.timestamp = entry_timestamp_i[send_index];
    send_req.age.thread = send_thread;
    send_req.size = SizeDouble;
    send_req.addr = {send_line, OffsetWidth'(0)};
    if (send_unique) begin
      send_req.op = ReqReadUnique;
    end else if (send_device) begin
      send_req.op   = ReqReadDevice;
      send_req.addr = {send_line, device_offset_i[send_index]};
      send_req.size = device_size_i[send_index];
    end else begin
      send_req.op = ReqReadShared;
    end
    // An entry left by an aborted transaction still carries its flag, so an older holder
    // refuses it and its home node cancels it instead of aborting the holder past the budget.
    send_req.tx = entry_tx_i[send_index];
  end

  // request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_entry_q <= '0;
      out_q <= '0;
    end else begin
      if (send_load) begin
        out_valid_q <= 1'b1;
      end else if (send_done) begin
        out_valid_q <= 1'b0;
      end

      // loaded whenever the register is free, so the late send decision enables no data flop
      if (!out_valid_q || fab_req_ready_i) begin
        out_entry_q <= send_index;
        out_q <= send_req;
      end
    end
  end

  assign fab_req_valid_o = out_valid_q;
  assign sent_o = send_done;
  assign sent_entry_o = out_entry_q;

  always_comb begin
    fab_req_o = out_q;
    fab_req_o.source = core_id_i;
    fab_req_o.txn = TxnIdWidth'(TxnMshrBase) + TxnIdWidth'(out_entry_q);
    fab_req_o.age.core = core_id_i;
  end

`ifndef SYNTHESIS
  logic out_wb_pending;

  always_comb begin
    out_wb_pending = 1'b0;
    for (int index = 0; index < WbEntries; index++) begin
      if (wb_busy_i[index] && (wb_line_i[index] == line_of(fab_req_o.addr))) begin
        out_wb_pending = 1'b1;
      end
    end
  end

  // no coherent request while a write-back of its line is pending
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && (fab_req_o.op != ReqReadDevice) |-> !out_wb_pending);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_req_valid_o && !fab_req_ready_i |=> fab_req_valid_o && $stable(
      fab_req_o
  ));
`endif

endmodule

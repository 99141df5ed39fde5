module ewh_fabric
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type fab_req_t = ewh_pkg::fab_req_t,
    parameter type fab_snp_t = ewh_pkg::fab_snp_t,
    parameter type fab_rsp_out_t = ewh_pkg::fab_rsp_out_t,
    parameter type fab_rsp_in_t = ewh_pkg::fab_rsp_in_t,
    parameter type fab_dat_out_t = ewh_pkg::fab_dat_out_t,
    parameter type fab_dat_in_t = ewh_pkg::fab_dat_in_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     mshr_req_valid_i,
    output logic     mshr_req_ready_o,
    input  fab_req_t mshr_req_i,
    input  logic     wb_req_valid_i,
    output logic     wb_req_ready_o,
    input  fab_req_t wb_req_i,
    input  logic     device_req_valid_i,
    output logic     device_req_ready_o,
    input  fab_req_t device_req_i,

    input  logic         snoop_rsp_valid_i,
    output logic         snoop_rsp_ready_o,
    input  fab_rsp_out_t snoop_rsp_i,
    input  logic         comp_ack_valid_i,
    output logic         comp_ack_ready_o,
    input  fab_rsp_out_t comp_ack_i,

    input  logic         wb_dat_valid_i,
    output logic         wb_dat_ready_o,
    input  fab_dat_out_t wb_dat_i,
    input  logic         snoop_dat_valid_i,
    output logic         snoop_dat_ready_o,
    input  fab_dat_out_t snoop_dat_i,
    input  logic         device_dat_valid_i,
    output logic         device_dat_ready_o,
    input  fab_dat_out_t device_dat_i,

    output logic                  wb_ack_valid_o,
    output logic [TxnIdWidth-1:0] wb_ack_txn_o,
    output logic                  device_ack_valid_o,
    output logic [TxnIdWidth-1:0] device_ack_txn_o,
    output logic                  cancel_valid_o,
    output logic [TxnIdWidth-1:0] cancel_txn_o,

    output logic        fill_dat_valid_o,
    input  logic        fill_dat_ready_i,
    output fab_dat_in_t fill_dat_o,

    output logic     snoop_valid_o,
    input  logic     snoop_ready_i,
    output fab_snp_t snoop_o,

    output logic     fab_req_valid_o,
    input  logic     fab_req_ready_i,
    output fab_req_t fab_req_o,

    input  logic     fab_snp_valid_i,
    output logic     fab_snp_ready_o,
    input  fab_snp_t fab_snp_i,

    output logic         fab_rsp_out_valid_o,
    input  logic         fab_rsp_out_ready_i,
    output fab_rsp_out_t fab_rsp_out_o,

    input  logic        fab_rsp_in_valid_i,
    output logic        fab_rsp_in_ready_o,
    input  fab_rsp_in_t fab_rsp_in_i,

    output logic         fab_dat_out_valid_o,
    input  logic         fab_dat_out_ready_i,
    output fab_dat_out_t fab_dat_out_o,

    input  logic        fab_dat_in_valid_i,
    output logic        fab_dat_in_ready_o,
    input  fab_dat_in_t fab_dat_in_i
);

  // every channel is staged in a two-entry queue, so readies toward the fabric come from flops
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned Sources = 3;

  typedef logic [Sources-1:0] source_mask_t;
  typedef logic [$clog2(Sources)-1:0] source_t;

  typedef enum logic [1:0] {
    SourceMshrReq   = 2'd0,
    SourceWbReq     = 2'd1,
    SourceDeviceReq = 2'd2
  } req_source_e;

  typedef enum logic [1:0] {
    SourceSnoopRsp = 2'd0,
    SourceCompAck  = 2'd1
  } rsp_source_e;

  typedef enum logic [1:0] {
    SourceWbDat     = 2'd0,
    SourceSnoopDat  = 2'd1,
    SourceDeviceDat = 2'd2
  } dat_source_e;

  // the source after the last winner goes first
  function automatic source_mask_t round_robin(source_mask_t request, source_t last);
    source_mask_t grant;
    int unsigned  index;
    grant = '0;
    for (int step = Sources; step >= 1; step--) begin
      index = 32'(last) + step;
      if (index >= Sources) begin
        index = index - Sources;
      end
      if (request[index]) begin
        grant = source_mask_t'(1) << index;
      end
    end
    return grant;
  endfunction

  function automatic source_t index_of(source_mask_t grant);
    source_t index;
    index = '0;
    for (int source = 0; source < Sources; source++) begin
      if (grant[source]) begin
        index = source_t'(source);
      end
    end
    return index;
  endfunction

  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // A CompAck still queued toward the fabric has not ended its request, so the MSHR
  // request that reuses its entry's ID is held back until the CompAck has left.
  localparam int unsigned MshrEntries = Cfg.MshrEntries;
  localparam int unsigned MshrIndexWidth = (MshrEntries > 1) ? $clog2(MshrEntries) : 1;

  logic [MshrEntries-1:0] ack_queued_q;
  logic [MshrIndexWidth-1:0] mshr_req_entry;
  logic [MshrIndexWidth-1:0] ack_push_entry;
  logic [MshrIndexWidth-1:0] ack_pop_entry;
  logic mshr_req_held;
  logic ack_queue_push;
  logic ack_queue_pop;

  assign mshr_req_entry = MshrIndexWidth'(mshr_req_i.txn - TxnIdWidth'(TxnMshrBase));
  assign ack_push_entry = MshrIndexWidth'(comp_ack_i.id - SnoopIdWidth'(TxnMshrBase));
  assign ack_pop_entry = MshrIndexWidth'(fab_rsp_out_o.id - SnoopIdWidth'(TxnMshrBase));
  assign mshr_req_held = ack_queued_q[mshr_req_entry];
  assign ack_queue_push = comp_ack_valid_i && comp_ack_ready_o;
  assign ack_queue_pop = fab_rsp_out_valid_o && fab_rsp_out_ready_i &&
      (fab_rsp_out_o.op == RspCompAck);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_queued_q <= '0;
    end else begin
      if (ack_queue_pop) begin
        ack_queued_q[ack_pop_entry] <= 1'b0;
      end
      if (ack_queue_push) begin
        ack_queued_q[ack_push_entry] <= 1'b1;
      end
    end
  end

  // request channel
  source_mask_t req_request;
  source_mask_t req_grant;
  source_t req_source;
  source_t req_last_q;
  logic req_queue_ready;
  logic req_push;
  fab_req_t req_payload;

  assign req_request = {device_req_valid_i, wb_req_valid_i, mshr_req_valid_i && !mshr_req_held};
  assign req_grant = round_robin(req_request, req_last_q) & {Sources{req_queue_ready}};
  assign req_push = |req_grant;
  assign req_source = index_of(req_grant);

  always_comb begin
    case (req_source)
      SourceWbReq: req_payload = wb_req_i;
      SourceDeviceReq: req_payload = device_req_i;
      default: req_payload = mshr_req_i;
    endcase
  end

  assign mshr_req_ready_o = req_grant[SourceMshrReq];
  assign wb_req_ready_o = req_grant[SourceWbReq];
  assign device_req_ready_o = req_grant[SourceDeviceReq];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_last_q <= source_t'(Sources - 1);
    end else if (req_push) begin
      req_last_q <= req_source;
    end
  end

  ewh_fifo #(
      .Cfg(Cfg),
      .T(fab_req_t),
      .Depth(QueueDepth)
  ) u_req_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(req_push),
      .push_ready_o(req_queue_ready),
      .push_data_i(req_payload),
      .pop_valid_o(fab_req_valid_o),
      .pop_ready_i(fab_req_ready_i),
      .pop_data_o(fab_req_o),
      .flush_i(1'b0),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy is not needed
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // response-out channel
  source_mask_t rsp_request;
  source_mask_t rsp_grant;
  source_t rsp_last_q;
  logic rsp_queue_ready;
  logic rsp_push;
  fab_rsp_out_t rsp_payload;

  assign rsp_request = {1'b0, comp_ack_valid_i, snoop_rsp_valid_i};
  assign rsp_grant = round_robin(rsp_request, rsp_last_q) & {Sources{rsp_queue_ready}};
  assign rsp_push = |rsp_grant;
  assign rsp_payload = rsp_grant[SourceCompAck] ? comp_ack_i : snoop_rsp_i;
  assign snoop_rsp_ready_o = rsp_grant[SourceSnoopRsp];
  assign comp_ack_ready_o = rsp_grant[SourceCompAck];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_last_q <= source_t'(SourceCompAck);
    end else if (rsp_push) begin
      rsp_last_q <= index_of(rsp_grant);
    end
  end

  ewh_fifo #(
      .Cfg(Cfg),
      .T(fab_rsp_out_t),
      .Depth(QueueDepth)
  ) u_rsp_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(rsp_push),
      .push_ready_o(rsp_queue_ready),
      .push_data_i(rsp_payload),
      .pop_valid_o(fab_rsp_out_valid_o),
      .pop_ready_i(fab_rsp_out_ready_i),
      .pop_data_o(fab_rsp_out_o),
      .flush_i(1'b0),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy is not needed
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // data-out channel
  // The two beats of a line leave back to back, so the winner of a first beat keeps the
  // grant until its second beat is queued. A device write is a single beat.
  localparam source_mask_t TwoBeatSources = source_mask_t'((1 << SourceWbDat) | (1 << SourceSnoopDat));

  source_mask_t dat_request;
  source_mask_t dat_grant;
  source_t dat_last_q;
  source_t dat_owner_q;
  logic dat_locked_q;
  logic dat_queue_ready;
  logic dat_push;
  source_t dat_source;
  fab_dat_out_t dat_payload;

  assign dat_request = {device_dat_valid_i, snoop_dat_valid_i, wb_dat_valid_i};

  always_comb begin
    if (dat_locked_q) begin
      dat_grant = dat_request & (source_mask_t'(1) << dat_owner_q);
    end else begin
      dat_grant = round_robin(dat_request, dat_last_q);
    end
    dat_grant = dat_grant & {Sources{dat_queue_ready}};
  end

  assign dat_push   = |dat_grant;
  assign dat_source = index_of(dat_grant);

  always_comb begin
    case (dat_source)
      SourceSnoopDat: dat_payload = snoop_dat_i;
      SourceDeviceDat: dat_payload = device_dat_i;
      default: dat_payload = wb_dat_i;
    endcase
  end

  assign wb_dat_ready_o = dat_grant[SourceWbDat];
  assign snoop_dat_ready_o = dat_grant[SourceSnoopDat];
  assign device_dat_ready_o = dat_grant[SourceDeviceDat];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_last_q   <= source_t'(Sources - 1);
      dat_owner_q  <= '0;
      dat_locked_q <= 1'b0;
    end else if (dat_push) begin
      if (!dat_locked_q) begin
        dat_last_q <= dat_source;
      end
      if (TwoBeatSources[dat_source] && !dat_payload.beat) begin
        dat_locked_q <= 1'b1;
        dat_owner_q  <= dat_source;
      end else begin
        dat_locked_q <= 1'b0;
      end
    end
  end

  ewh_fifo #(
      .Cfg(Cfg),
      .T(fab_dat_out_t),
      .Depth(QueueDepth)
  ) u_dat_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(dat_push),
      .push_ready_o(dat_queue_ready),
      .push_data_i(dat_payload),
      .pop_valid_o(fab_dat_out_valid_o),
      .pop_ready_i(fab_dat_out_ready_i),
      .pop_data_o(fab_dat_out_o),
      .flush_i(1'b0),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy is not needed
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // response-in demux
  // WbAck, DeviceAck and Cancel are taken every cycle and pass one register stage
  logic rsp_in_valid_q;
  fab_rsp_in_t rsp_in_q;

  assign fab_rsp_in_ready_o = ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_in_valid_q <= 1'b0;
    end else begin
      rsp_in_valid_q <= fab_rsp_in_valid_i && ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fab_rsp_in_valid_i) begin
      rsp_in_q <= fab_rsp_in_i;
    end
  end

  assign wb_ack_valid_o = rsp_in_valid_q && (rsp_in_q.op == RspWbAck);
  assign device_ack_valid_o = rsp_in_valid_q && (rsp_in_q.op == RspDeviceAck);
  assign cancel_valid_o = rsp_in_valid_q && (rsp_in_q.op == RspCancel);
  assign wb_ack_txn_o = rsp_in_q.txn;
  assign device_ack_txn_o = rsp_in_q.txn;
  assign cancel_txn_o = rsp_in_q.txn;

  // data-in to the fill buffers
  logic dat_in_queue_ready;

  assign fab_dat_in_ready_o = dat_in_queue_ready && ready_q;

  ewh_fifo #(
      .Cfg(Cfg),
      .T(fab_dat_in_t),
      .Depth(QueueDepth)
  ) u_dat_in_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(fab_dat_in_valid_i && fab_dat_in_ready_o),
      .push_ready_o(dat_in_queue_ready),
      .push_data_i(fab_dat_in_i),
      .pop_valid_o(fill_dat_valid_o),
      .pop_ready_i(fill_dat_ready_i),
      .pop_data_o(fill_dat_o),
      .flush_i(1'b0),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy is not needed
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // snoops to the snoop unit
  logic snp_queue_ready;

  assign fab_snp_ready_o = snp_queue_ready && ready_q;

  ewh_fifo #(
      .Cfg(Cfg),
      .T(fab_snp_t),
      .Depth(QueueDepth)
  ) u_snp_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(fab_snp_valid_i && fab_snp_ready_o),
      .push_ready_o(snp_queue_ready),
      .push_data_i(fab_snp_i),
      .pop_valid_o(snoop_valid_o),
      .pop_ready_i(snoop_ready_i),
      .pop_data_o(snoop_o),
      .flush_i(1'b0),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy is not needed
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

`ifndef SYNTHESIS
  // outputs hold until taken
  logic req_stall;
  logic rsp_out_stall;
  logic dat_out_stall;
  logic fill_stall;
  logic snoop_stall;

  assign req_stall = fab_req_valid_o && !fab_req_ready_i;
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_stall |=> fab_req_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_stall |=> $stable(fab_req_o));

  assign rsp_out_stall = fab_rsp_out_valid_o && !fab_rsp_out_ready_i;
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_out_stall |=> fab_rsp_out_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_out_stall |=> $stable(fab_rsp_out_o));

  assign dat_out_stall = fab_dat_out_valid_o && !fab_dat_out_ready_i;
  assert property (@(posedge clk_i) disable iff (!rst_ni) dat_out_stall |=> fab_dat_out_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) dat_out_stall |=> $stable(fab_dat_out_o));

  assign fill_stall = fill_dat_valid_o && !fill_dat_ready_i;
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_stall |=> fill_dat_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_stall |=> $stable(fill_dat_o));

  assign snoop_stall = snoop_valid_o && !snoop_ready_i;
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_stall |=> snoop_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_stall |=> $stable(snoop_o));

  // sources are granted one at a time and only when they ask
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_grant));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rsp_grant));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(dat_grant));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_grant & ~req_request) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rsp_grant & ~rsp_request) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dat_grant & ~dat_request) == '0);

  // no beat of another message between the two beats of a line
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dat_push && dat_locked_q |-> (dat_source == dat_owner_q) && dat_payload.beat);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dat_push && !dat_locked_q && TwoBeatSources[dat_source] |-> !dat_payload.beat);

  // a second beat on the channel follows the first beat of the same line
  logic out_open_q;
  logic out_snoop_q;
  logic [SnoopIdWidth-1:0] out_id_q;

  // a device write is one beat numbered by its half of the line
  logic out_single;

  assign out_single = !fab_dat_out_o.snoop && (fab_dat_out_o.id >= SnoopIdWidth'(TxnDeviceBase));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= 1'b0;
      out_snoop_q <= 1'b0;
      out_id_q <= '0;
    end else if (fab_dat_out_valid_o && fab_dat_out_ready_i) begin
      out_open_q <= !fab_dat_out_o.beat && !out_single;
      out_snoop_q <= fab_dat_out_o.snoop;
      out_id_q <= fab_dat_out_o.id;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_dat_out_valid_o && fab_dat_out_o.beat && !out_single |-> out_open_q &&
      (fab_dat_out_o.snoop == out_snoop_q) && (fab_dat_out_o.id == out_id_q));

  // an MSHR ID is reused only after the CompAck of its previous request has left
  logic out_req_mshr;
  logic [MshrIndexWidth-1:0] out_req_entry;

  assign out_req_mshr  = (fab_req_o.op inside {ReqReadShared, ReqReadUnique, ReqReadDevice});
  assign out_req_entry = MshrIndexWidth'(fab_req_o.txn - TxnIdWidth'(TxnMshrBase));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_req_valid_o && fab_req_ready_i && out_req_mshr |-> !ack_queued_q[out_req_entry]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_queue_push |-> !ack_queued_q[ack_push_entry]);

  // only MSHR reads are transactional
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_req_valid_o && fab_req_o.tx |->
      (fab_req_o.op inside {ReqReadShared, ReqReadUnique}));

  // the home sends only the three response kinds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_in_valid_q |-> (wb_ack_valid_o || device_ack_valid_o || cancel_valid_o));
`endif

endmodule

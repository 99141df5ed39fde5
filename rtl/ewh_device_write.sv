module ewh_device_write
  import ewh_pkg::*;
#(
    parameter type fab_req_t = ewh_pkg::fab_req_t,
    parameter type fab_dat_out_t = ewh_pkg::fab_dat_out_t,
    localparam int unsigned NumThreads = Threads
) (
    input logic     clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input core_id_t core_id_i,

    // verilator lint_off UNUSEDSIGNAL
    // only the address, data, mask and flags of a device head are read
    input  sb_entry_t [NumThreads-1:0] sb_head_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic      [NumThreads-1:0] sb_pop_o,

    output logic                          device_req_valid_o,
    input  logic                          device_req_ready_i,
    output fab_req_t                      device_req_o,
    output logic                          device_dat_valid_o,
    input  logic                          device_dat_ready_i,
    output fab_dat_out_t                  device_dat_o,
    input  logic                          device_ack_valid_i,
    input  logic         [TxnIdWidth-1:0] device_ack_txn_i
);

  localparam int unsigned ChunkOffset = $clog2(ChunkBytes);

  logic device_busy_q;
  thread_t device_thread_q;
  logic device_req_done_q;
  logic device_dat_done_q;
  logic [NumThreads-1:0] device_wait_q;
  thread_t device_prefer_q;
  logic [NumThreads-1:0] device_ready;
  logic [NumThreads-1:0] device_pop;
  logic device_start;
  thread_t device_pick;
  paddr_t device_addr;
  logic [ChunkWidth-1:0] device_data;
  logic [ChunkBytes-1:0] device_mask;
  logic device_req_fire;
  logic device_dat_fire;
  logic device_sent;

  // a head waiting for its DeviceAck is not sent again
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      device_ready[thread] = sb_head_i[thread].valid && sb_head_i[thread].device &&
          !device_wait_q[thread];
      device_pop[thread] = device_ack_valid_i && device_wait_q[thread] &&
          device_ack_txn_i == TxnIdWidth'(TxnDeviceBase + thread);
    end
  end

  assign sb_pop_o = device_pop;

  // one transfer at a time, the threads take turns
  assign device_start = !device_busy_q && |device_ready;
  assign device_pick = device_ready[device_prefer_q] ? device_prefer_q : ~device_prefer_q;
  assign device_addr = sb_head_i[device_thread_q].addr;
  assign device_data = sb_head_i[device_thread_q].data;
  assign device_mask = sb_head_i[device_thread_q].mask;

  assign device_req_valid_o = device_busy_q && !device_req_done_q;
  assign device_dat_valid_o = device_busy_q && !device_dat_done_q;
  assign device_req_fire = device_req_valid_o && device_req_ready_i;
  assign device_dat_fire = device_dat_valid_o && device_dat_ready_i;
  assign device_sent = device_busy_q && (device_req_done_q || device_req_fire) &&
      (device_dat_done_q || device_dat_fire);

  always_comb begin
    device_req_o = '0;
    device_req_o.op = ReqWriteDevice;
    device_req_o.source = core_id_i;
    device_req_o.txn = TxnIdWidth'(TxnDeviceBase) + TxnIdWidth'(device_thread_q);
    device_req_o.addr = device_addr;
    device_req_o.size = SizeByte;
    device_req_o.tx = 1'b0;
  end

  // the chunk sits in its half of the 32-byte beat
  always_comb begin
    device_dat_o = '0;
    device_dat_o.snoop = 1'b0;
    device_dat_o.source = core_id_i;
    device_dat_o.id = SnoopIdWidth'(TxnDeviceBase) + SnoopIdWidth'(device_thread_q);
    device_dat_o.beat = device_addr[ChunkOffset+1];
    if (device_addr[ChunkOffset]) begin
      device_dat_o.data[BeatWidth-1:ChunkWidth] = device_data;
      device_dat_o.mask[BeatBytes-1:ChunkBytes] = device_mask;
    end else begin
      device_dat_o.data[ChunkWidth-1:0] = device_data;
      device_dat_o.mask[ChunkBytes-1:0] = device_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      device_busy_q <= 1'b0;
      device_thread_q <= '0;
      device_req_done_q <= 1'b0;
      device_dat_done_q <= 1'b0;
      device_wait_q <= '0;
      device_prefer_q <= '0;
    end else begin
      device_wait_q <= device_wait_q & ~device_pop;
      if (device_start) begin
        device_busy_q <= 1'b1;
        device_thread_q <= device_pick;
        device_prefer_q <= ~device_pick;
        device_req_done_q <= 1'b0;
        device_dat_done_q <= 1'b0;
      end else if (device_sent) begin
        device_busy_q <= 1'b0;
        device_wait_q[device_thread_q] <= 1'b1;
      end else begin
        device_req_done_q <= device_req_done_q || device_req_fire;
        device_dat_done_q <= device_dat_done_q || device_dat_fire;
      end
    end
  end

  if (NumThreads != 2) begin : g_thread_check
    $error("device writes alternate between exactly two threads");
  end

`ifndef SYNTHESIS
  // request and data hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   device_req_valid_o && !device_req_ready_i |=> device_req_valid_o &&
                   $stable(
      device_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   device_dat_valid_o && !device_dat_ready_i |=> device_dat_valid_o &&
                   $stable(
      device_dat_o
  ));

  // one transfer in flight, and a thread waits for its own DeviceAck before the next
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   device_busy_q |-> !device_wait_q[device_thread_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   device_busy_q |-> sb_head_i[device_thread_q].valid &&
                   sb_head_i[device_thread_q].device);
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_pop_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     sb_pop_o[thread] |-> sb_head_i[thread].valid && sb_head_i[thread].device);
  end
`endif

endmodule

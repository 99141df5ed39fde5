module ewh_mshr_comp_ack
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type fab_rsp_out_t = ewh_pkg::fab_rsp_out_t,
    localparam int unsigned Entries = Cfg.MshrEntries,
    localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input core_id_t core_id_i,

    input logic [Entries-1:0] entry_ack_pending_i,

    output logic         comp_ack_valid_o,
    input  logic         comp_ack_ready_i,
    output fab_rsp_out_t comp_ack_o,

    output logic                  done_o,
    output logic [EntryWidth-1:0] done_entry_o
);

  typedef logic [Entries-1:0] entry_mask_t;

  logic ack_valid_q;
  logic [EntryWidth-1:0] ack_entry_q;
  entry_mask_t ack_request;
  entry_mask_t ack_pick;
  logic [EntryWidth-1:0] ack_index;
  logic ack_load;
  logic ack_done;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      ack_request[entry] = entry_ack_pending_i[entry] &&
          !(ack_valid_q && (ack_entry_q == EntryWidth'(entry)));
    end
  end

  ewh_rr_arb #(
      .Cfg(Cfg),
      .N  (Entries)
  ) u_ack_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(ack_request),
      .accept_i(ack_load),
      .gnt_o(ack_pick),
      .gnt_index_o(ack_index)
  );

  assign ack_done = ack_valid_q && comp_ack_ready_i;
  assign ack_load = (ack_pick != '0) && (!ack_valid_q || comp_ack_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
      ack_entry_q <= '0;
    end else begin
      if (ack_load) begin
        ack_valid_q <= 1'b1;
        ack_entry_q <= ack_index;
      end else if (ack_done) begin
        ack_valid_q <= 1'b0;
      end
    end
  end

  assign comp_ack_valid_o = ack_valid_q;
  assign done_o = ack_done;
  assign done_entry_o = ack_entry_q;

  always_comb begin
    comp_ack_o = '0;
    comp_ack_o.op = RspCompAck;
    comp_ack_o.source = core_id_i;
    comp_ack_o.id = SnoopIdWidth'(TxnMshrBase) + SnoopIdWidth'(ack_entry_q);
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      comp_ack_valid_o && !comp_ack_ready_i |=> comp_ack_valid_o && $stable(
      comp_ack_o
  ));
`endif

endmodule

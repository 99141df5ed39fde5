module ewh_wb_buffer
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type fab_req_t = ewh_pkg::fab_req_t,
    parameter type fab_dat_out_t = ewh_pkg::fab_dat_out_t,
    localparam int unsigned PushPorts = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input core_id_t core_id_i,

    input  logic     [PushPorts-1:0] push_valid_i,
    output logic     [PushPorts-1:0] push_ready_o,
    input  wb_push_t [PushPorts-1:0] push_i,
    output logic                     push_room_o,

    output logic     fab_req_valid_o,
    input  logic     fab_req_ready_i,
    output fab_req_t fab_req_o,

    output logic         fab_dat_valid_o,
    input  logic         fab_dat_ready_i,
    output fab_dat_out_t fab_dat_o,

    input logic                  wb_ack_valid_i,
    input logic [TxnIdWidth-1:0] wb_ack_txn_i,

    input  logic                          snoop_lookup_i,
    input  logic                          snoop_cached_i,
    input  line_addr_t                    snoop_line_i,
    output logic                          snoop_hit_o,
    output logic       [   LineWidth-1:0] snoop_data_o,
    output logic       [WordsPerLine-1:0] snoop_poison_o,

    output logic       [Cfg.WbEntries-1:0] busy_o,
    output line_addr_t [Cfg.WbEntries-1:0] line_o
);

  localparam int unsigned Entries = Cfg.WbEntries;
  localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned CountWidth = $clog2(Entries + 1);

  typedef logic [Entries-1:0] entry_mask_t;

  typedef enum logic [1:0] {
    WbIdle    = 2'd0,
    WbQueued  = 2'd1,
    WbSending = 2'd2,
    WbSent    = 2'd3
  } wb_state_e;

  typedef struct packed {
    wb_state_e   state;
    logic        write_clean;
    line_addr_t  line;
    logic        younger;
    logic        stale;
    entry_mask_t older;
  } wb_entry_t;

  wb_entry_t [Entries-1:0] entries_q;
  wb_entry_t [Entries-1:0] entries_d;
  logic [Entries-1:0][LineWidth-1:0] data_q;
  logic [Entries-1:0][WordsPerLine-1:0] poison_q;

  entry_mask_t valid;
  logic [CountWidth-1:0] free_count;

  always_comb begin
    free_count = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      valid[entry] = entries_q[entry].state != WbIdle;
      free_count   = free_count + CountWidth'(!valid[entry]);
    end
  end

  assign busy_o = valid;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      line_o[entry] = entries_q[entry].line;
    end
  end

  // The fill path checks for a free entry when its op starts and pushes three cycles
  // later, so the drain never takes the last free entry. The drain decides on its push a
  // cycle ahead, so room promises an entry for port 1 after this cycle's pushes.
  logic [PushPorts-1:0] push;
  entry_mask_t [PushPorts-1:0] push_pick;
  logic [PushPorts-1:0][EntryWidth-1:0] push_index;

  assign push_ready_o[0] = free_count >= CountWidth'(1);
  assign push_ready_o[1] = free_count >= (CountWidth'(2) + CountWidth'(push_valid_i[0]));
  assign push_room_o = free_count >=
      (CountWidth'(2) + CountWidth'(push_valid_i[0]) + CountWidth'(push_valid_i[1]));
  assign push = push_valid_i & push_ready_o;

  entry_mask_t [PushPorts-1:0] free_pick;
  logic [PushPorts-1:0][EntryWidth-1:0] free_index;

  ewh_find_first #(
      .Cfg  (Cfg),
      .Width(Entries)
  ) u_first_free (
      .bits_i (~valid),
      .first_o(free_pick[0]),
      .index_o(free_index[0])
  );

  ewh_find_first #(
      .Cfg  (Cfg),
      .Width(Entries)
  ) u_second_free (
      .bits_i (~valid & ~free_pick[0]),
      .first_o(free_pick[1]),
      .index_o(free_index[1])
  );

  always_comb begin
    push_pick[0]  = free_pick[0];
    push_index[0] = free_index[0];
    push_pick[1]  = push[0] ? free_pick[1] : push_pick[0];
    push_index[1] = push[0] ? free_index[1] : push_index[0];
  end

  // snoop lookup, youngest entry of the line first
  entry_mask_t snoop_match;
  entry_mask_t snoop_live;
  logic [PushPorts-1:0] snoop_push_match;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      snoop_match[entry] = valid[entry] && (entries_q[entry].line == snoop_line_i);
      snoop_live[entry] = snoop_match[entry] && !entries_q[entry].stale;
    end
    for (int port = 0; port < PushPorts; port++) begin
      snoop_push_match[port] = push[port] && (push_i[port].line == snoop_line_i);
    end

    snoop_hit_o  = (snoop_live != '0) || (snoop_push_match != '0);
    snoop_data_o = '0;
    snoop_poison_o = '0;
    if (snoop_push_match[1]) begin
      snoop_data_o   = push_i[1].data;
      snoop_poison_o = push_i[1].poison;
    end else if (snoop_push_match[0]) begin
      snoop_data_o   = push_i[0].data;
      snoop_poison_o = push_i[0].poison;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (snoop_live[entry] && !entries_q[entry].younger) begin
          snoop_data_o   = snoop_data_o | data_q[entry];
          snoop_poison_o = snoop_poison_o | poison_q[entry];
        end
      end
    end
  end

  // sender: one entry at a time, request and two beats
  logic send_valid_q;
  logic [EntryWidth-1:0] send_index_q;
  logic send_req_done_q;
  logic [1:0] send_beats_q;
  logic send_beat;
  logic send_finish;
  logic send_take;
  entry_mask_t send_request;
  entry_mask_t send_pick;
  logic [EntryWidth-1:0] send_index;
  logic [1:0] send_beats_next;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      send_request[entry] = (entries_q[entry].state == WbQueued) && (entries_q[entry].older == '0);
    end
  end

  ewh_rr_arb #(
      .Cfg(Cfg),
      .N  (Entries)
  ) u_send_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(send_request),
      .accept_i(send_take),
      .gnt_o(send_pick),
      .gnt_index_o(send_index)
  );

  assign send_beat = send_beats_q[0];

  always_comb begin
    fab_req_o = '0;
    fab_req_o.op = entries_q[send_index_q].write_clean ? ReqWriteClean : ReqWriteBack;
    fab_req_o.source = core_id_i;
    fab_req_o.txn = TxnIdWidth'(TxnWbBase) + TxnIdWidth'(send_index_q);
    fab_req_o.addr = {entries_q[send_index_q].line, OffsetWidth'(0)};
    fab_req_o.size = SizeDouble;

    fab_dat_o = '0;
    fab_dat_o.snoop = 1'b0;
    fab_dat_o.source = core_id_i;
    fab_dat_o.id = SnoopIdWidth'(TxnWbBase) + SnoopIdWidth'(send_index_q);
    fab_dat_o.beat = send_beat;
    fab_dat_o.data = data_q[send_index_q][send_beat*BeatWidth+:BeatWidth];
    fab_dat_o.mask = '1;
    fab_dat_o.poison = poison_q[send_index_q][send_beat*WordsPerBeat+:WordsPerBeat];
  end

  assign fab_req_valid_o = send_valid_q && !send_req_done_q;
  assign fab_dat_valid_o = send_valid_q && (send_beats_q != 2'b11);

  always_comb begin
    send_beats_next = send_beats_q;
    if (fab_dat_valid_o && fab_dat_ready_i) begin
      send_beats_next[send_beat] = 1'b1;
    end
  end

  assign send_finish = send_valid_q && (send_req_done_q || fab_req_ready_i) &&
      (send_beats_next == 2'b11);
  assign send_take = (send_pick != '0) && (!send_valid_q || send_finish);

  // WbAck
  logic [EntryWidth-1:0] ack_index;

  assign ack_index = EntryWidth'(wb_ack_txn_i - TxnIdWidth'(TxnWbBase));

  // next entry state
  always_comb begin
    entries_d = entries_q;

    if (wb_ack_valid_i) begin
      entries_d[ack_index].state = WbIdle;
      for (int entry = 0; entry < Entries; entry++) begin
        entries_d[entry].older[ack_index] = 1'b0;
      end
    end

    if (send_finish) begin
      entries_d[send_index_q].state = WbSent;
    end
    if (send_take) begin
      entries_d[send_index].state = WbSending;
    end

    // older entries of a snooped line never supply data again, and none of them
    // does once the cache itself has answered with newer data
    if (snoop_lookup_i) begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (snoop_match[entry] &&
            (snoop_cached_i || entries_q[entry].younger || (snoop_push_match != '0))) begin
          entries_d[entry].stale = 1'b1;
        end
      end
    end

    for (int port = 0; port < PushPorts; port++) begin
      if (push[port]) begin
        for (int entry = 0; entry < Entries; entry++) begin
          if (valid[entry] && (entries_q[entry].line == push_i[port].line)) begin
            entries_d[entry].younger = 1'b1;
          end
        end
      end
    end

    for (int port = 0; port < PushPorts; port++) begin
      if (push[port]) begin
        entries_d[push_index[port]].state = WbQueued;
        entries_d[push_index[port]].write_clean = push_i[port].write_clean;
        entries_d[push_index[port]].line = push_i[port].line;
        entries_d[push_index[port]].younger = 1'b0;
        entries_d[push_index[port]].stale = 1'b0;
        for (int entry = 0; entry < Entries; entry++) begin
          entries_d[push_index[port]].older[entry] = valid[entry] &&
              !(wb_ack_valid_i && (ack_index == EntryWidth'(entry))) &&
              (entries_q[entry].line == push_i[port].line);
        end
      end
    end

    // two pushes of one line in a cycle: port 0 is the older
    if (push[0] && push[1] && (push_i[0].line == push_i[1].line)) begin
      entries_d[push_index[0]].younger = 1'b1;
      entries_d[push_index[1]].older[push_index[0]] = 1'b1;
      if (snoop_lookup_i && snoop_push_match[1]) begin
        entries_d[push_index[0]].stale = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      send_valid_q <= 1'b0;
      send_index_q <= '0;
      send_req_done_q <= 1'b0;
      send_beats_q <= '0;
    end else begin
      entries_q <= entries_d;

      if (send_take) begin
        send_valid_q <= 1'b1;
        send_index_q <= send_index;
        send_req_done_q <= 1'b0;
        send_beats_q <= '0;
      end else if (send_finish) begin
        send_valid_q <= 1'b0;
      end else if (send_valid_q) begin
        send_req_done_q <= send_req_done_q || fab_req_ready_i;
        send_beats_q <= send_beats_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < PushPorts; port++) begin
      if (push[port]) begin
        data_q[push_index[port]]   <= push_i[port].data;
        poison_q[push_index[port]] <= push_i[port].poison;
      end
    end
  end

`ifndef SYNTHESIS
  logic line_unacked_twice;
  logic stale_youngest;

  always_comb begin
    line_unacked_twice = 1'b0;
    stale_youngest = 1'b0;
    for (int first = 0; first < Entries; first++) begin
      for (int second = 0; second < Entries; second++) begin
        if (valid[first] && valid[second] && !entries_q[first].younger &&
            entries_q[first].stale && !entries_q[second].stale &&
            (entries_q[first].line == entries_q[second].line)) begin
          stale_youngest = 1'b1;
        end
      end
      for (int second = first + 1; second < Entries; second++) begin
        if ((entries_q[first].state inside {WbSending, WbSent}) &&
            (entries_q[second].state inside {WbSending, WbSent}) &&
            (entries_q[first].line == entries_q[second].line)) begin
          line_unacked_twice = 1'b1;
        end
      end
    end
  end

  // one write-back of a line on the fabric at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_unacked_twice);

  // a stale youngest entry means the cache answered, so the whole line is stale
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stale_youngest);

  // a WbAck answers a sent entry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_ack_valid_i |-> (int'(wb_ack_txn_i) >= int'(TxnWbBase)) &&
      (int'(wb_ack_txn_i) < int'(TxnWbBase) + int'(Entries)) &&
      (entries_q[ack_index].state == WbSent));

  // pushes are only offered space that exists
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push[0] && push[1] |-> free_count >= CountWidth'(3));
  assert property (@(posedge clk_i) disable iff (!rst_ni) push[1] |-> $countones(
      push_pick[1] & ~valid
  ) == 1);

  // handshakes hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_req_valid_o && !fab_req_ready_i |=> fab_req_valid_o && $stable(
      fab_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_dat_valid_o && !fab_dat_ready_i |=> fab_dat_valid_o && $stable(
      fab_dat_o
  ));

  // beat 1 follows beat 0 with nothing between
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fab_dat_valid_o && fab_dat_ready_i && !fab_dat_o.beat |=> fab_dat_valid_o && fab_dat_o.beat);
`endif

endmodule

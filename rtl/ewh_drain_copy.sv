module ewh_drain_copy
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    localparam int unsigned NumThreads = Threads,
    localparam int unsigned ChunkAddrWidth = PaddrWidth - $clog2(ChunkBytes),
    // one pending copy for every write-back entry the drain may fill
    localparam int unsigned CopySlots = Cfg.WbEntries - 1,
    localparam int unsigned SlotWidth = $clog2(CopySlots)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input epoch_t [NumThreads-1:0]                epoch_i,
    input logic   [NumThreads-1:0]                tx_abort_i,
    input logic   [NumThreads-1:0][SbEntries-1:0] entry_waiting_i,

    input  logic                         allow_i,
    input  logic                         ctrl_gnt_i,
    output logic                         request_o,
    output thread_t                      request_thread_o,
    output logic    [  SbIndexWidth-1:0] request_index_o,
    output logic    [ChunkAddrWidth-1:0] request_chunk_o,
    output epoch_t                       request_epoch_o,
    output logic    [     SlotWidth-1:0] request_slot_o,

    input  thread_t                      c2_thread_i,
    input  logic    [  SbIndexWidth-1:0] c2_index_i,
    input  logic    [ChunkAddrWidth-1:0] c2_chunk_i,
    input  epoch_t                       c2_epoch_i,
    input  logic    [     SlotWidth-1:0] c2_slot_i,
    output logic                         c2_slot_live_o,

    output logic [CopySlots-1:0] slot_match_o,
    output logic [CopySlots-1:0] slot_free_o,
    input  logic [CopySlots-1:0] slot_allocate_i,
    input  logic [CopySlots-1:0] slot_done_i,
    input  logic [CopySlots-1:0] slot_retry_i
);

  localparam int unsigned LineOffset = OffsetWidth - $clog2(ChunkBytes);

  typedef logic [ChunkAddrWidth-1:0] chunk_addr_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CopySlots-1:0] slot_mask_t;

  // verilator lint_off UNUSEDSIGNAL
  // only the line bits of the chunk address are compared
  function automatic line_addr_t chunk_line(chunk_addr_t chunk);
    return chunk[ChunkAddrWidth-1:LineOffset];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  slot_mask_t copy_valid_q;
  slot_mask_t copy_busy_q;
  thread_t [CopySlots-1:0] copy_thread_q;
  logic [CopySlots-1:0][SbIndexWidth-1:0] copy_index_q;
  chunk_addr_t [CopySlots-1:0] copy_chunk_q;
  epoch_t [CopySlots-1:0] copy_epoch_q;

  // A slot ends once its entry has ownership, has left the buffer or is committed, or once its
  // thread has a new epoch. These come from registers only, to keep the slot off the abort path.
  slot_mask_t slot_end;
  slot_mask_t slot_live;

  always_comb begin
    for (int slot = 0; slot < CopySlots; slot++) begin
      slot_end[slot] = !entry_waiting_i[copy_thread_q[slot]][copy_index_q[slot]] ||
          copy_epoch_q[slot] != epoch_i[copy_thread_q[slot]];
    end
  end

  assign slot_live = copy_valid_q & ~slot_end;

  // Copy requests go ahead of everything else and round-robin over the slots, so that
  // neither thread's copies wait behind a stream of the other's in lower slots.
  slot_mask_t copy_waiting;
  slot_mask_t copy_pick;
  slot_t copy_slot;

  assign copy_waiting = slot_live & ~copy_busy_q;

  assign request_o = (copy_waiting != '0) && allow_i;

  ewh_rr_arb #(
      .Cfg(Cfg),
      .N  (CopySlots)
  ) u_copy_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(copy_waiting),
      .accept_i(ctrl_gnt_i && request_o),
      .gnt_o(copy_pick),
      .gnt_index_o(copy_slot)
  );

  assign request_thread_o = copy_thread_q[copy_slot];
  assign request_index_o  = copy_index_q[copy_slot];
  assign request_chunk_o  = copy_chunk_q[copy_slot];
  assign request_epoch_o  = copy_epoch_q[copy_slot];
  assign request_slot_o   = copy_slot;

  // A lookup in C2 relies only on a live slot of its thread and line. Its entry then waits in the
  // open transaction, which is the lookup's own.
  always_comb begin
    for (int slot = 0; slot < CopySlots; slot++) begin
      slot_match_o[slot] = slot_live[slot] && copy_thread_q[slot] == c2_thread_i &&
          chunk_line(copy_chunk_q[slot]) == chunk_line(c2_chunk_i);
    end
  end

  // A granted copy acts in C2 only while its slot is still held and live. A busy slot that
  // ended was freed at once, and a new copy in it is not busy before this C2.
  assign c2_slot_live_o = slot_live[c2_slot_i] && copy_busy_q[c2_slot_i];

  ewh_find_first #(
      .Cfg  (Cfg),
      .Width(CopySlots)
  ) u_slot_free (
      .bits_i (~copy_valid_q),
      .first_o(slot_free_o),
      // verilator lint_off PINCONNECTEMPTY
      // the free slot is used as a mask
      .index_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // slot state
  slot_mask_t slot_drop;
  slot_mask_t slot_grant;

  always_comb begin
    for (int slot = 0; slot < CopySlots; slot++) begin
      slot_drop[slot] = slot_end[slot] || tx_abort_i[copy_thread_q[slot]];
    end
  end

  assign slot_grant = (ctrl_gnt_i && request_o) ? copy_pick : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= '0;
      copy_busy_q  <= '0;
    end else begin
      copy_valid_q <= (copy_valid_q & ~slot_done_i & ~slot_drop) | slot_allocate_i;
      copy_busy_q  <= (copy_busy_q & ~slot_retry_i & ~slot_done_i & ~slot_drop & ~slot_allocate_i) |
          slot_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < CopySlots; slot++) begin
      if (slot_allocate_i[slot]) begin
        copy_thread_q[slot] <= c2_thread_i;
        copy_index_q[slot]  <= c2_index_i;
        copy_chunk_q[slot]  <= c2_chunk_i;
        copy_epoch_q[slot]  <= c2_epoch_i;
      end
    end
  end

  if (CopySlots < 2) begin : g_slot_check
    $error("the write-back buffer needs an entry for the drain besides the fill path's");
  end

`ifndef SYNTHESIS
  // one pending copy per thread and line
  logic copy_twice;

  always_comb begin
    copy_twice = 1'b0;
    for (int first = 0; first < CopySlots; first++) begin
      for (int second = first + 1; second < CopySlots; second++) begin
        if (copy_valid_q[first] && copy_valid_q[second] &&
            copy_thread_q[first] == copy_thread_q[second] &&
            chunk_line(
                copy_chunk_q[first]
            ) == chunk_line(
                copy_chunk_q[second]
            )) begin
          copy_twice = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !copy_twice);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(slot_allocate_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_allocate_i & copy_valid_q) == '0);
`endif

endmodule

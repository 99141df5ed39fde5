module ewh_store_buffer
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type store_req_t = ewh_pkg::store_req_t,
    localparam int unsigned LoadPorts = 2,
    localparam int unsigned HoldLines = 3,
    localparam int unsigned Entries = SbEntries
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic       store_valid_i,
    output logic       store_ready_o,
    input  store_req_t store_i,

    input tx_state_t tx_state_i,
    input logic      tx_commit_i,
    input logic      tx_abort_i,

    output sb_entry_t head_o,
    input  logic      pop_i,
    output sb_entry_t lookup_o,
    input  sb_mark_t  mark_i,

    input logic       [HoldLines-1:0] hold_valid_i,
    input line_addr_t [HoldLines-1:0] hold_line_i,

    input logic       own_grant_i,
    input line_addr_t own_grant_line_i,

    input  paddr_t   [LoadPorts-1:0] forward_addr_i,
    output forward_t [LoadPorts-1:0] forward_o,

    output logic [Entries-1:0] tx_waiting_o,

    output logic       empty_o,
    output logic       tx_owned_o,
    output logic       committed_o,
    output abort_req_t abort_o
);

  localparam int unsigned ChunkOffset = $clog2(ChunkBytes);
  localparam int unsigned ChunkAddrWidth = PaddrWidth - ChunkOffset;
  localparam int unsigned CountWidth = SbIndexWidth + 1;
  localparam int unsigned RetryWidth = 7;

  typedef logic [SbIndexWidth-1:0] index_t;
  typedef logic [ChunkAddrWidth-1:0] chunk_addr_t;
  typedef logic [Entries-1:0] slots_t;
  typedef logic [ChunkBytes-1:0] mask_t;
  typedef logic [ChunkWidth-1:0] data_t;

  // slot order helpers; slots below the head are the younger ones once the buffer wraps
  function automatic slots_t last_one(slots_t vector);
    slots_t result;
    logic   seen;
    seen = 1'b0;
    for (int slot = Entries - 1; slot >= 0; slot--) begin
      result[slot] = vector[slot] && !seen;
      seen = seen || vector[slot];
    end
    return result;
  endfunction

  function automatic slots_t first_one(slots_t vector);
    slots_t result;
    logic   seen;
    seen = 1'b0;
    for (int slot = 0; slot < Entries; slot++) begin
      result[slot] = vector[slot] && !seen;
      seen = seen || vector[slot];
    end
    return result;
  endfunction

  function automatic index_t encode(slots_t onehot);
    index_t index;
    index = '0;
    for (int slot = 0; slot < Entries; slot++) begin
      if (onehot[slot]) begin
        index = index | index_t'(slot);
      end
    end
    return index;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // the chunk bits within the line are not part of the line address
  function automatic line_addr_t line_of_chunk(chunk_addr_t chunk);
    return chunk[ChunkAddrWidth-1:OffsetWidth-ChunkOffset];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // entries
  slots_t valid_q;
  slots_t tx_q;
  slots_t committed_q;
  slots_t owned_q;
  slots_t requested_q;
  slots_t device_q;
  chunk_addr_t [Entries-1:0] chunk_q;
  mask_t [Entries-1:0] mask_q;
  data_t [Entries-1:0] data_q;
  index_t head_q;
  index_t tail_q;
  logic running_q;
  logic [RetryWidth-1:0] request_wait_q;
  logic request_retry;

  slots_t head_onehot;
  slots_t tail_onehot;
  slots_t last_onehot;
  slots_t younger_part;
  logic full;

  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      head_onehot[slot]  = head_q == index_t'(slot);
      tail_onehot[slot]  = tail_q == index_t'(slot);
      last_onehot[slot]  = (tail_q - index_t'(1)) == index_t'(slot);
      younger_part[slot] = index_t'(slot) < head_q;
    end
  end

  assign full = |(valid_q & tail_onehot);

  function automatic slots_t youngest(slots_t vector, slots_t wrapped);
    return |(vector & wrapped) ? last_one(vector & wrapped) : last_one(vector & ~wrapped);
  endfunction

  function automatic slots_t oldest(slots_t vector, slots_t wrapped);
    return |(vector & ~wrapped) ? first_one(vector & ~wrapped) : first_one(vector & wrapped);
  endfunction

  // store acceptance
  logic store_fire;
  logic store_tx;
  logic store_drop;
  chunk_addr_t store_chunk;
  slots_t chunk_hit;
  slots_t merge_slot;
  logic merge;
  logic allocate;

  assign store_ready_o = running_q && (tx_state_i.aborted || !full);
  assign store_fire = store_valid_i && store_ready_o;
  assign store_tx = tx_state_i.active;
  assign store_drop = tx_state_i.aborted || (store_tx && (store_i.device || tx_abort_i));
  assign store_chunk = store_i.addr[PaddrWidth-1:ChunkOffset];

  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      chunk_hit[slot] = valid_q[slot] && chunk_q[slot] == store_chunk;
    end
  end

  // a transactional store merges into the youngest entry of its chunk; a plain store only
  // into the youngest entry of the buffer, so plain stores keep their order to other threads
  always_comb begin
    if (store_tx) begin
      merge_slot = youngest(chunk_hit, younger_part);
      merge = |(merge_slot & tx_q & ~committed_q & ~device_q & ~head_onehot);
    end else begin
      merge_slot = last_onehot;
      merge = |(merge_slot & chunk_hit & ~tx_q & ~device_q & ~head_onehot);
    end
    merge = merge && !store_i.device;
  end

  assign allocate = store_fire && !store_drop && !merge;

  // a device store in a transaction is dropped and aborts it a cycle later
  abort_req_t abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= '0;
      if (store_fire && store_i.device && tx_state_i.active) begin
        abort_q.valid <= 1'b1;
        abort_q.cause <= CauseDisallowed;
        abort_q.line <= line_of(store_i.addr);
        abort_q.epoch <= tx_state_i.epoch;
      end
    end
  end

  assign abort_o = abort_q;

  // line of a mark from the drain
  line_addr_t mark_line;
  slots_t mark_hit;
  slots_t grant_hit;

  assign mark_line = line_of_chunk(chunk_q[mark_i.index]);

  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      mark_hit[slot] = mark_i.valid && valid_q[slot] && line_of_chunk(chunk_q[slot]) == mark_line;
      grant_hit[slot] = own_grant_i && valid_q[slot] &&
          line_of_chunk(chunk_q[slot]) == own_grant_line_i;
    end
  end

  // flags
  slots_t valid_next;
  slots_t tx_next;
  slots_t committed_next;
  slots_t owned_next;
  slots_t requested_next;
  slots_t device_next;
  slots_t pop_slot;
  slots_t discard_slot;
  index_t head_next;
  index_t tail_next;
  logic [CountWidth-1:0] kept;

  assign pop_slot = pop_i ? head_onehot : '0;
  assign discard_slot = tx_abort_i ? (tx_q & ~committed_q) : '0;
  assign head_next = head_q + index_t'(pop_i);

  always_comb begin
    valid_next = valid_q & ~pop_slot & ~discard_slot;
    tx_next = tx_q;
    committed_next = committed_q;
    owned_next = owned_q;
    requested_next = requested_q;
    device_next = device_q;

    if (tx_commit_i) begin
      committed_next = committed_q | (valid_q & tx_q);
    end

    // a mark with neither flag sends the line back to a lookup
    for (int slot = 0; slot < Entries; slot++) begin
      if (mark_hit[slot]) begin
        if (mark_i.owned || mark_i.requested) begin
          owned_next[slot] = owned_q[slot] || mark_i.owned;
          requested_next[slot] = requested_q[slot] || mark_i.requested;
        end else begin
          owned_next[slot] = 1'b0;
          requested_next[slot] = 1'b0;
        end
      end
    end

    // a fill that lost to a draining holder brings no grant, so requests are asked again after a
    // long wait; a request still pending only joins its MSHR entry again
    if (request_retry) begin
      requested_next = '0;
    end

    // transactional entries look the line up again, so owned always means W is set
    for (int slot = 0; slot < Entries; slot++) begin
      if (grant_hit[slot]) begin
        requested_next[slot] = 1'b0;
        if (!tx_q[slot]) begin
          owned_next[slot] = 1'b1;
        end
      end
    end

    if (allocate) begin
      valid_next = valid_next | tail_onehot;
      tx_next = (tx_next & ~tail_onehot) | (store_tx ? tail_onehot : '0);
      committed_next = committed_next & ~tail_onehot;
      owned_next = owned_next & ~tail_onehot;
      requested_next = requested_next & ~tail_onehot;
      device_next = (device_next & ~tail_onehot) | (store_i.device ? tail_onehot : '0);
    end
  end

  // discarded entries are the youngest, so the tail returns to just past the kept ones
  always_comb begin
    kept = '0;
    for (int slot = 0; slot < Entries; slot++) begin
      kept = kept + CountWidth'(valid_next[slot]);
    end
    if (tx_abort_i) begin
      tail_next = head_next + index_t'(kept);
    end else begin
      tail_next = tail_q + index_t'(allocate);
    end
  end

  // wait of requested entries for their grant
  assign request_retry = &request_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_wait_q <= '0;
    end else if (own_grant_i || request_retry || (valid_q & requested_q & ~owned_q) == '0) begin
      request_wait_q <= '0;
    end else begin
      request_wait_q <= request_wait_q + RetryWidth'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      valid_q <= '0;
      tx_q <= '0;
      committed_q <= '0;
      owned_q <= '0;
      requested_q <= '0;
      device_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      running_q <= 1'b1;
      valid_q <= valid_next;
      tx_q <= tx_next;
      committed_q <= committed_next;
      owned_q <= owned_next;
      requested_q <= requested_next;
      device_q <= device_next;
      head_q <= head_next;
      tail_q <= tail_next;
    end
  end

  // payload
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Entries; slot++) begin
      if (allocate && tail_onehot[slot]) begin
        chunk_q[slot] <= store_chunk;
        mask_q[slot]  <= store_i.mask;
        data_q[slot]  <= store_i.data;
      end else if (store_fire && !store_drop && merge && merge_slot[slot]) begin
        mask_q[slot] <= mask_q[slot] | store_i.mask;
        for (int byte_index = 0; byte_index < ChunkBytes; byte_index++) begin
          if (store_i.mask[byte_index]) begin
            data_q[slot][8*byte_index+:8] <= store_i.data[8*byte_index+:8];
          end
        end
      end
    end
  end

  // head and lookup candidate, skipping lines whose lookup is still in flight
  slots_t lookup_held;
  slots_t lookup_onehot;
  index_t lookup_index;

  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      lookup_held[slot] = 1'b0;
      for (int hold = 0; hold < HoldLines; hold++) begin
        if (hold_valid_i[hold] && line_of_chunk(chunk_q[slot]) == hold_line_i[hold]) begin
          lookup_held[slot] = 1'b1;
        end
      end
    end
  end

  assign lookup_onehot = oldest(
      valid_q & ~owned_q & ~requested_q & ~device_q & ~committed_q & ~lookup_held, younger_part
  );
  assign lookup_index = encode(lookup_onehot);

  assign head_o.valid = valid_q[head_q];
  assign head_o.index = head_q;
  assign head_o.addr = {chunk_q[head_q], ChunkOffset'(0)};
  assign head_o.data = data_q[head_q];
  assign head_o.mask = mask_q[head_q];
  assign head_o.tx = tx_q[head_q];
  assign head_o.committed = committed_q[head_q];
  assign head_o.owned = owned_q[head_q];
  assign head_o.device = device_q[head_q];

  assign lookup_o.valid = |lookup_onehot;
  assign lookup_o.index = lookup_index;
  assign lookup_o.addr = {chunk_q[lookup_index], ChunkOffset'(0)};
  assign lookup_o.data = '0;
  assign lookup_o.mask = '0;
  assign lookup_o.tx = tx_q[lookup_index];
  assign lookup_o.committed = 1'b0;
  assign lookup_o.owned = 1'b0;
  assign lookup_o.device = 1'b0;

  // open transactional entries still without ownership, for the drain's copy slots
  assign tx_waiting_o = valid_q & tx_q & ~committed_q & ~owned_q;

  // status
  assign empty_o = !valid_q[head_q];
  assign tx_owned_o = &(~valid_q | ~tx_q | committed_q | owned_q);
  assign committed_o = |(valid_q & committed_q);

  // forwarding, youngest entry first for every byte
  for (genvar port = 0; port < LoadPorts; port++) begin : g_forward
    chunk_addr_t query_chunk;
    slots_t query_hit;

    assign query_chunk = forward_addr_i[port][PaddrWidth-1:ChunkOffset];

    always_comb begin
      for (int slot = 0; slot < Entries; slot++) begin
        query_hit[slot] = valid_q[slot] && chunk_q[slot] == query_chunk;
      end
    end

    for (genvar byte_index = 0; byte_index < ChunkBytes; byte_index++) begin : g_byte
      slots_t byte_hit;
      slots_t byte_select;

      always_comb begin
        for (int slot = 0; slot < Entries; slot++) begin
          byte_hit[slot] = query_hit[slot] && mask_q[slot][byte_index];
        end
      end

      assign byte_select = youngest(byte_hit, younger_part);
      assign forward_o[port].hit[byte_index] = |byte_hit;

      always_comb begin
        forward_o[port].data[8*byte_index+:8] = '0;
        for (int slot = 0; slot < Entries; slot++) begin
          forward_o[port].data[8*byte_index+:8] = forward_o[port].data[8*byte_index+:8] |
              ({8{byte_select[slot]}} & data_q[slot][8*byte_index+:8]);
        end
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // stores reach this buffer already routed by thread, and only active, aborted and the epoch
  // matter here
  logic unused_inputs;
  assign unused_inputs = ^{store_i.thread, tx_state_i.draining, tx_state_i.depth};
  // verilator lint_on UNUSEDSIGNAL

  if (Entries != 2 ** SbIndexWidth) begin : g_size_check
    $error("the store buffer size must match the index width");
  end

`ifndef SYNTHESIS
  // occupied slots run from the head without a gap
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[head_q] || valid_q == '0);

  // pop and mark refer to live entries
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_q[head_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !tx_abort_i || !tx_q[head_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_i.valid |-> valid_q[mark_i.index]);

  // a store is taken only into a free slot or when it is dropped
  assert property (@(posedge clk_i) disable iff (!rst_ni) allocate |-> !full);

  // the abort leaves no open transactional entry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_abort_i |=> (valid_q & tx_q & ~committed_q) == '0);

  // committed entries are only seen outside a transaction
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(committed_o && tx_state_i.active));

  // device entries are never transactional
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_q & device_q & tx_q) == '0);
`endif

endmodule

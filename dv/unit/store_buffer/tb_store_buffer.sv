module tb_store_buffer;
  import ewh_pkg::*;

  localparam int unsigned Depth = 16;
  localparam int unsigned LoadPorts = 2;
  localparam int unsigned RandomCycles = 30000;

  typedef logic [PaddrWidth-5:0] chunk_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // stimulus
  logic store_valid;
  store_req_t store;
  tx_state_t tx_state;
  logic tx_commit;
  logic abort_plan;
  logic tx_abort;
  logic pop;
  sb_mark_t mark;
  logic [2:0] hold_valid;
  line_addr_t [2:0] hold_line;
  logic own_grant;
  line_addr_t own_grant_line;
  paddr_t [LoadPorts-1:0] forward_addr;

  // design outputs
  logic store_ready;
  sb_entry_t head;
  sb_entry_t lookup;
  forward_t [LoadPorts-1:0] forward;
  logic empty;
  logic [Depth-1:0] tx_waiting;
  logic tx_owned;
  logic committed;
  abort_req_t store_abort;

  // A device store of an active thread registers an abort, which lands in the next cycle
  // while the thread is active in its epoch.
  logic device_abort;

  assign device_abort = tx_state.active && store_abort.valid && store_abort.epoch == tx_state.epoch;
  assign tx_abort = tx_state.active && (abort_plan || device_abort);

  ewh_store_buffer u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .store_valid_i(store_valid),
      .store_ready_o(store_ready),
      .store_i(store),
      .tx_state_i(tx_state),
      .tx_commit_i(tx_commit),
      .tx_abort_i(tx_abort),
      .head_o(head),
      .pop_i(pop),
      .lookup_o(lookup),
      .mark_i(mark),
      .hold_valid_i(hold_valid),
      .hold_line_i(hold_line),
      .own_grant_i(own_grant),
      .own_grant_line_i(own_grant_line),
      .forward_addr_i(forward_addr),
      .forward_o(forward),
      .tx_waiting_o(tx_waiting),
      .empty_o(empty),
      .tx_owned_o(tx_owned),
      .committed_o(committed),
      .abort_o(store_abort)
  );

  // reference model, oldest entry first
  typedef struct {
    chunk_t chunk;
    logic [ChunkWidth-1:0] data;
    logic [ChunkBytes-1:0] mask;
    bit tx;
    bit committed;
    bit owned;
    bit requested;
    bit device;
  } entry_t;

  entry_t model[$];
  int mark_entry;
  int unsigned request_wait;
  bit retry_now;
  int unsigned cycles_out_of_reset;
  longint cycle;
  int unsigned errors;
  int unsigned scenario_errors;
  int unsigned passed;
  int unsigned failed;

  int unsigned seen_tx_merge;
  int unsigned seen_plain_merge;
  int unsigned seen_full;
  int unsigned seen_discard;
  int unsigned seen_device_abort;
  int unsigned seen_forward_layers;
  int unsigned seen_demote;
  int unsigned seen_grant;
  int unsigned seen_retry;
  int unsigned seen_hold;

  chunk_t chunk_pool[8];
  chunk_t device_pool[2];

  function automatic line_addr_t line_of_chunk(chunk_t chunk);
    return chunk[PaddrWidth-5:2];
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // lines with a lookup in flight are skipped
  function automatic bit held(chunk_t chunk);
    for (int k = 0; k < 3; k++) begin
      if (hold_valid[k] && hold_line[k] == line_of_chunk(chunk)) return 1;
    end
    return 0;
  endfunction

  function automatic int lookup_candidate();
    foreach (model[i]) begin
      if (!model[i].owned && !model[i].requested && !model[i].device && !model[i].committed) begin
        if (held(model[i].chunk)) continue;
        return i;
      end
    end
    return -1;
  endfunction

  function automatic bit masked_equal(logic [ChunkWidth-1:0] a, logic [ChunkWidth-1:0] b,
                                      logic [ChunkBytes-1:0] mask);
    for (int i = 0; i < ChunkBytes; i++) begin
      if (mask[i] && a[8*i+:8] != b[8*i+:8]) return 0;
    end
    return 1;
  endfunction

  task automatic check_entry(string name, sb_entry_t seen, int index);
    entry_t want;
    want = model[index];
    if (!seen.valid || seen.addr != {want.chunk, 4'h0} || seen.tx != want.tx ||
        (name == "head" && seen.mask != want.mask)) begin
      fail($sformatf(
           "%s %0b addr %h mask %h tx %0b, expected addr %h mask %h tx %0b",
           name,
           seen.valid,
           seen.addr,
           seen.mask,
           seen.tx,
           {
             want.chunk, 4'h0
           },
           want.mask,
           want.tx
           ));
    end
  endtask

  abort_req_t expect_abort_q = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_out_of_reset = 0;
      expect_abort_q = '0;
    end else begin
      bit fire;
      bit drop;
      bit tx;
      bit ready_expected;
      int candidate;
      int merge_into;
      int layers;

      cycle++;

      // readiness and the disallowed-access abort
      ready_expected = cycles_out_of_reset != 0 && (tx_state.aborted || model.size() < Depth);
      if (store_ready != ready_expected) fail($sformatf("store ready %0b", store_ready));
      fire = store_valid && store_ready;
      tx   = tx_state.active;
      if (store_abort != expect_abort_q) begin
        fail($sformatf("disallowed-access abort %p, expected %p", store_abort, expect_abort_q));
      end
      if (store_abort.valid) seen_device_abort++;
      expect_abort_q = '0;
      if (fire && store.device && tx_state.active) begin
        expect_abort_q.valid = 1'b1;
        expect_abort_q.cause = CauseDisallowed;
        expect_abort_q.line = line_of(store.addr);
        expect_abort_q.epoch = tx_state.epoch;
      end
      if (model.size() == Depth && store_valid && !tx_state.aborted) seen_full++;

      // head, lookup candidate and status
      if (model.size() == 0) begin
        if (head.valid) fail("head valid in an empty buffer");
      end else begin
        check_entry("head", head, 0);
        if (!masked_equal(
                head.data, model[0].data, model[0].mask
            ) || head.committed != model[0].committed || head.owned != model[0].owned ||
                head.device != model[0].device) begin
          fail("head data or flags");
        end
      end
      candidate = lookup_candidate();
      if (candidate < 0) begin
        if (lookup.valid) fail("lookup candidate where none is expected");
      end else begin
        check_entry("lookup", lookup, candidate);
      end
      if (empty != (model.size() == 0)) fail("empty");
      begin
        bit owned_all;
        bit any_committed;
        logic [Depth-1:0] waiting;
        owned_all = 1;
        any_committed = 0;
        waiting = '0;
        foreach (model[i]) begin
          if (model[i].tx && !model[i].committed && !model[i].owned) begin
            owned_all = 0;
            waiting[SbIndexWidth'(head.index + SbIndexWidth'(i))] = 1;
          end
          if (model[i].committed) any_committed = 1;
        end
        if (tx_owned != owned_all) fail("tx_owned");
        if (committed != any_committed) fail("committed");
        if (tx_waiting != waiting) fail("entries waiting for ownership");
      end

      // forwarding, youngest entry first per byte
      for (int port = 0; port < LoadPorts; port++) begin
        for (int b = 0; b < ChunkBytes; b++) begin
          bit hit;
          logic [7:0] value;
          hit = 0;
          value = '0;
          layers = 0;
          foreach (model[i]) begin
            if (model[i].chunk == forward_addr[port][PaddrWidth-1:4] && model[i].mask[b]) begin
              hit   = 1;
              value = model[i].data[8*b+:8];
              layers++;
            end
          end
          if (layers > 1) seen_forward_layers++;
          if (forward[port].hit[b] != hit || (hit && forward[port].data[8*b+:8] != value)) begin
            fail($sformatf(
                 "forward port %0d byte %0d hit %0b data %h, expected %0b %h",
                 port,
                 b,
                 forward[port].hit[b],
                 forward[port].data[8*b+:8],
                 hit,
                 value
                 ));
          end
        end
      end

      // same-cycle updates: marks and grants, commit, pop, abort, then the store
      drop = tx_state.aborted || (tx && (store.device || tx_abort));
      merge_into = -1;
      if (fire && !drop && !store.device && model.size() != 0) begin
        if (tx) begin
          for (int i = model.size() - 1; i >= 0; i--) begin
            if (model[i].chunk == store.addr[PaddrWidth-1:4]) begin
              if (i != 0 && model[i].tx && !model[i].committed && !model[i].device) begin
                merge_into = i;
              end
              break;
            end
          end
        end else begin
          int last;
          last = model.size() - 1;
          if (last != 0 && model[last].chunk == store.addr[PaddrWidth-1:4] && !model[last].tx &&
              !model[last].device) begin
            merge_into = last;
          end
        end
      end

      begin
        bit waiting;
        waiting = 0;
        foreach (model[i]) if (model[i].requested && !model[i].owned) waiting = 1;
        retry_now = request_wait == 127;
        if (own_grant || retry_now || !waiting) request_wait = 0;
        else request_wait++;
      end

      if (mark.valid) begin
        line_addr_t line;
        line = line_of_chunk(model[mark_entry].chunk);
        foreach (model[i]) begin
          if (line_of_chunk(model[i].chunk) == line) begin
            if (mark.owned || mark.requested) begin
              model[i].owned |= mark.owned;
              model[i].requested |= mark.requested;
            end else begin
              model[i].owned = 0;
              model[i].requested = 0;
              seen_demote++;
            end
          end
        end
      end
      // requested entries ask again after 127 cycles without a grant
      if (retry_now) begin
        seen_retry++;
        foreach (model[i]) model[i].requested = 0;
      end
      if (own_grant) begin
        foreach (model[i]) begin
          if (line_of_chunk(model[i].chunk) == own_grant_line) begin
            seen_grant++;
            model[i].requested = 0;
            if (!model[i].tx) model[i].owned = 1;
          end
        end
      end
      if (tx_commit) begin
        foreach (model[i]) if (model[i].tx) model[i].committed = 1;
      end

      if (merge_into >= 0) begin
        if (tx) seen_tx_merge++;
        else seen_plain_merge++;
        model[merge_into].mask |= store.mask;
        for (int b = 0; b < ChunkBytes; b++) begin
          if (store.mask[b]) model[merge_into].data[8*b+:8] = store.data[8*b+:8];
        end
      end

      if (pop) begin
        if (model.size() == 0) fail("pop of an empty buffer");
        else void'(model.pop_front());
      end
      if (tx_abort) begin
        int kept;
        kept = 0;
        foreach (model[i]) if (!(model[i].tx && !model[i].committed)) kept++;
        if (kept != model.size()) seen_discard++;
        model = model.find(item) with (!(item.tx && !item.committed));
      end

      if (fire && !drop && merge_into < 0) begin
        entry_t item;
        item.chunk = store.addr[PaddrWidth-1:4];
        item.data = store.data;
        item.mask = store.mask;
        item.tx = tx;
        item.committed = 0;
        item.owned = 0;
        item.requested = 0;
        item.device = store.device;
        model.push_back(item);
      end

      cycles_out_of_reset++;
    end
  end

  // transaction state as the manager drives it
  typedef enum {
    PhaseIdle,
    PhaseActive,
    PhaseAborted
  } phase_e;
  phase_e phase;
  epoch_t epoch;
  bit want_begin;

  int unsigned p_store;
  int unsigned p_device;
  int unsigned p_pop;
  int unsigned p_mark;
  int unsigned p_begin;
  int unsigned p_end;
  int unsigned p_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= PhaseIdle;
      epoch <= '0;
    end else if (tx_abort) begin
      phase <= PhaseAborted;
      epoch <= epoch + 1'b1;
    end else if (tx_commit) begin
      phase <= PhaseIdle;
    end
  end

  task automatic idle_inputs();
    store_valid = 0;
    store = '0;
    tx_commit = 0;
    abort_plan = 0;
    pop = 0;
    mark = '0;
    own_grant = 0;
    own_grant_line = '0;
    forward_addr = '0;
    hold_valid = '0;
    hold_line = '0;
  endtask

  task automatic random_inputs();
    int candidate;
    store_valid = $urandom_range(0, 99) < p_store;
    store.thread = 1'b0;
    store.device = $urandom_range(0, 99) < p_device;
    store.addr = store.device ?
        {device_pool[$urandom_range(0, 1)], 4'h0} : {chunk_pool[$urandom_range(0, 7)], 4'h0};
    store.data = {$urandom, $urandom, $urandom, $urandom};
    case ($urandom_range(
        0, 3
    ))
      0: store.mask = '1;
      1: store.mask = 16'h00ff << (8 * $urandom_range(0, 1));
      default: store.mask = 16'($urandom) | 16'h1;
    endcase

    // transaction commands take effect on the registered state
    tx_commit = 0;
    abort_plan = 0;
    tx_state.active = phase == PhaseActive;
    tx_state.aborted = phase == PhaseAborted;
    tx_state.draining = 0;
    tx_state.epoch = epoch;
    tx_state.depth = phase == PhaseActive ? 3'd1 : 3'd0;
    case (phase)
      PhaseIdle: begin
        // a BEGIN waits, with stores held back, until the buffer is empty
        if (!want_begin && $urandom_range(0, 99) < p_begin) want_begin = 1;
        if (want_begin) store_valid = 0;
        if (want_begin && model.size() == 0) begin
          want_begin = 0;
          tx_state.active = 1;
          tx_state.depth = 1;
          phase = PhaseActive;
        end
      end
      PhaseActive: begin
        if ($urandom_range(0, 99) < p_end) begin
          if ($urandom_range(0, 1) == 0 && tx_owned) tx_commit = 1;
          else abort_plan = 1;
        end
      end
      default: begin
        if ($urandom_range(0, 99) < 20) begin
          phase = PhaseIdle;
          tx_state.aborted = 0;
        end
      end
    endcase

    // the drain: write an owned head or a device head
    pop = model.size() != 0 && (model[0].owned || model[0].device) && $urandom_range(0, 99) < p_pop;
    // no commit point beside a registered abort
    if (tx_state.active && store_abort.valid && store_abort.epoch == tx_state.epoch) begin
      tx_commit = 0;
    end

    // the drain drops a transactional write in the abort cycle
    if (model.size() != 0 && model[0].tx && !model[0].committed &&
        (abort_plan || (tx_state.active && store_abort.valid && store_abort.epoch == tx_state.epoch))) begin
      pop = 0;
    end

    // marks from ownership lookups, and demotions of the head
    mark = '0;
    candidate = lookup_candidate();
    if (candidate >= 0 && $urandom_range(0, 99) < p_mark) begin
      mark.valid = 1;
      mark.index = lookup.index;
      mark_entry = candidate;
      case ($urandom_range(
          0, 3
      ))
        0: mark.requested = 1;
        1: begin
          mark.owned = 1;
          mark.requested = 1;
        end
        default: mark.owned = 1;
      endcase
    end else if (model.size() != 0 && model[0].owned && !model[0].committed && $urandom_range(
            0, 99
        ) < 5) begin
      mark.valid = 1;
      mark.index = head.index;
      mark_entry = 0;
    end

    own_grant = $urandom_range(0, 999) < p_grant;
    own_grant_line = line_of_chunk(chunk_pool[$urandom_range(0, 7)]);

    for (int port = 0; port < LoadPorts; port++) begin
      forward_addr[port] = {chunk_pool[$urandom_range(0, 7)], 4'($urandom)};
    end

    // lookups in flight, changed after the mark so that the mark saw the old ones
    for (int k = 0; k < 3; k++) begin
      hold_valid[k] = $urandom_range(0, 99) < 25;
      hold_line[k] = line_of_chunk(chunk_pool[$urandom_range(0, 7)]);
    end
    foreach (model[i]) if (held(model[i].chunk) && !model[i].owned && !model[i].requested) seen_hold++;
  endtask

  task automatic finish_scenario(string name);
    if (errors == scenario_errors) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
    scenario_errors = errors;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 0;
    idle_inputs();
    tx_state = '0;
    repeat (3) @(negedge clk);
    if (store_ready || !empty || head.valid || lookup.valid) fail("outputs in reset");
    model.delete();
    request_wait = 0;
    rst_n = 1;
  endtask

  initial begin
    // three lines, two of them with two chunks in the pool
    chunk_pool[0]  = chunk_t'(36'h1_2345_6780);
    chunk_pool[1]  = chunk_t'(36'h1_2345_6781);
    chunk_pool[2]  = chunk_t'(36'h1_2345_6782);
    chunk_pool[3]  = chunk_t'(36'h1_2345_6783);
    chunk_pool[4]  = chunk_t'(36'h0_0abc_0040);
    chunk_pool[5]  = chunk_t'(36'h0_0abc_0043);
    chunk_pool[6]  = chunk_t'(36'h7_ffff_fffc);
    chunk_pool[7]  = chunk_t'(36'h1_2345_6780);
    device_pool[0] = chunk_t'(36'hf_0000_0001);
    device_pool[1] = chunk_t'(36'hf_0000_0012);

    idle_inputs();
    tx_state = '0;
    cycle = 0;
    do_reset();

    for (int mix = 0; mix < 5; mix++) begin
      p_store = 30 + 15 * mix;
      p_device = (mix == 2) ? 20 : 3;
      p_pop = (mix == 4) ? 10 : 40;
      p_mark = 30;
      p_begin = (mix == 0) ? 0 : 3;
      p_end = (mix == 3) ? 30 : 5;
      p_grant = (mix == 4) ? 0 : 80;
      repeat (RandomCycles / 5) begin
        @(negedge clk);
        random_inputs();
      end
      @(negedge clk);
      idle_inputs();
      tx_state.active = 0;
      tx_state.aborted = 0;
      phase = PhaseIdle;
      finish_scenario($sformatf("random mix %0d", mix));
    end

    // reset with a full buffer, then a store in the first cycle it is taken
    p_store = 100;
    p_pop   = 0;
    repeat (40) begin
      @(negedge clk);
      random_inputs();
    end
    do_reset();
    @(negedge clk);
    store_valid = 1;
    store.addr  = {chunk_pool[0], 4'h0};
    store.mask  = '1;
    @(negedge clk);
    store_valid = 0;
    @(negedge clk);
    finish_scenario("reset");

    if (seen_tx_merge == 0 || seen_plain_merge == 0 || seen_full == 0 || seen_discard == 0 ||
        seen_device_abort == 0 || seen_forward_layers == 0 || seen_demote == 0 ||
        seen_grant == 0 || seen_retry == 0 || seen_hold == 0) begin
      failed++;
      $display("coverage hole");
    end else begin
      passed++;
    end
    $display(
        "covered: tx merge %0d plain merge %0d full %0d discard %0d device abort %0d layered forward %0d demote %0d grant %0d retry %0d hold %0d",
        seen_tx_merge, seen_plain_merge, seen_full, seen_discard, seen_device_abort,
        seen_forward_layers, seen_demote, seen_grant, seen_retry, seen_hold);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

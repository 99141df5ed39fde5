module tb_drain;
  import ewh_pkg::*;

  localparam int unsigned T = 2;
  localparam int unsigned Lines = 6;
  localparam int unsigned RandomCycles = 60000;

  typedef logic [PaddrWidth-5:0] chunk_t;
  typedef logic [7:0] byte_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // design under test: both store buffers and the drain
  logic [T-1:0] store_valid;
  store_req_t store;
  logic [T-1:0] store_ready;
  tx_state_t [T-1:0] tx_state;
  logic [T-1:0] tx_commit;
  logic [T-1:0] tx_abort;
  logic [T-1:0] release_pulse;
  sb_entry_t [T-1:0] sb_head;
  logic [T-1:0] sb_pop;
  sb_entry_t [T-1:0] sb_lookup;
  logic [T-1:0][SbEntries-1:0] sb_tx_waiting;
  sb_mark_t [T-1:0] sb_mark;
  logic [T-1:0][2:0] sb_hold_valid;
  line_addr_t [2:0] sb_hold_line;
  logic [T-1:0] own_grant;
  line_addr_t own_grant_line;
  forward_t [T-1:0][1:0] forward;
  logic [T-1:0] sb_empty;
  logic [T-1:0] sb_tx_owned;
  logic [T-1:0] sb_committed;
  abort_req_t [T-1:0] store_abort;

  ctrl_req_t ctrl_req;
  logic ctrl_gnt;
  logic ctrl_lookup;
  set_t ctrl_set;
  tag_t ctrl_tag;
  lookup_result_t ctrl_result;
  state_update_t ctrl_update;
  line_access_t access;
  logic [Macros-1:0][ChunkWidth-1:0] macro_rdata;
  chunk_meta_t [Macros-1:0] macro_rmeta;
  ecc_report_t drain_report;
  logic wb_push_valid;
  logic wb_push_ready;
  logic wb_push_room;
  logic wb_ready_last;
  wb_push_t wb_push;
  miss_req_t miss_req;
  logic miss_ack;
  line_addr_t sig_line;
  logic [T-1:0] sig_hit;
  abort_req_t [T-1:0] drain_abort;
  reserve_t [ReserveSources-1:0][T-1:0] reserve_in;
  reserve_t [T-1:0] reserve_out;

  // the drain's own kept lines come back to it, as at the top
  always_comb begin
    reserve_in = '0;
    reserve_in[ReserveDrain] = reserve_out;
  end
  refuse_query_t refuse_query;
  refuse_query_t refuse_release;
  logic refuse_allowed;
  logic refuse_take;
  logic refuse_tx;
  age_t [T-1:0] tx_age;
  logic thread0_older;

  // age order of the two threads as the age unit registers it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thread0_older <= 1'b1;
    end else begin
      thread0_older <= older_than(tx_age[0].timestamp, 0, tx_age[1].timestamp, 1);
    end
  end
  mode_cfg_t mode;
  logic device_req_valid;
  logic device_req_ready;
  fab_req_t device_req;
  logic device_dat_valid;
  logic device_dat_ready;
  fab_dat_out_t device_dat;
  logic device_ack_valid;
  logic [TxnIdWidth-1:0] device_ack_txn;

  for (genvar t = 0; t < T; t++) begin : g_buffer
    ewh_store_buffer u_store_buffer (
        .clk_i(clk),
        .rst_ni(rst_n),
        .store_valid_i(store_valid[t]),
        .store_ready_o(store_ready[t]),
        .store_i(store),
        .tx_state_i(tx_state[t]),
        .tx_commit_i(tx_commit[t]),
        .tx_abort_i(tx_abort[t]),
        .head_o(sb_head[t]),
        .pop_i(sb_pop[t]),
        .lookup_o(sb_lookup[t]),
        .mark_i(sb_mark[t]),
        .hold_valid_i(sb_hold_valid[t]),
        .hold_line_i(sb_hold_line),
        .own_grant_i(own_grant[t]),
        .own_grant_line_i(own_grant_line),
        .forward_addr_i('0),
        .forward_o(forward[t]),
        .tx_waiting_o(sb_tx_waiting[t]),
        .empty_o(sb_empty[t]),
        .tx_owned_o(sb_tx_owned[t]),
        .committed_o(sb_committed[t]),
        .abort_o(store_abort[t])
    );
  end

  ewh_drain u_drain (
      .clk_i(clk),
      .rst_ni(rst_n),
      .core_id_i(CoreId),
      .time_i(48'(cycle)),
      .sb_head_i(sb_head),
      .sb_pop_o(sb_pop),
      .sb_lookup_i(sb_lookup),
      .sb_tx_waiting_i(sb_tx_waiting),
      .sb_mark_o(sb_mark),
      .sb_hold_valid_o(sb_hold_valid),
      .sb_hold_line_o(sb_hold_line),
      .ctrl_req_o(ctrl_req),
      .ctrl_gnt_i(ctrl_gnt),
      .ctrl_lookup_o(ctrl_lookup),
      .ctrl_set_o(ctrl_set),
      .ctrl_tag_o(ctrl_tag),
      .ctrl_result_i(ctrl_result),
      .ctrl_update_o(ctrl_update),
      .access_o(access),
      .macro_rdata_i(macro_rdata),
      .macro_rmeta_i(macro_rmeta),
      .wb_push_valid_o(wb_push_valid),
      .wb_push_ready_i(wb_push_ready),
      .wb_push_room_i(wb_push_room),
      .wb_push_o(wb_push),
      .miss_req_o(miss_req),
      .miss_ack_i(miss_ack),
      .sig_query_line_o(sig_line),
      .sig_query_hit_i(sig_hit),
      .tx_state_i(tx_state),
      .tx_abort_i(tx_abort),
      .committing_i(tx_commit),
      .tx_age_i(tx_age),
      .thread0_older_i(thread0_older),
      .mode_i(mode),
      .abort_o(drain_abort),
      .reserve_i(reserve_in),
      .reserve_o(reserve_out),
      .refuse_query_o(refuse_query),
      .refuse_allowed_i(refuse_allowed),
      .refuse_take_o(refuse_take),
      .refuse_tx_o(refuse_tx),
      .refuse_release_o(refuse_release),
      .device_req_valid_o(device_req_valid),
      .device_req_ready_i(device_req_ready),
      .device_req_o(device_req),
      .device_dat_valid_o(device_dat_valid),
      .device_dat_ready_i(device_dat_ready),
      .device_dat_o(device_dat),
      .device_ack_valid_i(device_ack_valid),
      .device_ack_txn_i(device_ack_txn),
      .ecc_report_o(drain_report)
  );

  // environment state
  typedef enum {
    PhaseIdle,
    PhaseActive,
    PhaseAborted,
    PhaseDraining
  } phase_e;

  line_addr_t line_addr[Lines];
  bit present[Lines];
  way_t way_of[Lines];
  mesi_e state_of[Lines];
  bit read_bit[Lines][T];
  bit write_bit[Lines][T];
  bit signature[Lines][T];
  byte_t memory[Lines][64];
  logic [ChunkWidth-1:0] macro_data[Macros][256];

  // Test-side SECDED of a data word: payload bit i (bit 64 is the poison bit) has as its column
  // the i-th byte value of odd weight, counting weight 3 first and then by value. The codeword
  // is the payload followed by the check bits.
  typedef logic [DataCheckWidth-1:0] check_t;
  typedef logic [DataPayloadWidth-1:0] payload_t;
  typedef logic [DataCodeWidth-1:0] codeword_t;

  check_t code_column[DataPayloadWidth];

  // stored poison and flipped codeword bits of each word of each macro row; macro_data keeps
  // the data as written, so a poisoned word's bytes there are not the line's
  bit row_poison[Macros][256][WordsPerChunk];
  codeword_t row_flip[Macros][256][WordsPerChunk];
  bit memory_poison[Lines][WordsPerLine];
  bit ever_lost[Lines][WordsPerLine];
  // bytes whose data left with a way that lost all three tag copies, until a store writes them
  bit lost_byte[Lines][64];

  // the last read of each macro, for the write or push that uses it a cycle later
  logic [ChunkWidth-1:0] read_data[Macros];
  bit read_poison[Macros][WordsPerChunk];
  codeword_t read_flip[Macros][WordsPerChunk];

  ecc_report_t report_expect;
  int unsigned p_inject;
  // percent of control lookups answered with a tag error
  int unsigned p_tag_error;
  bit tag_error_draw;
  int unsigned seen_tag_error;
  // per mille of cycles in which a way loses all three tag copies
  int unsigned p_tag_lost;
  int unsigned seen_tag_lost;
  int unsigned seen_tag_lost_committed;
  int unsigned seen_committed_dropped;
  int unsigned seen_merge_corrected;
  int unsigned seen_merge_lost;
  int unsigned seen_merge_poison_kept;
  int unsigned seen_merge_poison_cleared;
  int unsigned seen_copy_corrected;
  int unsigned seen_copy_poison;
  int unsigned seen_lost_abort;
  int unsigned seen_poison_holder;

  phase_e phase[T];
  epoch_t epoch[T];
  logic [T-1:0] cause;
  logic [T-1:0] commit_plan;
  bit begin_plan[T];
  bit ack_plan[T];
  bit want_commit[T];
  bit want_begin[T];
  bit stop_stores;

  // expected memory: each thread owns chunks 2t and 2t+1 of every line
  byte_t expect_mem[Lines][64];
  typedef struct {
    int line;
    int chunk;
    logic [ChunkWidth-1:0] data;
    logic [ChunkBytes-1:0] mask;
  } spec_t;
  spec_t speculative[T][$];

  typedef struct {
    paddr_t addr;
    logic [ChunkWidth-1:0] data;
    logic [ChunkBytes-1:0] mask;
  } device_store_t;
  device_store_t device_expect[T][$];

  // MSHR model
  typedef struct {
    int line;
    thread_t thread;
    bit tx;
    epoch_t epoch;
    int delay;
  } entry_t;
  entry_t mshr[$];

  longint cycle;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;
  logic [2:0] grant_history;

  int unsigned seen_copy;
  int unsigned seen_miss_release;
  int unsigned seen_release_held;
  int unsigned seen_partial;
  int unsigned seen_full;
  int unsigned seen_conflict;
  int unsigned seen_stale;
  int unsigned seen_device;
  int unsigned seen_commit;
  int unsigned seen_abort;
  int unsigned seen_demote_path;
  int unsigned seen_retry_draining;
  int unsigned seen_withheld;
  int unsigned seen_refused;
  int unsigned seen_spent_plain;
  int unsigned seen_spent_tx;
  int unsigned seen_requester_older;
  int unsigned seen_release;
  int unsigned seen_hold;

  // ages: begin timestamps of both threads on core 9
  localparam core_id_t CoreId = 6'd9;
  timestamp_t stamp[T];

  function automatic bit older_than(timestamp_t a_time, int a_thread, timestamp_t b_time,
                                    int b_thread);
    longint signed difference;
    difference = longint'(a_time) - longint'(b_time);
    if (difference >= (longint'(1) << 47)) difference -= longint'(1) << 48;
    if (difference < -(longint'(1) << 47)) difference += longint'(1) << 48;
    if (difference != 0) return difference < 0;
    return a_thread < b_thread;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic int popcount(logic [31:0] value);
    int count;
    count = 0;
    for (int i = 0; i < 32; i++) count += int'(value[i]);
    return count;
  endfunction

  function automatic void build_code_columns();
    int next;
    next = 0;
    for (int weight = 3; weight <= int'(DataCheckWidth); weight += 2) begin
      for (int value = 0; value < 256; value++) begin
        if (popcount(32'(value)) == weight && next < int'(DataPayloadWidth)) begin
          code_column[next] = check_t'(value);
          next++;
        end
      end
    end
    if (next != int'(DataPayloadWidth)) $fatal(1, "too few columns for the data code");
  endfunction

  function automatic check_t encode_word(payload_t payload);
    check_t check;
    check = '0;
    for (int bit_index = 0; bit_index < int'(DataPayloadWidth); bit_index++) begin
      if (payload[bit_index]) check ^= code_column[bit_index];
    end
    return check;
  endfunction

  function automatic check_t syndrome_of(codeword_t flip);
    check_t syndrome;
    syndrome = '0;
    for (int code_bit = 0; code_bit < int'(DataCodeWidth); code_bit++) begin
      if (flip[code_bit]) begin
        if (code_bit < int'(DataPayloadWidth)) syndrome ^= code_column[code_bit];
        else syndrome ^= check_t'(1) << (code_bit - int'(DataPayloadWidth));
      end
    end
    return syndrome;
  endfunction

  function automatic ecc_report_t expected_report(int i, int word, codeword_t flip);
    ecc_report_t report;
    report = '0;
    report.valid = 1'b1;
    report.uncorrectable = popcount(32'(flip[31:0])) + popcount(32'(flip[63:32])) +
        popcount(32'(flip[DataCodeWidth-1:64])) == 2;
    report.set = set_of(line_addr[i]);
    report.way = way_of[i];
    report.word = WordIndexWidth'(word);
    report.syndrome = MaxCheckWidth'(syndrome_of(flip));
    report.line_known = 1'b1;
    report.line = line_addr[i];
    return report;
  endfunction

  function automatic int line_index(line_addr_t line);
    for (int i = 0; i < Lines; i++) if (line_addr[i] == line) return i;
    return -1;
  endfunction

  function automatic int find_way(set_t set, way_t way);
    for (int i = 0; i < Lines; i++) begin
      if (present[i] && set_of(line_addr[i]) == set && way_of[i] == way) return i;
    end
    return -1;
  endfunction

  function automatic logic [ChunkWidth-1:0] cache_chunk(int i, int chunk);
    return macro_data[{chunk[1:0], line_addr[i][1:0]}][row_of(set_of(line_addr[i]), way_of[i])];
  endfunction

  function automatic way_t free_way(int i);
    way_t way;
    bit   used;
    do begin
      way  = way_t'($urandom);
      used = 0;
      for (int j = 0; j < Lines; j++) begin
        if (j != i && present[j] && set_of(
                line_addr[j]
            ) == set_of(
                line_addr[i]
            ) && way_of[j] == way) begin
          used = 1;
        end
      end
    end while (used);
    return way;
  endfunction

  task automatic install(int i, mesi_e grant);
    if (!present[i]) way_of[i] = free_way(i);
    present[i]  = 1;
    state_of[i] = grant;
    for (int chunk = 0; chunk < 4; chunk++) begin
      logic [ChunkWidth-1:0] value;
      logic [3:0] macro;
      macro_row_t row;
      for (int b = 0; b < 16; b++) value[8*b+:8] = memory[i][16*chunk+b];
      macro = {chunk[1:0], line_addr[i][1:0]};
      row = row_of(set_of(line_addr[i]), way_of[i]);
      macro_data[macro][row] = value;
      for (int word = 0; word < int'(WordsPerChunk); word++) begin
        row_poison[macro][row][word] = memory_poison[i][2*chunk+word];
        row_flip[macro][row][word] = '0;
      end
    end
  endtask

  task automatic write_back(int i);
    for (int chunk = 0; chunk < 4; chunk++) begin
      logic [ChunkWidth-1:0] value;
      value = cache_chunk(i, chunk);
      for (int b = 0; b < 16; b++) memory[i][16*chunk+b] = value[8*b+:8];
      for (int word = 0; word < int'(WordsPerChunk); word++) begin
        memory_poison[i][2*chunk+word] = row_poison[{chunk[1:0], line_addr[i][1:0]}][row_of(
            set_of(line_addr[i]), way_of[i])][word];
      end
    end
  endtask

  // one stored error in a word of a valid line that holds none: a flipped bit, two flipped
  // bits, which lose the word, or a poisoned word
  task automatic inject_error();
    int i;
    int chunk;
    int word;
    logic [3:0] macro;
    macro_row_t row;
    int first;
    int second;
    i = $urandom_range(0, Lines - 1);
    chunk = $urandom_range(0, 3);
    word = $urandom_range(0, int'(WordsPerChunk) - 1);
    if (!present[i]) return;
    macro = {chunk[1:0], line_addr[i][1:0]};
    row = row_of(set_of(line_addr[i]), way_of[i]);
    if (row_poison[macro][row][word] || row_flip[macro][row][word] != '0) return;
    first = $urandom_range(0, int'(DataCodeWidth) - 1);
    do second = $urandom_range(0, int'(DataCodeWidth) - 1); while (second == first);
    case ($urandom_range(0, 3))
      0, 1: row_flip[macro][row][word][first] = 1'b1;
      2: begin
        row_flip[macro][row][word][first]  = 1'b1;
        row_flip[macro][row][word][second] = 1'b1;
        row_poison[macro][row][word] = 1'b1;
        ever_lost[i][2*chunk+word] = 1'b1;
      end
      default: begin
        row_poison[macro][row][word] = 1'b1;
        ever_lost[i][2*chunk+word] = 1'b1;
      end
    endcase
  endtask

  // a macro read: the stored codewords of both words with their flipped bits
  task automatic read_macro(logic [3:0] macro, macro_row_t row);
    logic [ChunkWidth-1:0] data;
    chunk_meta_t meta;
    for (int word = 0; word < int'(WordsPerChunk); word++) begin
      payload_t payload;
      codeword_t codeword;
      payload = {row_poison[macro][row][word], macro_data[macro][row][WordWidth*word+:WordWidth]};
      codeword = {encode_word(payload), payload} ^ row_flip[macro][row][word];
      data[WordWidth*word+:WordWidth] = codeword[WordWidth-1:0];
      meta[word].poison = codeword[WordWidth];
      meta[word].check = codeword[DataCodeWidth-1:DataPayloadWidth];
      read_poison[macro][word] = row_poison[macro][row][word];
      read_flip[macro][word] = row_flip[macro][row][word];
    end
    read_data[macro] = macro_data[macro][row];
    macro_rdata[macro] <= data;
    macro_rmeta[macro] <= meta;
  endtask

  // tag and signature lookups on the live state in the decision cycle; set and line come from the
  // cycle before
  set_t set_c1;
  line_addr_t sig_line_c1;
  always @(posedge clk) set_c1 <= ctrl_set;
  always @(posedge clk) sig_line_c1 <= sig_line;

  // The inputs of the design come from copies of the model state that the model's clock
  // block updates with nonblocking assignments. The block changes the model itself with
  // blocking assignments at the edge, and an input computed from those would race with the
  // flops of the design that sample it at the same edge.
  phase_e phase_drive[T];
  epoch_t epoch_drive[T];
  timestamp_t stamp_drive[T];
  bit present_drive[Lines];
  way_t way_drive[Lines];
  mesi_e state_drive[Lines];
  bit read_drive[Lines][T];
  bit write_drive[Lines][T];
  bit signature_drive[Lines][T];
  bit mshr_drive[Lines];
  thread_t mshr_thread_drive[Lines];
  bit mshr_tx_drive[Lines];

  task automatic update_drive();
    bit busy[Lines];
    thread_t owner[Lines];
    bit tx[Lines];
    for (int i = 0; i < Lines; i++) begin
      busy[i] = 0;
      owner[i] = '0;
      tx[i] = 0;
    end
    // the entries of one line share thread and kind
    foreach (mshr[k]) begin
      busy[mshr[k].line] = 1;
      owner[mshr[k].line] = mshr[k].thread;
      tx[mshr[k].line] = mshr[k].tx;
    end
    phase_drive <= phase;
    epoch_drive <= epoch;
    stamp_drive <= stamp;
    present_drive <= present;
    way_drive <= way_of;
    state_drive <= state_of;
    read_drive <= read_bit;
    write_drive <= write_bit;
    signature_drive <= signature;
    mshr_drive <= busy;
    mshr_thread_drive <= owner;
    mshr_tx_drive <= tx;
  endtask

  // no draw while the rate is zero, so the other runs keep their random sequence
  always @(posedge clk)
    tag_error_draw <= rst_n && (p_tag_error != 0) && ($urandom_range(0, 99) < p_tag_error);

  always_comb begin
    int i;
    ctrl_result = '0;
    ctrl_result.tag_error = tag_error_draw;
    i = line_index({ctrl_tag, set_c1});
    if (i >= 0 && present_drive[i]) begin
      ctrl_result.hit   = 1;
      ctrl_result.way   = way_drive[i];
      ctrl_result.state = state_drive[i];
      for (int t = 0; t < T; t++) begin
        ctrl_result.read[t]  = read_drive[i][t];
        ctrl_result.write[t] = write_drive[i][t];
      end
    end
    sig_hit = '0;
    i = line_index(sig_line_c1);
    if (i >= 0) for (int t = 0; t < T; t++) sig_hit[t] = signature_drive[i][t];
  end

  // ownership requests: join an entry of the same thread and kind, else one entry per line
  logic ack_roll;
  always_comb begin
    int i;
    miss_ack = 0;
    i = line_index(line_of(miss_req.addr));
    if (miss_req.valid && ack_roll && i >= 0) begin
      miss_ack = !mshr_drive[i] ||
          (mshr_thread_drive[i] == miss_req.thread && mshr_tx_drive[i] == miss_req.tx);
    end
  end

  // The drain and store buffer register their causes, which abort in the next cycle while the
  // thread is active in their epoch. The planned causes stand for those of other units.
  always_comb begin
    for (int t = 0; t < T; t++) begin
      tx_age[t].timestamp = stamp_drive[t];
      tx_age[t].core = CoreId;
      tx_age[t].thread = thread_t'(t);
      tx_state[t].active = phase_drive[t] == PhaseActive;
      tx_state[t].aborted = phase_drive[t] == PhaseAborted;
      tx_state[t].draining = phase_drive[t] == PhaseDraining;
      tx_state[t].epoch = epoch_drive[t];
      tx_state[t].depth = phase_drive[t] == PhaseActive ? 3'd1 : 3'd0;
      tx_abort[t] = tx_state[t].active &&
          (cause[t] || (drain_abort[t].valid && drain_abort[t].epoch == epoch_drive[t]) ||
           (store_abort[t].valid && store_abort[t].epoch == epoch_drive[t]));
      tx_commit[t] = commit_plan[t] && !tx_abort[t];
      release_pulse[t] = phase_drive[t] == PhaseDraining && !sb_committed[t];
    end
  end

  // other agents of the control port act only in cycles with no drain decision or merge write
  typedef enum {
    EventNone,
    EventInstall,
    EventSnoopUnique,
    EventSnoopShared,
    EventEvict,
    EventLoad,
    EventReadShared,
    EventSpill,
    EventTagLost
  } event_e;
  event_e event_kind;
  int event_line;
  thread_t event_thread;
  int install_entry;
  bit grant_next;
  bit grant_late;
  thread_t grant_thread;
  line_addr_t grant_line;
  bit grant_pending;
  thread_t grant_pending_thread;
  line_addr_t grant_pending_line;

  // device side
  int device_pending[T];
  bit device_req_seen[T];
  bit device_dat_seen[T];

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_history <= '0;
      expect_abort_q = '0;
      for (int h = 0; h < T; h++) kept_valid[h] = 0;
    end else begin
      cycle++;
      grant_history <= {grant_history[1:0], ctrl_req.valid && ctrl_gnt};
      check_decision();
      check_committed_pops();

      // the drain reports the error of the write or push of the cycle before
      if (drain_report != report_expect) begin
        fail($sformatf("drain error report %p, expected %p", drain_report, report_expect));
      end
      report_expect = '0;

      // store acceptance and the expected memory
      for (int t = 0; t < T; t++) begin
        if (store_valid[t] && store_ready[t]) begin
          bit tx;
          bit drop;
          tx   = phase[t] == PhaseActive;
          drop = phase[t] == PhaseAborted || (tx && (store.device || tx_abort[t]));
          if (!drop) begin
            if (store.device) begin
              device_expect[t].push_back('{store.addr, store.data, store.mask});
            end else begin
              spec_t item;
              item.line  = line_index(line_of(store.addr));
              item.chunk = store.addr[5:4];
              item.data  = store.data;
              item.mask  = store.mask;
              if (tx) begin
                speculative[t].push_back(item);
              end else begin
                for (int b = 0; b < 16; b++) begin
                  if (item.mask[b]) expect_mem[item.line][16*item.chunk+b] = item.data[8*b+:8];
                end
              end
            end
          end
        end
      end

      // drain decision
      if (ctrl_update.valid) begin
        int i;
        i = find_way(ctrl_update.set, ctrl_update.way);
        if (i < 0) begin
          fail("state update of an absent line");
        end else begin
          if (ctrl_update.state_write) state_of[i] = ctrl_update.state;
          for (int t = 0; t < T; t++) begin
            if (ctrl_update.write_set[t] && phase[t] != PhaseActive) begin
              fail($sformatf("W bit of thread %0d set outside its transaction", t));
            end
          end
          for (int t = 0; t < T; t++) if (ctrl_update.write_set[t]) write_bit[i][t] = 1;
          if (ctrl_update.state_write && ctrl_update.state == MesiE) seen_copy++;
        end
      end
      c3_holders = c2_holders;
      c2_holders = '0;
      if (u_drain.c2_q.valid) begin
        int i;
        i = line_index(line_of({u_drain.c2_q.chunk, 4'h0}));
        if (i >= 0 && present[i]) begin
          for (int h = 0; h < T; h++) c2_holders[h] = read_bit[i][h] || write_bit[i][h];
        end
      end
      // a WriteClean push uses the room promised in the cycle before
      if (wb_push_valid) begin
        int i;
        i = line_index(wb_push.line);
        if (!wb_ready_last || !wb_push.write_clean || i < 0) begin
          fail("write-back push");
        end else begin
          begin
            bit lost;
            bit poisoned;
            lost = 0;
            poisoned = 0;
            for (int word = 0; word < WordsPerLine; word++) begin
              if ($countones(read_flip[{2'(word / 2), line_addr[i][1:0]}][word % 2]) == 2) lost = 1;
              if (read_poison[{2'(word / 2), line_addr[i][1:0]}][word % 2]) poisoned = 1;
            end
            expect_lost(i, lost, poisoned);
          end
          // every word corrected, a lost or poisoned word sent poisoned
          for (int word = WordsPerLine - 1; word >= 0; word--) begin
            logic [3:0] macro;
            int lane;
            macro = {2'(word / 2), line_addr[i][1:0]};
            lane = word % 2;
            if (wb_push.poison[word] != read_poison[macro][lane]) begin
              fail($sformatf("WriteClean poison of word %0d is %0d", word, wb_push.poison[word]));
            end
            if (read_poison[macro][lane]) seen_copy_poison++;
            if (read_flip[macro][lane] != '0) begin
              report_expect = expected_report(i, word, read_flip[macro][lane]);
              if (!read_poison[macro][lane]) seen_copy_corrected++;
            end
            memory_poison[i][word] = wb_push.poison[word];
          end
          for (int b = 0; b < 64; b++) begin
            if (!read_poison[{2'(b / 16), line_addr[i][1:0]}][(b / 8) % 2] &&
                wb_push.data[8*b+:8] != 8'(cache_chunk(i, b / 16) >> (8 * (b % 16)))) begin
              fail("WriteClean data differs from the line");
              break;
            end
          end
          for (int b = 0; b < 64; b++) memory[i][b] = wb_push.data[8*b+:8];
        end
      end
      wb_ready_last = wb_push_room;

      // data macros
      if (access.valid) begin
        for (int bank = 0; bank < 4; bank++) begin
          if (access.banks[bank]) begin
            logic [3:0] macro;
            macro = {bank[1:0], access.set_low};
            if (access.write) begin
              int i;
              i = find_way({access.row[7:3], access.set_low}, access.row[2:0]);
              if (i < 0 || state_of[i] != MesiM) begin
                fail("data write to a line not in M");
              end else begin
                // only the aborting thread's own write can meet its W bit, and it must be dropped
                for (int t = 0; t < T; t++) begin
                  if (tx_abort[t] && write_bit[i][t]) fail("data write in the abort cycle");
                end
                // the write carries the head store of the thread that owns the chunk
                if (!sb_head[bank/2].valid || line_of(sb_head[bank/2].addr) != line_addr[i] ||
                    sb_head[bank/2].addr[5:4] != 2'(bank)) begin
                  fail("data write that is not the head store of its thread");
                end
                for (int b = 0; b < ChunkBytes; b++) begin
                  if (sb_head[bank/2].mask[b] &&
                      access.data[bank][8*b+:8] != sb_head[bank/2].data[8*b+:8]) begin
                    fail("data write with other bytes than the head store");
                  end
                end
                check_write_code(i, bank, macro);
                if (u_drain.late_access.valid) begin
                  expect_lost(i, $countones(read_flip[macro][0]) == 2 ||
                              $countones(read_flip[macro][1]) == 2,
                              read_poison[macro][0] || read_poison[macro][1]);
                end
              end
              // a transactional store counts from its commit
              if (i >= 0 && !sb_head[bank/2].tx) begin
                for (int b = 0; b < ChunkBytes; b++) begin
                  if (sb_head[bank/2].mask[b]) lost_byte[i][16*bank+b] = 0;
                end
              end
              macro_data[macro][access.row] = access.data[bank];
              for (int word = 0; word < int'(WordsPerChunk); word++) begin
                row_poison[macro][access.row][word] = access.meta[bank][word].poison;
                row_flip[macro][access.row][word] = '0;
              end
            end else begin
              read_macro(macro, access.row);
            end
          end
        end
        if (access.write) begin
          if (u_drain.late_access.valid) seen_partial++;
          else seen_full++;
        end
      end
      if (miss_req.valid && miss_ack) begin
        int i;
        bit joined;
        i = line_index(line_of(miss_req.addr));
        joined = 0;
        foreach (mshr[k]) if (mshr[k].line == i) joined = 1;
        if (!joined)
          mshr.push_back('{i, miss_req.thread, miss_req.tx, miss_req.epoch, $urandom_range(3, 30)});
      end

      // the other agent of this cycle
      case (event_kind)
        EventInstall: begin
          entry_t entry;
          int i;
          bit live;
          thread_t other;
          entry = mshr[install_entry];
          mshr.delete(install_entry);
          i = entry.line;
          other = ~entry.thread;
          if (present[i] && state_of[i] == MesiM) fail("ReadUnique install over a dirty line");
          install(i, MesiE);
          live = entry.tx && phase[entry.thread] == PhaseActive &&
              epoch[entry.thread] == entry.epoch && !tx_abort[entry.thread];
          if (live && !((read_bit[i][other] || write_bit[i][other] || signature[i][other]) &&
                        phase[other] == PhaseDraining)) begin
            write_bit[i][entry.thread] = 1;
          end
        end
        EventSnoopUnique, EventSnoopShared: begin
          bit retry;
          bit holder_lost;
          int i;
          i = event_line;
          retry = 0;
          holder_lost = 0;
          for (int t = 0; t < T; t++) begin
            bit meets;
            meets = write_bit[i][t] ||
                (event_kind == EventSnoopUnique && (read_bit[i][t] || signature[i][t]));
            if (meets && phase[t] == PhaseDraining && write_bit[i][t]) retry = 1;
          end
          if (retry) seen_retry_draining++;
          if (!retry) begin
            for (int t = 0; t < T; t++) if (write_bit[i][t] && tx_abort[t]) holder_lost = 1;
            if (!holder_lost && state_of[i] == MesiM) write_back(i);
            if (event_kind == EventSnoopUnique || holder_lost) present[i] = 0;
            else state_of[i] = MesiS;
          end
        end
        EventEvict: begin
          if (state_of[event_line] == MesiM) write_back(event_line);
          present[event_line] = 0;
        end
        EventLoad: begin
          if (!write_bit[event_line][~event_thread] && !kept_from(event_thread, event_line))
            read_bit[event_line][event_thread] = 1;
        end
        EventReadShared: install(event_line, MesiS);
        EventSpill: if (!kept_from(event_thread, event_line)) signature[event_line][event_thread] = 1;
        EventTagLost: begin
          bit committed_w;
          // The way is invalidated and nothing is written back. Dirty data and the committed
          // stores still to be written to the line are lost.
          committed_w = 0;
          for (int t = 0; t < T; t++) begin
            if (write_bit[event_line][t] && phase[t] == PhaseDraining) committed_w = 1;
          end
          if (state_of[event_line] == MesiM || committed_w) begin
            for (int b = 0; b < 64; b++) lost_byte[event_line][b] = 1;
          end
          if (committed_w) seen_tag_lost_committed++;
          present[event_line] = 0;
          seen_tag_lost++;
        end
        default: ;
      endcase

      // flash clears and transaction state
      for (int t = 0; t < T; t++) begin
        if (tx_abort[t]) begin
          seen_abort++;
          for (int i = 0; i < Lines; i++) begin
            if (write_bit[i][t]) present[i] = 0;
            write_bit[i][t] = 0;
            read_bit[i][t]  = 0;
            signature[i][t] = 0;
          end
          speculative[t].delete();
          phase[t] = PhaseAborted;
          epoch[t]++;
        end else if (tx_commit[t]) begin
          seen_commit++;
          for (int i = 0; i < Lines; i++) begin
            read_bit[i][t]  = 0;
            signature[i][t] = 0;
          end
          foreach (speculative[t][k]) begin
            for (int b = 0; b < 16; b++) begin
              if (speculative[t][k].mask[b]) begin
                expect_mem[speculative[t][k].line][16*speculative[t][k].chunk+b] =
                    speculative[t][k].data[8*b+:8];
                lost_byte[speculative[t][k].line][16*speculative[t][k].chunk+b] = 0;
              end
            end
          end
          speculative[t].delete();
          phase[t] = PhaseDraining;
        end else if (release_pulse[t]) begin
          for (int i = 0; i < Lines; i++) write_bit[i][t] = 0;
          phase[t] = PhaseIdle;
        end else if (begin_plan[t] && phase[t] == PhaseIdle && sb_empty[t]) begin
          phase[t] = PhaseActive;
          stamp[t] = 48'(cycle) - 48'($urandom_range(0, 40));
        end else if (ack_plan[t] && phase[t] == PhaseAborted) begin
          phase[t] = PhaseIdle;
        end
        for (int i = 0; i < Lines; i++) begin
          if (!present[i]) begin
            read_bit[i][t]  = 0;
            write_bit[i][t] = 0;
          end
        end
        if (drain_abort[t].valid) seen_conflict++;
      end
      for (int i = 0; i < Lines; i++) begin
        if (present[i] && write_bit[i][0] && write_bit[i][1]) fail("W of both threads on a line");
      end

      // device writes
      for (int t = 0; t < T; t++) begin
        if (device_req_valid && device_req_ready && device_req.txn == TxnIdWidth'(24 + t)) begin
          device_req_seen[t] = 1;
          if (device_expect[t].size() == 0 || device_req.op != ReqWriteDevice ||
              device_req.addr != device_expect[t][0].addr) begin
            fail("device request");
          end
        end
        if (device_dat_valid && device_dat_ready && device_dat.id == 8'(24 + t)) begin
          logic [BeatWidth-1:0] data;
          logic [BeatBytes-1:0] mask;
          device_dat_seen[t] = 1;
          if (device_expect[t].size() == 0) begin
            fail("device data without a store");
          end else begin
            data = '0;
            mask = '0;
            if (device_expect[t][0].addr[4]) begin
              data[255:128] = device_expect[t][0].data;
              mask[31:16]   = device_expect[t][0].mask;
            end else begin
              data[127:0] = device_expect[t][0].data;
              mask[15:0]  = device_expect[t][0].mask;
            end
            if (device_dat.beat != device_expect[t][0].addr[5] || device_dat.mask != mask ||
                device_dat.snoop || device_dat.data != data) begin
              fail("device data beat");
            end
          end
        end
        if (device_req_seen[t] && device_dat_seen[t] && device_pending[t] == 0) begin
          device_pending[t] = $urandom_range(1, 12);
        end
        if (device_ack_valid && device_ack_txn == TxnIdWidth'(24 + t)) begin
          void'(device_expect[t].pop_front());
          seen_device++;
          device_req_seen[t] = 0;
          device_dat_seen[t] = 0;
          device_pending[t]  = 0;
        end else if (device_pending[t] > 1) begin
          device_pending[t]--;
        end
      end
      foreach (mshr[k]) if (mshr[k].delay > 0) mshr[k].delay--;
      if (event_kind == EventInstall && !grant_next) seen_withheld++;
      if (ctrl_req.valid && ctrl_gnt && ctrl_req.tag_port == 0) fail("drain request without tag");
    end
    update_drive();
  end

  // The written row is encoded clean. A word the store covers is unpoisoned, and a merge keeps
  // the corrected bytes of the rest and the poison of the word as read.
  task automatic check_write_code(int i, int bank, logic [3:0] macro);
    bit merge;
    merge = u_drain.late_access.valid;
    for (int lane = WordsPerChunk - 1; lane >= 0; lane--) begin
      logic [WordWidth-1:0] data;
      bit covered;
      bit poison;
      data = access.data[bank][WordWidth*lane+:WordWidth];
      covered = sb_head[bank/2].mask[8*lane+:8] == '1;
      poison = covered ? 1'b0 : read_poison[macro][lane];
      if (!merge && !covered) fail("full write of a chunk the store does not cover");
      if (access.meta[bank][lane].poison != poison) begin
        fail($sformatf("word %0d written with poison %0d, expected %0d", 2 * bank + lane,
                       access.meta[bank][lane].poison, poison));
      end
      if (access.meta[bank][lane].check != encode_word({access.meta[bank][lane].poison, data})) begin
        fail($sformatf("word %0d written with check bits %h", 2 * bank + lane,
                       access.meta[bank][lane].check));
      end
      if (merge && !read_poison[macro][lane]) begin
        for (int b = 0; b < 8; b++) begin
          if (!sb_head[bank/2].mask[8*lane+b] &&
              data[8*b+:8] != read_data[macro][WordWidth*lane+8*b+:8]) begin
            fail($sformatf("merge of word %0d lost a corrected byte", 2 * bank + lane));
          end
        end
      end
      if (merge) begin
        if (read_flip[macro][lane] != '0) begin
          report_expect = expected_report(i, 2 * bank + lane, read_flip[macro][lane]);
          if (!read_poison[macro][lane]) seen_merge_corrected++;
        end
        if (read_poison[macro][lane] && covered) seen_merge_poison_cleared++;
        if (read_poison[macro][lane] && !covered) seen_merge_poison_kept++;
        if (read_poison[macro][lane] && read_flip[macro][lane] != '0) seen_merge_lost++;
      end
    end
  endtask

  // A way loses its tags at a rate of p_tag_lost per mille, and forty times as often while a
  // draining thread holds W on a line, because the committed stores drain within a few cycles.
  function automatic bit tag_lost_draw();
    int count;
    count = 0;
    for (int i = 0; i < Lines; i++) begin
      for (int k = 0; k < T; k++) begin
        if (present[i] && write_bit[i][k] && phase[k] == PhaseDraining) begin
          count++;
          if ($urandom_range(1, count) == 1) event_line = i;
        end
      end
    end
    if (count != 0) return $urandom_range(0, 999) < 40 * p_tag_lost;
    event_line = $urandom_range(0, Lines - 1);
    return present[event_line] && $urandom_range(0, 999) < p_tag_lost;
  endfunction

  // stimulus for the next cycle
  int unsigned p_store;
  int unsigned p_device;
  int unsigned p_event;
  int unsigned p_begin;
  int unsigned p_abort;
  int unsigned p_grant;
  int unsigned p_allowed;
  int unsigned p_room = 80;
  int unsigned p_commit = 6;

  // a store and an event of the directed case, taken at the next free slot
  bit planned_store_valid = 0;
  store_req_t planned_store;
  event_e planned_event = EventNone;
  int planned_line;

  always @(negedge clk) begin
    if (rst_n) begin
      int pick;
      int t;
      ctrl_gnt = $urandom_range(0, 99) < p_grant;
      ack_roll = $urandom_range(0, 99) < 70;
      wb_push_room = $urandom_range(0, 99) < p_room;
      wb_push_ready = 1;
      refuse_allowed = $urandom_range(0, 99) < p_allowed;
      device_req_ready = $urandom_range(0, 99) < 60;
      device_dat_ready = $urandom_range(0, 99) < 60;
      device_ack_valid = 0;
      if ($urandom_range(0, 999) < p_inject) inject_error();
      for (int k = 0; k < T; k++) begin
        if (device_pending[k] == 1 && !device_ack_valid) begin
          device_ack_valid = 1;
          device_ack_txn   = TxnIdWidth'(24 + k);
        end
      end

      // commands of each thread
      for (int k = 0; k < T; k++) begin
        cause[k] = 0;
        commit_plan[k] = 0;
        begin_plan[k] = 0;
        ack_plan[k] = 0;
        case (phase[k])
          PhaseIdle: begin
            // stores of a thread that wants to begin are held back until its buffer is empty
            if (!want_begin[k] && $urandom_range(0, 99) < p_begin) want_begin[k] = 1;
            begin_plan[k] = !stop_stores && want_begin[k] && sb_empty[k];
          end
          PhaseActive: begin
            if (!want_commit[k] && $urandom_range(0, 99) < p_commit) want_commit[k] = 1;
            if (stop_stores) want_commit[k] = 1;
            cause[k] = $urandom_range(0, 999) < p_abort;
            commit_plan[k] = want_commit[k] && sb_tx_owned[k];
          end
          PhaseAborted: ack_plan[k] = $urandom_range(0, 99) < 30;
          default: ;
        endcase
        if (phase[k] != PhaseActive) want_commit[k] = 0;
        if (phase[k] != PhaseIdle || stop_stores) want_begin[k] = 0;
      end

      // one store of one thread; none while a command of that thread is in progress
      store_valid = '0;
      t = $urandom_range(0, 1);
      if (!stop_stores && store_ready[t] && !want_begin[t] && !commit_plan[t] && $urandom_range(
              0, 99
          ) < p_store) begin
        int line;
        store_valid[t] = 1;
        store.thread = thread_t'(t);
        store.device = phase[t] != PhaseActive ? $urandom_range(0, 99) < p_device :
            $urandom_range(0, 999) < 3;
        line = $urandom_range(0, Lines - 1);
        if (store.device) begin
          store.addr = {34'h3_ffff_fff0 + 34'(t), 2'($urandom_range(0, 3)), 4'h0};
        end else begin
          store.addr = {line_addr[line], 1'(t), 1'($urandom), 4'h0};
        end
        store.data = {$urandom, $urandom, $urandom, $urandom};
        case ($urandom_range(0, 5))
          0, 1: store.mask = '1;
          2: store.mask = $urandom_range(0, 1) ? 16'h00ff : 16'hff00;
          default: store.mask = 16'($urandom) | 16'h1;
        endcase
      end
      if (planned_store_valid && store_valid == '0 && store_ready[planned_store.thread]) begin
        store_valid[planned_store.thread] = 1;
        store = planned_store;
        planned_store_valid = 0;
      end

      // at most one other agent on the control port
      event_kind = EventNone;
      install_entry = -1;
      if (!grant_history[1] && !grant_history[2]) begin
        foreach (mshr[k]) begin
          if (install_entry < 0 && mshr[k].delay == 0) install_entry = k;
        end
        if (install_entry >= 0) begin
          thread_t owner;
          int i;
          event_kind = EventInstall;
          owner = mshr[install_entry].thread;
          i = mshr[install_entry].line;
          // like the fill path: a transactional target is granted only with its W bit, and the
          // grant may come a cycle after the install
          grant_next = !mshr[install_entry].tx ||
              (phase[owner] == PhaseActive && epoch[owner] == mshr[install_entry].epoch &&
               !(((present[i] && (read_bit[i][~owner] || write_bit[i][~owner])) ||
                  signature[i][~owner]) && phase[~owner] == PhaseDraining));
          grant_thread = owner;
          grant_line = line_addr[i];
          grant_late = $urandom_range(0, 1);
        end else if (p_tag_lost != 0 && tag_lost_draw()) begin
          event_kind = EventTagLost;
        end else if (planned_event != EventNone) begin
          event_kind = planned_event;
          event_line = planned_line;
          planned_event = EventNone;
        end else if ($urandom_range(0, 99) < p_event) begin
          event_line = $urandom_range(0, Lines - 1);
          event_thread = thread_t'($urandom_range(0, 1));
          pick = $urandom_range(0, 9);
          if (!present[event_line]) begin
            bit busy;
            busy = 0;
            foreach (mshr[k]) if (mshr[k].line == event_line) busy = 1;
            if (pick < 3 && !busy) event_kind = EventReadShared;
            else if (pick < 5 && phase[event_thread] == PhaseActive) event_kind = EventSpill;
          end else if (pick < 2) begin
            event_kind = EventSnoopUnique;
          end else if (pick < 3) begin
            event_kind = EventSnoopShared;
          end else if (pick < 5) begin
            if (!write_bit[event_line][0] && !write_bit[event_line][1]) event_kind = EventEvict;
          end else if (pick < 8) begin
            if (phase[event_thread] == PhaseActive) event_kind = EventLoad;
          end else if (phase[event_thread] == PhaseActive) begin
            event_kind = EventSpill;
          end
        end
      end
      own_grant = '0;
      if (grant_pending) begin
        own_grant[grant_pending_thread] = 1;
        own_grant_line = grant_pending_line;
        grant_pending = 0;
      end
      if (event_kind == EventInstall && grant_next) begin
        if (grant_late) begin
          grant_pending = 1;
          grant_pending_thread = grant_thread;
          grant_pending_line = grant_line;
        end else if (own_grant == '0) begin
          own_grant[grant_thread] = 1;
          own_grant_line = grant_line;
        end else begin
          grant_pending = 1;
          grant_pending_thread = grant_thread;
          grant_pending_line = grant_line;
        end
      end

      // conflicts that the other agents raise in this cycle, requester wins
      case (event_kind)
        EventInstall: begin
          thread_t owner;
          thread_t other;
          int i;
          owner = mshr[install_entry].thread;
          other = ~owner;
          i = mshr[install_entry].line;
          if (mshr[install_entry].tx && phase[owner] == PhaseActive &&
              epoch[owner] == mshr[install_entry].epoch &&
              ((present[i] && (read_bit[i][other] || write_bit[i][other])) ||
               signature[i][other]) && phase[other] == PhaseActive) begin
            cause[other] = 1;
          end
        end
        EventSnoopUnique, EventSnoopShared: begin
          bit retry;
          retry = 0;
          for (int k = 0; k < T; k++) begin
            if (write_bit[event_line][k] && phase[k] == PhaseDraining) retry = 1;
          end
          for (int k = 0; k < T; k++) begin
            if (!retry && phase[k] == PhaseActive &&
                (write_bit[event_line][k] ||
                 (event_kind == EventSnoopUnique &&
                  (read_bit[event_line][k] || signature[event_line][k])))) begin
              cause[k] = 1;
            end
          end
        end
        EventEvict: begin
          for (int k = 0; k < T; k++) begin
            if (read_bit[event_line][k] && phase[k] == PhaseActive) cause[k] = 1;
          end
        end
        EventLoad: begin
          if (write_bit[event_line][~event_thread] && phase[~event_thread] == PhaseActive) begin
            cause[~event_thread] = 1;
          end
        end
        EventTagLost: begin
          for (int k = 0; k < T; k++) begin
            if ((read_bit[event_line][k] || write_bit[event_line][k]) &&
                phase[k] == PhaseActive) begin
              cause[k] = 1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // conflict decision of the operation in C2, from the model's state and the policy
  abort_req_t [T-1:0] expect_abort_q = '0;

  // the C2 operation of the previous cycle, now in C3 with its miss request and release
  // R and W holders of the line of the operation in C2, after its own update, and of the one in C3
  bit [T-1:0] c2_holders = '0;
  bit [T-1:0] c3_holders = '0;

  // A word with two flipped bits used in C3 aborts every active holder of the line with cause
  // error, in place of the C2 decision of the same cycle. A clean poisoned word aborts nobody.
  task automatic expect_lost(int i, bit lost, bit poisoned);
    for (int h = 0; h < T; h++) begin
      if (!c3_holders[h] || phase[h] != PhaseActive) continue;
      if (lost) begin
        expect_abort_q[h] = '{1'b1, CauseError, line_addr[i], epoch[h], 1'b0};
        seen_lost_abort++;
      end else if (poisoned) begin
        seen_poison_holder++;
      end
    end
  endtask

  bit c3_valid = 0;
  bit c3_lookup = 0;
  bit c3_conflict = 0;
  bit c3_tag_error = 0;
  int c3_thread = 0;
  int c3_line = -1;

  // A drain operation that aborts the other thread keeps the line from it until the store of
  // its entry is written, by aborted thread. The write is taken from the data macros: each
  // thread stores only to chunks 2t and 2t+1, so a data write belongs to the head entry of the
  // thread whose chunk it writes.
  bit kept_valid[T];
  logic [SbIndexWidth-1:0] kept_index[T];
  line_addr_t kept_line[T];
  bit kept_tx[T];
  epoch_t kept_epoch[T];
  int seen_kept;
  int seen_kept_wait;
  int seen_kept_replay;
  int seen_kept_takeover;
  int seen_kept_written;

  // position of an entry in its store buffer, counted from the head
  function automatic int sb_position(int thread, logic [SbIndexWidth-1:0] index);
    return int'(SbIndexWidth'(index - sb_head[thread].index));
  endfunction

  // thread of the store written to the data macros in this cycle, -1 for none
  function automatic int store_written();
    if (!(access.valid && access.write)) return -1;
    for (int bank = 0; bank < 4; bank++) if (access.banks[bank]) return bank / 2;
    return -1;
  endfunction

  function automatic bit kept_from(int thread, int i);
    return i >= 0 && kept_valid[thread] && kept_line[thread] == line_addr[i];
  endfunction

  // a committed head store popped without a data write
  function automatic bit committed_dropped(int thread);
    return sb_pop[thread] && sb_head[thread].valid && !sb_head[thread].device &&
        sb_head[thread].committed && store_written() != thread;
  endfunction

  // A committed store is written only while its thread holds W on the line. Once the line has
  // lost its tag, each committed store of it is popped with no data write.
  task automatic check_committed_pops();
    for (int t = 0; t < T; t++) begin
      int i;
      bit held;
      bit written;
      if (!sb_head[t].valid || sb_head[t].device || !sb_head[t].committed) continue;
      i = line_index(line_of(sb_head[t].addr));
      held = i >= 0 && present[i] && write_bit[i][t];
      written = store_written() == t;
      if (written && !held) fail($sformatf("committed store of thread %0d written without W", t));
      if (committed_dropped(t)) begin
        if (held) fail($sformatf("committed store of thread %0d dropped while it holds W", t));
        else seen_committed_dropped++;
      end
    end
  endtask

  task automatic check_decision();
    bit older_wins;
    bit checked;
    bit conflict;
    int i;
    int t;
    int o;
    abort_req_t [T-1:0] expect_abort;
    bit expect_take;
    older_wins = mode.policy == PolicyOlderWins;

    // an operation with a tag error writes no data and pushes no copy in C3
    if (c3_valid && c3_tag_error && (u_drain.late_access.valid || wb_push_valid)) begin
      fail("an operation with a tag error wrote or pushed the line in C3");
    end

    // the decision of the previous cycle leaves from the drain's register now
    if (drain_abort != expect_abort_q) begin
      fail($sformatf("drain abort %p, expected %p", drain_abort, expect_abort_q));
    end
    expect_abort = '0;
    expect_take = 0;
    t = int'(u_drain.c2_q.thread);
    o = 1 - t;
    i = line_index(line_of({u_drain.c2_q.chunk, 4'h0}));
    // plain operations outlive an abort of their thread
    checked = u_drain.c2_q.valid && !(u_drain.c2_q.kind == 2'd1 && u_drain.c2_q.tx) &&
        (!u_drain.c2_q.tx || u_drain.c2_q.epoch == epoch[t]);
    // a copy whose entry no longer waits for ownership decides nothing
    if (u_drain.c2_q.kind == 2'd2 && !sb_tx_waiting[t][u_drain.c2_q.index]) checked = 0;
    begin
      bit reserved;
      bit same;
      reserved = u_drain.c2_q.valid && u_drain.c2_q.tx && kept_from(t, i);
      if (reserved) seen_kept_replay++;
      same = kept_from(o, i) && kept_index[o] == u_drain.c2_q.index;
      // the retry of the operation that keeps the line ignores the holder's signature
      conflict = checked && i >= 0 && !reserved &&
          ((present[i] && (read_bit[i][o] || write_bit[i][o])) || (signature[i][o] && !same));
    end

    // a lookup with a tag error is not used: no decision, no state change, no data access
    if (u_drain.c2_q.valid && tag_error_draw) begin
      conflict = 0;
      seen_tag_error++;
      if (ctrl_update.valid || u_drain.early_access.valid) begin
        fail("an operation with a tag error changed the line or used the data macros");
      end
    end
    // a holder at its commit point counts as committed, and one in its abort cycle is only
    // waited for
    if (conflict && phase[o] != PhaseDraining && !tx_commit[o] && !tx_abort[o]) begin
      bit holder_older;
      holder_older = !u_drain.c2_q.tx || older_than(stamp[o], o, stamp[t], t);
      if (older_wins && holder_older && refuse_allowed) begin
        expect_take = 1;
        seen_refused++;
      end else if (older_wins && holder_older && u_drain.c2_q.tx) begin
        expect_abort[t] = '{1'b1, CauseConflict, line_addr[i], epoch[t], 1'b1};
        seen_spent_tx++;
      end else if (kept_valid[o] &&
                   !(kept_line[o] == line_addr[i] && kept_index[o] == u_drain.c2_q.index) &&
                   sb_position(t, u_drain.c2_q.index) >= sb_position(t, kept_index[o])) begin
        // a line is already kept from the holder for an older entry, no decision
        seen_kept_wait++;
      end else begin
        // an entry older than the kept one takes the kept line over
        if (kept_valid[o] && kept_index[o] != u_drain.c2_q.index) seen_kept_takeover++;
        expect_abort[o] = '{1'b1, CauseConflict, line_addr[i], epoch[o], u_drain.c2_q.tx};
        if (older_wins && holder_older) seen_spent_plain++;
        if (older_wins && !holder_older) seen_requester_older++;
      end
    end
    expect_abort_q = expect_abort;

    // kept lines of the next cycle
    for (int h = 0; h < T; h++) begin
      if (reserve_out[h].valid != kept_valid[h] ||
          (kept_valid[h] && reserve_out[h].line != kept_line[h])) begin
        fail($sformatf("kept line of thread %0d: %p", h, reserve_out[h]));
      end
      if (kept_valid[h] && (store_written() == 1 - h || committed_dropped(1 - h)) &&
          sb_head[1-h].index == kept_index[h]) begin
        kept_valid[h] = 0;
        seen_kept_written++;
      end
      if (kept_valid[h] && kept_tx[h] && (tx_abort[1-h] || epoch[1-h] != kept_epoch[h])) begin
        kept_valid[h] = 0;
      end
    end
    if (expect_abort[o].valid) begin
      kept_valid[o] = 1;
      kept_index[o] = u_drain.c2_q.index;
      kept_line[o] = line_addr[i];
      kept_tx[o] = u_drain.c2_q.tx;
      kept_epoch[o] = u_drain.c2_q.epoch;
      seen_kept++;
    end
    if (refuse_take != expect_take) begin
      fail($sformatf("refusal take %0d, expected %0d", refuse_take, expect_take));
    end
    if (refuse_tx != (expect_take && u_drain.c2_q.tx)) begin
      fail($sformatf("transactional take %0d, expected %0d", refuse_tx,
                     expect_take && u_drain.c2_q.tx));
    end
    if (conflict && ctrl_update.valid) begin
      fail("a conflicting operation changed the line");
    end

    // the ownership miss of a lookup leaves one cycle after its C2 decision
    if (miss_req.valid) begin
      if (!c3_valid || !c3_lookup || c3_conflict || miss_req.thread != thread_t'(c3_thread) ||
          c3_line < 0 || line_of(miss_req.addr) != line_addr[c3_line]) begin
        fail("ownership miss without a lookup that missed in the cycle before");
      end
      if (miss_req.tx && tx_abort[miss_req.thread]) begin
        fail("transactional ownership miss in its abort cycle");
      end
    end

    // The store buffer skips the line of a lookup whose mark or ownership miss is due in C3,
    // and holds no line there for writes or for the other thread.
    for (int h = 0; h < T; h++) begin
      bit own_lookup;
      bit due;
      own_lookup = c3_valid && c3_lookup && c3_thread == h && c3_line >= 0;
      due = sb_mark[h].valid || (miss_req.valid && miss_req.thread == thread_t'(h));
      if (sb_hold_valid[h][2] && !(own_lookup && sb_hold_line[2] == line_addr[c3_line])) begin
        fail($sformatf("thread %0d skips the C3 line without a lookup of its own there", h));
      end
      if (own_lookup && due) begin
        seen_hold++;
        if (!sb_hold_valid[h][2] || sb_hold_line[2] != line_addr[c3_line]) begin
          fail($sformatf("thread %0d does not skip the line of its lookup in C3", h));
        end
      end
    end

    // releases follow in C3, and wait while C2 holds a checked operation of the same key
    if (older_wins && u_drain.release_held && (u_drain.c3_q.release_due || u_drain.miss_taken)) begin
      seen_release_held++;
    end
    if (refuse_release.valid) begin
      seen_release++;
      if (miss_req.valid && miss_ack) seen_miss_release++;
      if (!older_wins || !c3_valid || c3_conflict || refuse_release.requester.core != CoreId ||
          refuse_release.requester.thread != thread_t'(c3_thread) || c3_line < 0 ||
          refuse_release.line != line_addr[c3_line]) begin
        fail("refusal release");
      end
      if (checked && t == c3_thread && i == c3_line) begin
        fail("release beside a checked operation of the same key");
      end
    end
    c3_valid = u_drain.c2_q.valid;
    c3_lookup = u_drain.c2_q.kind == 2'd0;
    c3_conflict = conflict || (u_drain.c2_q.valid && tag_error_draw);
    c3_tag_error = u_drain.c2_q.valid && tag_error_draw;
    c3_thread = t;
    c3_line = i;

    // query in C1, for the decision of the next cycle
    begin
      bit expect_query;
      int t1;
      t1 = int'(u_drain.c1_q.thread);
      expect_query = older_wins && u_drain.c1_q.valid &&
          !(u_drain.c1_q.kind == 2'd1 && u_drain.c1_q.tx) && phase[1-t1] == PhaseActive;
      if (refuse_query.valid != expect_query) begin
        fail($sformatf("refusal query %0d, expected %0d", refuse_query.valid, expect_query));
      end else if (expect_query) begin
        age_t expect_age;
        expect_age.timestamp = u_drain.c1_q.tx ? stamp[t1] : 48'(cycle - 1);
        expect_age.core = CoreId;
        expect_age.thread = thread_t'(t1);
        if (refuse_query.requester != expect_age || refuse_query.holder != thread_t'(1 - t1) ||
            refuse_query.line != line_of({u_drain.c1_q.chunk, 4'h0})) begin
          fail("refusal query key");
        end
      end
    end
  endtask

  // final memory: the cache where the line is valid, else the memory behind it
  task automatic check_memory();
    for (int i = 0; i < Lines; i++) begin
      for (int b = 0; b < 64; b++) begin
        byte_t actual;
        bit poison;
        if (lost_byte[i][b]) continue;
        if (present[i]) begin
          actual = 8'(cache_chunk(i, b / 16) >> (8 * (b % 16)));
          poison = row_poison[{2'(b / 16), line_addr[i][1:0]}][row_of(
              set_of(line_addr[i]), way_of[i])][(b / 8) % 2];
        end else begin
          actual = memory[i][b];
          poison = memory_poison[i][b/8];
        end
        // a lost word stays poisoned until a store covers it, and its bytes are not compared
        if (poison) begin
          if (!ever_lost[i][b/8]) fail($sformatf("line %0d word %0d poisoned", i, b / 8));
        end else if (actual != expect_mem[i][b]) begin
          fail($sformatf("line %0d byte %0d is %h, expected %h", i, b, actual, expect_mem[i][b]));
        end
      end
    end
  endtask

  // Waits up to a limit for a condition of the directed case, and fails if it never holds.
  `define AWAIT(condition, limit, step) \
    wait_cycles = 0; \
    while (!(condition) && wait_cycles < (limit)) begin \
      @(posedge clk); \
      wait_cycles++; \
    end \
    if (!(condition)) fail({"directed case: no ", step});

  // A transactional store finds its line dirty before BEGIN while the write-back buffer has no
  // room, so its WriteClean copy waits. A snoop takes the line to S, the repeated lookup misses,
  // and the ReadUnique fill brings the W bit, so the entry is marked owned another way. The
  // thread commits and drains before room comes back, and the copy must then do nothing.
  task automatic copy_after_commit();
    int wait_cycles;
    int i;
    i = 0;
    p_room = 0;
    p_commit = 0;

    // line dirty before BEGIN, in a fresh way
    @(negedge clk);
    if (present[i] && state_of[i] == MesiM) write_back(i);
    present[i] = 0;
    install(i, MesiE);
    state_of[i] = MesiM;
    want_begin[0] = 1;
    `AWAIT(phase[0] == PhaseActive, 100, "BEGIN")

    // transactional store, whose lookup finds M without W and waits for its copy
    @(negedge clk);
    planned_store = '0;
    planned_store.thread = '0;
    planned_store.addr = {line_addr[i], 2'b00, 4'h0};
    planned_store.data = {$urandom, $urandom, $urandom, $urandom};
    planned_store.mask = '1;
    planned_store_valid = 1;
    `AWAIT(sb_mark[0].valid && sb_mark[0].requested && !sb_mark[0].owned && !miss_req.valid, 100,
           "requested mark of the copy lookup")
    if (state_of[i] != MesiM || write_bit[i][0]) fail("directed case: copy lookup not on M");
    want_commit[0] = 1;

    // plain remote read, the line goes to S
    repeat (3) @(posedge clk);
    @(negedge clk);
    planned_line  = i;
    planned_event = EventSnoopShared;
    `AWAIT(state_of[i] == MesiS, 50, "SnpShared")

    // repeated lookup, ReadUnique, fill with W, ownership, commit
    `AWAIT(present[i] && write_bit[i][0], 1000, "ReadUnique fill with W")
    `AWAIT(phase[0] == PhaseDraining, 200, "commit")
    `AWAIT(phase[0] == PhaseIdle && sb_empty[0], 200, "drain of the committed store")
    if (wb_push_valid) fail("directed case: WriteClean without room");

    // room again; the copy has nothing left to do
    p_room = 100;
    repeat (40) begin
      @(posedge clk);
      if (wb_push_valid) fail("directed case: WriteClean after the commit");
      if (sb_mark[0].valid) fail("directed case: mark after the entry left");
      if (ctrl_update.valid) fail("directed case: state update after the commit");
    end
    if (!present[i] || state_of[i] != MesiM || write_bit[i][0]) begin
      fail($sformatf("directed case: line in %s with W %0d, expected M without W",
                     state_of[i].name(), write_bit[i][0]));
    end
    p_room = 80;
    p_commit = 6;
  endtask

  `undef AWAIT

  task automatic run(string name, int unsigned cycles, bit directed);
    int unsigned errors_before;
    int unsigned wait_cycles;
    errors_before = errors;
    stop_stores   = 0;
    if (directed) copy_after_commit();
    else repeat (cycles) @(posedge clk);
    stop_stores = 1;
    wait_cycles = 0;
    while (!(sb_empty == '1 && mshr.size() == 0 && phase[0] == PhaseIdle &&
             phase[1] == PhaseIdle) && wait_cycles < 5000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (wait_cycles >= 5000) fail("stores did not drain");
    repeat (4) @(posedge clk);
    check_memory();
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // knobs of one random run
  typedef struct {
    string       name;
    int unsigned cycles;
    int unsigned p_store;
    int unsigned p_device;
    int unsigned p_event;
    int unsigned p_begin;
    int unsigned p_abort;
    int unsigned p_grant;
    int unsigned p_allowed;
    int unsigned p_inject;
    int unsigned p_tag_error;
    int unsigned p_tag_lost;
    mode_cfg_t   mode;
    bit          directed;
  } run_knobs_t;

  run_knobs_t runs[$];

  task automatic note_run(string name, int unsigned cycles);
    run_knobs_t knobs;
    knobs.name = name;
    knobs.cycles = cycles;
    knobs.p_store = p_store;
    knobs.p_device = p_device;
    knobs.p_event = p_event;
    knobs.p_begin = p_begin;
    knobs.p_abort = p_abort;
    knobs.p_grant = p_grant;
    knobs.p_allowed = p_allowed;
    knobs.p_inject = p_inject;
    knobs.p_tag_error = p_tag_error;
    knobs.p_tag_lost = p_tag_lost;
    knobs.mode = mode;
    knobs.directed = 0;
    runs.push_back(knobs);
  endtask

  initial begin
    line_addr[0] = {27'h000_0001, 7'h05};
    line_addr[1] = {27'h000_0002, 7'h05};
    line_addr[2] = {27'h000_0001, 7'h22};
    line_addr[3] = {27'h000_0003, 7'h7f};
    line_addr[4] = {27'h000_1abc, 7'h40};
    line_addr[5] = {27'h000_0005, 7'h13};
    build_code_columns();
    report_expect = '0;
    p_inject = 0;
    p_tag_error = 0;
    seen_tag_error = 0;
    p_tag_lost = 0;
    for (int macro = 0; macro < Macros; macro++) begin
      for (int row = 0; row < 256; row++) begin
        for (int word = 0; word < int'(WordsPerChunk); word++) begin
          row_poison[macro][row][word] = 1'b0;
          row_flip[macro][row][word] = '0;
        end
      end
    end
    for (int i = 0; i < Lines; i++) begin
      present[i] = 0;
      for (int word = 0; word < int'(WordsPerLine); word++) begin
        memory_poison[i][word] = 1'b0;
        ever_lost[i][word] = 1'b0;
      end
      for (int b = 0; b < 64; b++) lost_byte[i][b] = 0;
      for (int b = 0; b < 64; b++) begin
        memory[i][b] = byte_t'($urandom);
        expect_mem[i][b] = memory[i][b];
      end
      for (int t = 0; t < T; t++) begin
        read_bit[i][t]  = 0;
        write_bit[i][t] = 0;
        signature[i][t] = 0;
      end
    end
    for (int t = 0; t < T; t++) begin
      phase[t] = PhaseIdle;
      epoch[t] = '0;
      want_begin[t] = 0;
      want_commit[t] = 0;
      device_pending[t] = 0;
    end
    cause = '0;
    commit_plan = '0;
    store_valid = '0;
    store = '0;
    own_grant = '0;
    own_grant_line = '0;
    ctrl_gnt = 0;
    ack_roll = 0;
    wb_push_ready = 0;
    wb_push_room = 0;
    wb_ready_last = 0;
    refuse_allowed = 0;
    mode = '0;
    p_allowed = 0;
    for (int t = 0; t < T; t++) stamp[t] = '0;
    device_req_ready = 0;
    device_dat_ready = 0;
    device_ack_valid = 0;
    device_ack_txn = '0;
    event_kind = EventNone;
    stop_stores = 1;
    cycle = 0;
    repeat (3) @(posedge clk);
    rst_n = 1;

    p_store = 40;
    p_device = 0;
    p_event = 0;
    p_begin = 0;
    p_abort = 0;
    p_grant = 90;
    note_run("plain stores", 3000);

    p_event  = 20;
    p_device = 4;
    note_run("plain stores with snoops, evictions and device stores", RandomCycles / 4);

    p_inject = 30;
    note_run("plain stores with stored errors", RandomCycles / 4);

    p_begin = 5;
    p_event = 10;
    p_abort = 2;
    note_run("transactions", RandomCycles / 4);

    p_event = 40;
    p_abort = 10;
    p_grant = 50;
    note_run("transactions with heavy conflicts", RandomCycles / 4);

    p_store = 80;
    p_event = 15;
    p_abort = 1;
    p_grant = 70;
    note_run("transactions with full buffers", RandomCycles / 4);

    p_store = 60;
    p_event = 5;
    p_abort = 40;
    p_grant = 90;
    note_run("transactions with frequent interrupts", RandomCycles / 4);

    p_inject = 30;
    p_store = 60;
    p_event = 10;
    p_abort = 2;
    p_grant = 80;
    note_run("transactions with stored errors", RandomCycles / 4);
    p_inject = 0;

    p_tag_error = 20;
    note_run("transactions with tag errors", RandomCycles / 4);
    p_begin = 0;
    note_run("plain stores with tag errors", RandomCycles / 4);
    p_begin = 5;
    p_tag_error = 0;

    p_tag_lost = 10;
    note_run("transactions with lost tags", RandomCycles / 2);
    p_tag_lost = 0;

    mode.policy = PolicyOlderWins;
    p_store = 50;
    p_event = 25;
    p_abort = 2;
    p_grant = 80;
    p_allowed = 60;
    note_run("older wins", RandomCycles / 4);

    p_store = 80;
    p_event = 15;
    p_abort = 1;
    p_allowed = 90;
    note_run("older wins with full buffers", RandomCycles / 4);

    mode = '0;
    p_store = 0;
    p_event = 0;
    p_begin = 0;
    p_abort = 0;
    p_grant = 90;
    p_allowed = 0;
    note_run("WriteClean copy of an entry owned through a ReadUnique fill, after the commit", 0);
    runs[$].directed = 1;

    // One call of run, because Verilator copies a task with all it calls into every call site.
    foreach (runs[index]) begin
      p_store = runs[index].p_store;
      p_device = runs[index].p_device;
      p_event = runs[index].p_event;
      p_begin = runs[index].p_begin;
      p_abort = runs[index].p_abort;
      p_grant = runs[index].p_grant;
      p_allowed = runs[index].p_allowed;
      p_inject = runs[index].p_inject;
      p_tag_error = runs[index].p_tag_error;
      p_tag_lost = runs[index].p_tag_lost;
      mode = runs[index].mode;
      run(runs[index].name, runs[index].cycles, runs[index].directed);
    end

    $display(
        "covered: copy %0d full %0d partial %0d conflict %0d device %0d commit %0d abort %0d retry %0d withheld grant %0d",
        seen_copy, seen_full, seen_partial, seen_conflict, seen_device, seen_commit, seen_abort,
        seen_retry_draining, seen_withheld);
    $display("covered: refused %0d spent plain %0d spent tx %0d requester older %0d release %0d",
             seen_refused, seen_spent_plain, seen_spent_tx, seen_requester_older, seen_release);
    $display("covered: release of an accepted ownership miss %0d, release held back %0d",
             seen_miss_release, seen_release_held);
    $display("covered: kept %0d kept-line replays %0d waits behind a kept line %0d",
             seen_kept, seen_kept_replay, seen_kept_wait);
    $display("covered: kept lines taken over by an older entry %0d, ended by the write %0d",
             seen_kept_takeover, seen_kept_written);
    $display("covered: lines skipped for a lookup in C3 %0d", seen_hold);
    $display("covered: merge corrected %0d lost %0d poison kept %0d poison cleared %0d",
             seen_merge_corrected, seen_merge_lost, seen_merge_poison_kept,
             seen_merge_poison_cleared);
    $display("covered: WriteClean corrected %0d poisoned %0d", seen_copy_corrected,
             seen_copy_poison);
    $display("covered: holders aborted for a lost word %0d, holders of a poisoned word %0d",
             seen_lost_abort, seen_poison_holder);
    $display("covered: operations with a tag error %0d", seen_tag_error);
    $display("covered: ways with lost tags %0d, with a committed W bit %0d, stores dropped %0d",
             seen_tag_lost, seen_tag_lost_committed, seen_committed_dropped);
    if (seen_lost_abort == 0 || seen_poison_holder == 0 ||seen_copy == 0 || seen_full == 0 || seen_partial == 0 || seen_conflict == 0 ||
        seen_device == 0 || seen_commit == 0 || seen_abort == 0 || seen_refused == 0 ||
        seen_spent_plain == 0 || seen_spent_tx == 0 || seen_requester_older == 0 ||
        seen_release == 0 || seen_miss_release == 0 || seen_release_held == 0 ||
        seen_kept == 0 || seen_kept_replay == 0 || seen_kept_written == 0 ||
        seen_hold == 0 || seen_merge_corrected == 0 || seen_merge_lost == 0 ||
        seen_merge_poison_kept == 0 || seen_merge_poison_cleared == 0 ||
        seen_copy_corrected == 0 || seen_copy_poison == 0 || seen_tag_error == 0 ||
        seen_tag_lost_committed == 0 || seen_committed_dropped == 0) begin
      $display("coverage hole");
      failed++;
    end else begin
      passed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

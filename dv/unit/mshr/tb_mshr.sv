module tb_mshr;
  import ewh_pkg::*;
  import tb_mshr_pkg::*;

  localparam ewh_cfg_t Cfg = DefaultCfg;
  localparam int LoadPorts = 2;
  localparam int NumThreads = 2;
  localparam int SetCount = 128;
  localparam int WayCount = 8;
  localparam int Rows = 256;
  localparam int EntryCount = 16;
  localparam int TargetCount = 8;
  localparam int Reserved = 4;
  localparam int Window = 64;
  localparam int WbCount = 8;
  localparam core_id_t CoreId = 6'd5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // ports of the units
  timestamp_t time_now;
  miss_req_t [LoadPorts-1:0] load_miss;
  logic [LoadPorts-1:0] load_miss_ack;
  miss_req_t drain_miss;
  logic drain_miss_ack;
  logic fab_req_valid;
  logic fab_req_ready;
  fab_req_t fab_req;
  logic fill_dat_valid;
  logic fill_dat_ready;
  fab_dat_in_t fill_dat;
  logic cancel_valid;
  logic [TxnIdWidth-1:0] cancel_txn;
  logic comp_ack_valid;
  logic comp_ack_ready;
  fab_rsp_out_t comp_ack;
  ctrl_req_t ctrl_req;
  logic ctrl_gnt;
  logic ctrl_lookup;
  set_t ctrl_set;
  tag_t ctrl_tag;
  lookup_result_t ctrl_result;
  thread_t victim_thread;
  logic [WayCount-1:0] victim_mask;
  victim_t victim;
  logic [NumThreads-1:0] candidate_write;
  line_addr_t sig_query_line;
  logic [NumThreads-1:0] sig_query_hit;
  state_update_t ctrl_update;
  line_access_t access;
  logic [Macros-1:0][ChunkWidth-1:0] macro_rdata;
  chunk_meta_t [Macros-1:0] macro_rmeta;
  ecc_report_t fill_report;
  logic [1:0] wb_push_valid;
  logic [1:0] wb_push_ready;
  wb_push_t [1:0] wb_push;
  logic [WbCount-1:0] wb_busy;
  line_addr_t [WbCount-1:0] wb_line;
  logic [LoadPorts-1:0] fill_rsp_valid;
  load_rsp_t [LoadPorts-1:0] fill_rsp;
  logic [LoadPorts-1:0] fill_rsp_tx;
  logic [LoadPorts-1:0] fill_rsp_ready;
  logic [NumThreads-1:0] own_grant;
  line_addr_t own_grant_line;
  tx_state_t [NumThreads-1:0] tx_state;
  logic [NumThreads-1:0] tx_abort;
  age_t [NumThreads-1:0] tx_age;
  logic thread0_older;

  // age order of the two threads as the age unit registers it, ties to thread 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thread0_older <= 1'b1;
    end else begin
      thread0_older <= tx_age[0].timestamp <= tx_age[1].timestamp;
    end
  end
  mode_cfg_t mode;
  abort_req_t [NumThreads-1:0] abort_req;
  logic [NumThreads-1:0] sig_insert;
  line_addr_t sig_insert_line;
  logic [NumThreads-1:0] tx_loads_pending;
  line_addr_t probe_line;
  mshr_probe_t probe;
  logic wb_req_valid;
  logic wb_req_ready;
  fab_req_t wb_req;
  logic wb_dat_valid;
  logic wb_dat_ready;
  fab_dat_out_t wb_dat;
  logic wb_ack_valid;
  logic [TxnIdWidth-1:0] wb_ack_txn;
  logic snoop_lookup;
  line_addr_t snoop_line;
  logic snoop_hit;
  logic [LineWidth-1:0] snoop_data;
  logic [WordsPerLine-1:0] snoop_poison;

  ewh_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i(clk),
      .rst_ni(rst_n),
      .core_id_i(CoreId),
      .time_i(time_now),
      .load_miss_i(load_miss),
      .load_miss_ack_o(load_miss_ack),
      .drain_miss_i(drain_miss),
      .drain_miss_ack_o(drain_miss_ack),
      .fab_req_valid_o(fab_req_valid),
      .fab_req_ready_i(fab_req_ready),
      .fab_req_o(fab_req),
      .fill_dat_valid_i(fill_dat_valid),
      .fill_dat_ready_o(fill_dat_ready),
      .fill_dat_i(fill_dat),
      .cancel_valid_i(cancel_valid),
      .cancel_txn_i(cancel_txn),
      .comp_ack_valid_o(comp_ack_valid),
      .comp_ack_ready_i(comp_ack_ready),
      .comp_ack_o(comp_ack),
      .ctrl_req_o(ctrl_req),
      .ctrl_gnt_i(ctrl_gnt),
      .ctrl_lookup_o(ctrl_lookup),
      .ctrl_set_o(ctrl_set),
      .ctrl_tag_o(ctrl_tag),
      .ctrl_result_i(ctrl_result),
      .victim_thread_o(victim_thread),
      .victim_mask_o(victim_mask),
      .victim_i(victim),
      .candidate_write_i(candidate_write),
      .ctrl_update_o(ctrl_update),
      .access_o(access),
      .macro_rdata_i(macro_rdata),
      .macro_rmeta_i(macro_rmeta),
      .wb_push_valid_o(wb_push_valid[0]),
      .wb_push_ready_i(wb_push_ready[0]),
      .wb_push_o(wb_push[0]),
      .wb_busy_i(wb_busy),
      .wb_line_i(wb_line),
      .fill_rsp_valid_o(fill_rsp_valid),
      .fill_rsp_o(fill_rsp),
      .fill_rsp_tx_o(fill_rsp_tx),
      .fill_rsp_ready_i(fill_rsp_ready),
      .own_grant_o(own_grant),
      .own_grant_line_o(own_grant_line),
      .tx_state_i(tx_state),
      .tx_abort_i(tx_abort),
      .committing_i('0),
      .tx_age_i(tx_age),
      .thread0_older_i(thread0_older),
      .mode_i(mode),
      .abort_o(abort_req),
      .reserve_o(),
      .drain_reserve_i('0),
      .sig_insert_o(sig_insert),
      .sig_insert_line_o(sig_insert_line),
      .sig_query_line_o(sig_query_line),
      .sig_query_hit_i(sig_query_hit),
      .tx_loads_pending_o(tx_loads_pending),
      .probe_line_i(probe_line),
      .probe_o(probe),
      .report_o(fill_report)
  );

  ewh_wb_buffer #(
      .Cfg(Cfg)
  ) u_wb_buffer (
      .clk_i(clk),
      .rst_ni(rst_n),
      .core_id_i(CoreId),
      .push_valid_i(wb_push_valid),
      .push_ready_o(wb_push_ready),
      .push_i(wb_push),
      .fab_req_valid_o(wb_req_valid),
      .fab_req_ready_i(wb_req_ready),
      .fab_req_o(wb_req),
      .fab_dat_valid_o(wb_dat_valid),
      .fab_dat_ready_i(wb_dat_ready),
      .fab_dat_o(wb_dat),
      .wb_ack_valid_i(wb_ack_valid),
      .wb_ack_txn_i(wb_ack_txn),
      .snoop_lookup_i(snoop_lookup),
      .snoop_cached_i(1'b0),
      .snoop_line_i(snoop_line),
      .snoop_hit_o(snoop_hit),
      .snoop_data_o(snoop_data),
      .snoop_poison_o(snoop_poison),
      .busy_o(wb_busy),
      .line_o(wb_line)
  );

  // bookkeeping

  knobs_t knobs;
  int errors;
  int test_errors;
  int cycle;
  bit stimulus_on;
  bit finishing;
  int max_sent;
  int max_sent_thread[NumThreads];
  int installs;
  int evictions;
  int responses;
  int merges;
  int refusals;
  int cancels;
  int drops;
  int deferred;
  int port_drops;
  int aborts_seen[NumThreads][8];
  int held_misses;
  int repeated_write_backs;
  int wb_full_cycles;

  function automatic void fail(string message);
    errors++;
    test_errors++;
    if (test_errors <= 10) begin
      $display("[%0d] ERROR %s: %s", cycle, knobs.name, message);
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // draws nothing at zero, so tests without errors keep their random sequence
  function automatic bit error_chance(int percent);
    return (percent != 0) && chance(percent);
  endfunction

  // tag array and data macros

  typedef struct packed {
    logic valid;
    tag_t tag;
    mesi_e state;
    logic [NumThreads-1:0] read;
    logic [NumThreads-1:0] write;
  } tag_entry_t;

  tag_entry_t tag_mem[SetCount][WayCount];

  typedef struct {
    set_t set;
    way_t way;
    logic [LineWidth-1:0] data;
    chunk_meta_t [ChunksPerLine-1:0] meta;
  } line_write_t;

  // a dirty line placed with flipped codeword bits, as the eviction must read it
  typedef struct {
    logic [LineWidth-1:0] data;
    logic [WordsPerLine-1:0] poison;
    bit error;
    bit uncorrectable;
    int word;
    int syndrome;
  } dirty_shadow_t;

  dirty_shadow_t dirty_shadow[int];
  int flipped_words;
  int double_flips;
  int poisoned_fills;
  int error_loads;
  int reports_seen;

  typedef struct {
    set_t set;
    way_t way;
    tag_entry_t entry;
  } tag_write_t;

  line_write_t line_writes[$];
  tag_write_t tag_writes[$];
  logic [ChunkWidth-1:0] macro_mem[Macros][Rows];
  chunk_meta_t macro_meta[Macros][Rows];
  logic c2_valid;
  set_t c2_set;
  logic [2:0] victim_seed;
  logic grant_allow;

  assign ctrl_gnt = ctrl_req.valid && grant_allow;

  // exact signatures (no false positives), answered a cycle after the staged query like the
  // filters; a thread outside a transaction holds none
  bit sig_lines[NumThreads][line_addr_t];

  always @(posedge clk) begin
    if (!rst_n) begin
      sig_query_hit <= '0;
    end else begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (tx_abort[thread] || !thread_active[thread]) begin
          sig_lines[thread].delete();
        end else if (sig_insert[thread]) begin
          sig_lines[thread][sig_insert_line] = 1;
        end
        sig_query_hit[thread] <= sig_lines[thread].exists(sig_query_line);
      end
    end
  end

  always @(posedge clk) begin
    c2_valid <= ctrl_lookup;
    c2_set <= ctrl_set;
    victim_seed <= victim_seed + 3'd3;
  end

  always_comb begin
    logic [WayCount-1:0] evictable;
    logic [WayCount-1:0] empty;
    int pick;
    ctrl_result = '0;
    victim = '0;
    candidate_write = '0;
    evictable = '0;
    empty = '0;
    pick = -1;
    if (c2_valid) begin
      for (int way = 0; way < WayCount; way++) begin
        if (tag_mem[c2_set][way].valid && (tag_mem[c2_set][way].state != MesiI) &&
            (tag_mem[c2_set][way].tag == ctrl_tag)) begin
          ctrl_result.hit   = 1'b1;
          ctrl_result.way   = way_t'(way);
          ctrl_result.state = tag_mem[c2_set][way].state;
          ctrl_result.read  = tag_mem[c2_set][way].read;
          ctrl_result.write = tag_mem[c2_set][way].write;
        end
        evictable[way] = victim_mask[way] &&
            (!tag_mem[c2_set][way].valid || (tag_mem[c2_set][way].write == '0));
        empty[way] = evictable[way] &&
            (!tag_mem[c2_set][way].valid || (tag_mem[c2_set][way].state == MesiI));
        if (victim_mask[way] && tag_mem[c2_set][way].valid) begin
          candidate_write = candidate_write | tag_mem[c2_set][way].write;
        end
      end
      for (int way = WayCount - 1; way >= 0; way--) begin
        if (empty[way]) begin
          pick = way;
        end
      end
      if (pick < 0) begin
        for (int step = 0; step < WayCount; step++) begin
          if ((pick < 0) && evictable[(int'(victim_seed)+step)%WayCount]) begin
            pick = (int'(victim_seed) + step) % WayCount;
          end
        end
      end
      if (pick >= 0) begin
        victim.valid = 1'b1;
        victim.way   = way_t'(pick);
        victim.tag   = tag_mem[c2_set][pick].tag;
        victim.state = tag_mem[c2_set][pick].valid ? tag_mem[c2_set][pick].state : MesiI;
        victim.read  = tag_mem[c2_set][pick].valid ? tag_mem[c2_set][pick].read : '0;
      end
    end
  end

  always @(posedge clk) begin
    while (line_writes.size() != 0) begin
      line_write_t item;
      item = line_writes.pop_front();
      for (int bank = 0; bank < ChunksPerLine; bank++) begin
        macro_mem[{bank[1:0], item.set[1:0]}][row_of(item.set, item.way)] <=
            item.data[bank*ChunkWidth+:ChunkWidth];
        macro_meta[{bank[1:0], item.set[1:0]}][row_of(item.set, item.way)] <= item.meta[bank];
      end
    end
    if (access.valid) begin
      for (int bank = 0; bank < ChunksPerLine; bank++) begin
        if (access.banks[bank]) begin
          if (access.write) begin
            macro_mem[{bank[1:0], access.set_low}][access.row] <= access.data[bank];
            macro_meta[{bank[1:0], access.set_low}][access.row] <= access.meta[bank];
          end else begin
            macro_rmeta[{bank[1:0], access.set_low}] <=
                macro_meta[{bank[1:0], access.set_low}][access.row];
            macro_rdata[{
              bank[1:0], access.set_low
            }] <= macro_mem[{
              bank[1:0], access.set_low
            }][access.row];
          end
        end
      end
    end
  end

  function automatic logic [LineWidth-1:0] macro_line(set_t set, way_t way);
    logic [LineWidth-1:0] value;
    for (int bank = 0; bank < ChunksPerLine; bank++) begin
      value[bank*ChunkWidth+:ChunkWidth] = macro_mem[{bank[1:0], set[1:0]}][row_of(set, way)];
    end
    return value;
  endfunction

  function automatic int shadow_key(set_t set, way_t way);
    return int'(set) * WayCount + int'(way);
  endfunction

  function automatic chunk_meta_t [ChunksPerLine-1:0] line_meta(set_t set, way_t way);
    chunk_meta_t [ChunksPerLine-1:0] value;
    for (int bank = 0; bank < ChunksPerLine; bank++) begin
      value[bank] = macro_meta[{bank[1:0], set[1:0]}][row_of(set, way)];
    end
    return value;
  endfunction

  function automatic int find_way(line_addr_t line);
    for (int way = 0; way < WayCount; way++) begin
      if (tag_mem[set_of(
              line
          )][way].valid && (tag_mem[set_of(
              line
          )][way].state != MesiI) && (tag_mem[set_of(
              line
          )][way].tag == tag_of(
              line
          ))) begin
        return way;
      end
    end
    return -1;
  endfunction

  // transaction state of the two threads

  bit thread_active[NumThreads];
  bit thread_aborted[NumThreads];
  int thread_epoch[NumThreads];
  longint unsigned thread_stamp[NumThreads];
  bit abort_due[NumThreads];
  int ack_due[NumThreads];

  task automatic drive_tx();
    for (int thread = 0; thread < NumThreads; thread++) begin
      tx_state[thread] = '0;
      tx_state[thread].active = thread_active[thread];
      tx_state[thread].aborted = thread_aborted[thread];
      tx_state[thread].epoch = epoch_t'(thread_epoch[thread]);
      tx_state[thread].depth = thread_active[thread] ? 3'd1 : 3'd0;
      tx_age[thread].timestamp = timestamp_t'(thread_stamp[thread]);
      tx_age[thread].core = CoreId;
      tx_age[thread].thread = thread_t'(thread);
    end
  endtask

  // model of the MSHR file

  entry_c entries[$];
  entry_c open_entry[line_addr_t];
  entry_c txn_entry[int];
  target_c loads[int];
  target_c owns[$];
  int last_request[NumThreads];
  int last_abort[NumThreads];
  int own_counter;
  line_addr_t pool[$];
  line_addr_t device_pool[$];

  function automatic int load_key(int thread, int id);
    return thread * 64 + id;
  endfunction

  function automatic bit resolved(entry_c entry, ref target_c all_loads[int],
                                  ref target_c all_owns[$]);
    foreach (all_loads[key]) begin
      if ((all_loads[key].entry == entry) && !all_loads[key].done && !all_loads[key].dead) begin
        return 0;
      end
    end
    foreach (all_owns[index]) begin
      if ((all_owns[index].entry == entry) && !all_owns[index].done && !all_owns[index].dead) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic bit joinable(entry_c entry, miss_req_t request);
    if ((request.kind == MissDevice) || (entry.op == 2)) return 0;
    if ((request.kind == MissOwn) && (entry.op != 1)) return 0;
    if (entry.accepted >= TargetCount) return 0;
    if (request.tx) begin
      return entry.tx && !entry.dead && (entry.thread == int'(request.thread)) &&
          (entry.epoch == int'(request.epoch));
    end
    return !entry.tx;
  endfunction

  function automatic bit lingering(entry_c entry);
    return !entry.retired || (cycle - entry.retired_cycle < 8);
  endfunction

  function automatic bit definite(entry_c entry);
    if (entry.retired || entry.cancelled) return 0;
    if (entry.op == 2) return !entry.filled;
    return !entry.installed && !entry.dropped;
  endfunction

  task automatic add_target(entry_c entry, miss_req_t request);
    target_c target;
    target = new();
    target.entry = entry;
    target.accepted = cycle;
    target.thread = int'(request.thread);
    target.id = int'(request.id);
    target.own = request.kind == MissOwn;
    target.offset = int'(request.addr[OffsetWidth-1:0]);
    target.size = request.size;
    target.tx = request.tx;
    target.dead = entry.dead;
    entry.accepted++;
    if (target.own) begin
      owns.push_back(target);
    end else begin
      if (loads.exists(load_key(target.thread, target.id))) begin
        fail($sformatf("load ID %0d of thread %0d reused", target.id, target.thread));
      end
      loads[load_key(target.thread, target.id)] = target;
    end
  endtask

  // decide whether an acknowledge or refusal of a miss was allowed
  task automatic judge(int index, miss_req_t request, bit ack, miss_req_t all[3]);
    line_addr_t line;
    int thread;
    int other;
    bit shadow;
    bit stale;
    bit blocked;
    entry_c entry;
    int definite_total;
    int occupied;
    int definite_held[NumThreads];
    int held_max[NumThreads];
    bit active_min;
    bit active_max;
    int keep_min;
    int keep_max;

    line   = line_of(request.addr);
    thread = int'(request.thread);
    other  = 1 - thread;
    shadow = 0;
    for (int earlier = 0; earlier < index; earlier++) begin
      if (all[earlier].valid && (line_of(all[earlier].addr) == line)) shadow = 1;
    end
    stale = request.tx && (tx_abort[thread] || (int'(request.epoch) != thread_epoch[thread]) ||
                           thread_aborted[thread]);

    blocked = 0;
    definite_total = 0;
    occupied = 0;
    definite_held = '{default: 0};
    held_max = '{default: 0};
    foreach (entries[position]) begin
      if (lingering(entries[position]) && !entries[position].cancelled) begin
        occupied++;
        held_max[entries[position].thread]++;
        if (entries[position].line == line) blocked = 1;
      end
      if (definite(entries[position])) begin
        definite_total++;
        definite_held[entries[position].thread]++;
      end
    end
    active_min = (definite_held[other] > 0) || (cycle - last_request[other] <= Window - 1);
    active_max = (held_max[other] > 0) || (cycle - last_request[other] <= Window + 1);
    keep_min = active_min ? ((held_max[other] < Reserved) ? Reserved - held_max[other] : 0) : 0;
    keep_max = active_max ?
        ((definite_held[other] < Reserved) ? Reserved - definite_held[other] : 0) : 0;

    entry = open_entry.exists(line) ? open_entry[line] : null;
    if (entry != null) begin
      if (ack) begin
        merges++;
        if (!joinable(entry, request)) begin
          fail($sformatf(
               "miss of kind %s tx %0d thread %0d joined an entry op %0d tx %0d thread %0d",
               request.kind.name(),
               request.tx,
               thread,
               entry.op,
               entry.tx,
               entry.thread
               ));
        end
        add_target(entry, request);
      end else begin
        refusals++;
        if (joinable(entry, request) && !entry.filled && !shadow && !stale) begin
          fail($sformatf("a miss that may join the entry of line %h was refused", line));
        end
      end
    end else if (ack) begin
      if ((16 - definite_total) - keep_min < 1) begin
        fail($sformatf(
             "thread %0d allocated past its share (held %0d, other %0d)",
             thread,
             definite_total,
             held_max[other]
             ));
      end
      entry = new();
      entry.line = line;
      entry.allocated = cycle;
      entry.op = op_of(request.kind);
      entry.thread = thread;
      entry.tx = request.tx;
      entry.epoch = int'(request.epoch);
      entry.dead = stale;
      entry.timestamp = request.tx ? thread_stamp[thread] : longint'(cycle);
      entries.push_back(entry);
      open_entry[line] = entry;
      add_target(entry, request);
      foreach (wbs[position]) begin
        if ((wbs[position].line == line) && !wbs[position].acked) begin
          held_misses++;
          break;
        end
      end
    end else begin
      refusals++;
      if (!shadow && !stale && !blocked && ((16 - occupied) - keep_max >= 1)) begin
        fail($sformatf(
             "thread %0d refused an allocation with %0d entries occupied", thread, occupied));
      end
    end
  endtask

  // home node

  typedef struct {
    int txn;
    int ready;
  } pending_read_t;

  pending_read_t reads[$];
  fab_dat_in_t beat_queue[$];
  int fills_sent;
  bit txn_busy[32];
  wb_c wbs[$];
  wb_c wb_by_txn[int];
  int wb_ack_at[int];

  function automatic logic [LineWidth-1:0] memory_line(line_addr_t line, int version);
    logic [LineWidth-1:0] value;
    for (int word = 0; word < LineWidth / 32; word++) begin
      value[word*32+:32] = 32'h9e37_79b9 * (word + 1) ^ 32'(line) ^ (32'(version) << 20);
    end
    return value;
  endfunction

  // expected side effects of an install
  typedef struct {
    int cycle;
    logic [NumThreads-1:0] bits;
    line_addr_t line;
  } grant_expect_t;

  typedef struct {
    int cycle;
    line_addr_t line;
    logic [LineWidth-1:0] data;
    logic [WordsPerLine-1:0] poison;
    ecc_report_t report;
  } push_expect_t;

  typedef struct {
    int cycle;
    set_t set;
    way_t way;
    logic [LineWidth-1:0] data;
    logic [WordsPerLine-1:0] poison;
  } write_expect_t;

  typedef struct {
    int cycle;
    ecc_report_t report;
  } report_expect_t;

  report_expect_t report_expects[$];

  // replays of poisoned words taken by a port, whose error abort comes in the next cycle
  typedef struct {
    int cycle;
    int thread;
    line_addr_t line;
    bit dropped;
  } replay_take_t;

  replay_take_t replay_takes[$];
  int replay_checks;

  typedef struct {
    int cycle;
    int thread;
    abort_cause_e cause;
    line_addr_t line;
    bit seen;
  } abort_expect_t;

  grant_expect_t grant_expects[$];
  push_expect_t  push_expects [$];
  write_expect_t write_expects[$];
  abort_expect_t abort_expects[$];

  task automatic expect_abort(int thread, abort_cause_e cause, line_addr_t line);
    abort_expect_t item;
    item.cycle  = cycle;
    item.thread = thread;
    item.cause  = cause;
    item.line   = line;
    item.seen   = 0;
    abort_expects.push_back(item);
  endtask

  // stimulus, driven at the falling edge

  miss_req_t requests[3];
  bit id_busy[NumThreads][64];
  int snoop_check_line;

  task automatic make_request(int index);
    miss_req_t request;
    int thread;
    int id;
    line_addr_t line;
    int offset;
    access_size_e size;
    request = '0;
    thread  = (knobs.threads == 2'b01) ? 0 : (knobs.threads == 2'b10) ? 1 : $urandom_range(1);
    if (knobs.port_thread[index] >= 0) thread = knobs.port_thread[index];
    if (thread_aborted[thread] || abort_due[thread] || tx_abort[thread]) return;
    request.valid = 1'b1;
    request.thread = thread_t'(thread);
    request.tx = thread_active[thread];
    request.epoch = epoch_t'(thread_epoch[thread]);
    if (index == 2) begin
      request.kind = MissOwn;
      own_counter++;
      request.id = load_id_t'(own_counter % 16);
    end else if (!thread_active[thread] && chance(knobs.device_percent)) begin
      request.kind = MissDevice;
    end else begin
      request.kind = MissLoad;
    end
    if (request.kind != MissOwn) begin
      id = -1;
      for (int attempt = 0; attempt < 8 && id < 0; attempt++) begin
        int pick;
        pick = $urandom_range(63);
        if (!id_busy[thread][pick]) id = pick;
      end
      if (id < 0) return;
      request.id = load_id_t'(id);
      id_busy[thread][id] = 1;
    end
    line = (request.kind == MissDevice) ? device_pool[$urandom_range(device_pool.size()-1)] :
        pool[$urandom_range(pool.size()-1)];
    size = access_size_e'($urandom_range(3));
    offset = $urandom_range(63) & ~((1 << int'(size)) - 1);
    request.size = size;
    request.addr = {line, 6'(offset)};
    requests[index] = request;
  endtask

  miss_req_t inject[3][$];

  task automatic drive();
    drive_tx();
    for (int index = 0; index < 3; index++) begin
      requests[index] = '0;
      if (inject[index].size() != 0) begin
        requests[index] = inject[index].pop_front();
        if (requests[index].kind != MissOwn)
          id_busy[requests[index].thread][requests[index].id] = 1;
      end else if (stimulus_on && chance(knobs.request_percent[index])) begin
        make_request(index);
      end
    end
    for (int port = 0; port < LoadPorts; port++) load_miss[port] = requests[port];
    drain_miss = requests[2];

    fab_req_ready = chance(knobs.req_ready_percent);
    comp_ack_ready = chance(knobs.ack_ready_percent);
    for (int port = 0; port < LoadPorts; port++)
      fill_rsp_ready[port] = chance(knobs.rsp_ready_percent);
    grant_allow = chance(knobs.grant_percent);
    wb_req_ready = chance(knobs.wb_ready_percent);
    wb_dat_ready = chance(knobs.wb_ready_percent);
    time_now = timestamp_t'(cycle);
    probe_line = pool[$urandom_range(pool.size()-1)];

    // transactions
    for (int thread = 0; thread < NumThreads; thread++) begin
      tx_abort[thread] = 1'b0;
      if (abort_due[thread]) begin
        tx_abort[thread] = 1'b1;
      end
    end

    // write-clean pushes and snoop lookups
    wb_push_valid[1] = stimulus_on && chance(knobs.push_percent);
    wb_push[1].write_clean = 1'b1;
    wb_push[1].line = pool[$urandom_range(pool.size()-1)];
    foreach (entries[index]) begin
      if ((entries[index].line == wb_push[1].line) && lingering(entries[index]))
        wb_push_valid[1] = 1'b0;
    end
    for (int word = 0; word < LineWidth / 32; word++) wb_push[1].data[word*32+:32] = $urandom;
    for (int word = 0; word < WordsPerLine; word++)
      wb_push[1].poison[word] = error_chance(knobs.poison_percent);
    snoop_lookup = chance(knobs.snoop_percent);
    snoop_line   = pool[$urandom_range(pool.size()-1)];

    // home outputs
    cancel_valid = 1'b0;
    cancel_txn   = '0;
    wb_ack_valid = 1'b0;
    wb_ack_txn   = '0;
    foreach (wb_ack_at[txn]) begin
      if (!wb_ack_valid && (wb_ack_at[txn] <= cycle)) begin
        wb_ack_valid = 1'b1;
        wb_ack_txn   = TxnIdWidth'(txn);
      end
    end
    if ((beat_queue.size() == 0) && (reads.size() != 0)) begin
      int choice;
      choice = -1;
      foreach (reads[index]) begin
        if ((choice < 0) && (reads[index].ready <= cycle)) choice = index;
      end
      if (choice >= 0) begin
        entry_c entry;
        int txn;
        txn   = reads[choice].txn;
        entry = txn_entry[txn];
        reads.delete(choice);
        if ((entry.op != 2) && entry.tx && chance(knobs.cancel_percent)) begin
          cancel_valid = 1'b1;
          cancel_txn   = TxnIdWidth'(txn);
        end else begin
          fab_dat_in_t beat;
          fills_sent++;
          entry.data = memory_line(entry.line, fills_sent);
          for (int word = 0; word < WordsPerLine; word++)
            entry.poison[word] = error_chance(knobs.poison_percent);
          if (entry.poison != '0) poisoned_fills++;
          entry.grant = ((entry.op == 1) || chance(knobs.exclusive_percent)) ? MesiE : MesiS;
          beat = '0;
          beat.txn = TxnIdWidth'(txn);
          beat.grant = entry.grant;
          if (entry.op == 2) begin
            beat.beat = 1'b0;
            foreach (loads[key]) begin
              if (loads[key].entry == entry) beat.beat = loads[key].offset[5];
            end
            beat.data = entry.data[beat.beat*BeatWidth+:BeatWidth];
            beat.poison = entry.poison[beat.beat*WordsPerBeat+:WordsPerBeat];
            beat_queue.push_back(beat);
          end else begin
            for (int half = 0; half < 2; half++) begin
              beat.beat = half[0];
              beat.data = entry.data[half*BeatWidth+:BeatWidth];
              beat.poison = entry.poison[half*WordsPerBeat+:WordsPerBeat];
              beat_queue.push_back(beat);
            end
          end
        end
      end
    end
    fill_dat_valid = beat_queue.size() != 0;
    fill_dat = (beat_queue.size() != 0) ? beat_queue[0] : '0;
  endtask

  // checks at the rising edge, on the values of the cycle that ends

  task automatic check_cycle();
    miss_req_t all[3];
    bit ack[3];

    // misses
    all[0] = load_miss[0];
    all[1] = load_miss[1];
    all[2] = drain_miss;
    ack[0] = load_miss_ack[0];
    ack[1] = load_miss_ack[1];
    ack[2] = drain_miss_ack;
    for (int index = 0; index < 3; index++) begin
      if (all[index].valid) last_request[all[index].thread] = cycle;
    end
    for (int index = 0; index < 3; index++) begin
      if (all[index].valid) begin
        judge(index, all[index], ack[index], all);
        if (!ack[index] && (all[index].kind != MissOwn))
          id_busy[all[index].thread][all[index].id] = 0;
      end else if (ack[index]) begin
        fail("acknowledge without a miss");
      end
    end

    // requests to the home node
    if (fab_req_valid && fab_req_ready) begin
      int txn;
      line_addr_t line;
      entry_c entry;
      int sent;
      int sent_thread[NumThreads];
      txn  = int'(fab_req.txn);
      line = line_of(fab_req.addr);
      if (txn >= EntryCount) fail($sformatf("request with ID %0d", txn));
      if (txn_busy[txn]) fail($sformatf("request ID %0d reused before its end", txn));
      entry = open_entry.exists(line) ? open_entry[line] : null;
      if ((entry == null) || entry.sent) begin
        fail($sformatf("request for line %h without a waiting entry", line));
      end else begin
        fab_req_op_e op;
        op = (entry.op == 1) ? ReqReadUnique : (entry.op == 2) ? ReqReadDevice : ReqReadShared;
        if (fab_req.op != op)
          fail($sformatf("request op %s, expected %s", fab_req.op.name(), op.name()));
        if (fab_req.source != CoreId) fail("request source");
        if (entry.op == 2) begin
          target_c target;
          foreach (loads[key]) if (loads[key].entry == entry) target = loads[key];
          if ((target != null) && ((fab_req.addr != {line, 6'(target.offset)}) || (fab_req.size != target.size))) begin
            fail("ReadDevice address or size");
          end
          if (fab_req.tx) fail("ReadDevice marked transactional");
        end else begin
          if (fab_req.addr[OffsetWidth-1:0] != '0) fail("coherent request with an offset");
          // an entry keeps its flag across an abort of its transaction
          if (fab_req.tx != entry.tx) begin
            fail($sformatf("request tx flag %0d, entry tx %0d", fab_req.tx, entry.tx));
          end
          if ((fab_req.age.timestamp != timestamp_t'(entry.timestamp)) || (fab_req.age.core != CoreId) ||
              (int'(fab_req.age.thread) != entry.thread)) begin
            fail($sformatf(
                 "request age %h/%0d/%0d, expected %h/%0d",
                 fab_req.age.timestamp,
                 fab_req.age.core,
                 fab_req.age.thread,
                 entry.timestamp,
                 entry.thread
                 ));
          end
          foreach (wbs[index]) begin
            if ((wbs[index].line == line) && !wbs[index].acked) begin
              fail($sformatf("request for line %h sent before the WbAck of its write-back", line));
            end
          end
        end
        entry.sent = 1;
        entry.txn = txn;
        txn_entry[txn] = entry;
        txn_busy[txn] = 1;
        reads.push_back('{txn: txn,
                        ready: cycle + $urandom_range(knobs.fill_delay_max, knobs.fill_delay_min)
                        });
      end
      sent = 0;
      sent_thread = '{default: 0};
      for (int other = 0; other < 32; other++) begin
        if (txn_busy[other] && txn_entry.exists(other)) begin
          sent++;
          sent_thread[txn_entry[other].thread]++;
        end
      end
      if (sent > max_sent) max_sent = sent;
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (sent_thread[thread] > max_sent_thread[thread])
          max_sent_thread[thread] = sent_thread[thread];
      end
    end

    // fill beats
    if (fill_dat_valid && fill_dat_ready) begin
      entry_c entry;
      entry = txn_entry[int'(fill_dat.txn)];
      if ((entry.op == 2) || fill_dat.beat) entry.filled = 1;
      // a ReadDevice ends with its data beat
      if (entry.op == 2) begin
        txn_busy[int'(fill_dat.txn)] = 0;
        if (open_entry.exists(entry.line) && (open_entry[entry.line] == entry))
          open_entry.delete(entry.line);
      end
      void'(beat_queue.pop_front());
    end

    // Cancel
    if (cancel_valid) begin
      entry_c entry;
      entry = txn_entry[int'(cancel_txn)];
      cancels++;
      entry.cancelled = 1;
      open_entry.delete(entry.line);
      txn_busy[int'(cancel_txn)] = 0;
      if (entry.tx && !entry.dead && thread_active[entry.thread]) begin
        expect_abort(entry.thread, CauseConflict, entry.line);
      end
      foreach (loads[key]) if (loads[key].entry == entry) loads[key].dead = 1;
      foreach (owns[index]) if (owns[index].entry == entry) owns[index].dead = 1;
    end

    check_install();
    check_side_effects();
    check_responses();

    // CompAck
    if (comp_ack_valid && comp_ack_ready) begin
      int txn;
      entry_c entry;
      txn = int'(comp_ack.id);
      if ((comp_ack.op != RspCompAck) || (comp_ack.source != CoreId)) fail("CompAck fields");
      if (!txn_busy[txn] || !txn_entry.exists(txn)) begin
        fail($sformatf("CompAck for ID %0d without a fill", txn));
      end else begin
        entry = txn_entry[txn];
        if (entry.op == 2) fail("CompAck for a ReadDevice");
        if (!entry.installed && !entry.dropped)
          fail($sformatf("CompAck for line %h before its install", entry.line));
        if (entry.acked) fail("second CompAck");
        entry.acked   = 1;
        txn_busy[txn] = 0;
      end
    end

    check_views();
    check_write_backs();
    if (wb_busy == '1) wb_full_cycles++;
  endtask

  // fill install on the control port
  task automatic check_install();
    if (!c2_valid) return;
    begin
      line_addr_t line;
      entry_c entry;
      int way;
      bit live;
      bit has_load;
      bit has_own[NumThreads];
      logic [NumThreads-1:0] read_bits;
      logic [NumThreads-1:0] write_bits;
      logic [NumThreads-1:0] grant_bits;
      int holder;
      bit holder_wins;
      line  = {ctrl_tag, c2_set};
      entry = open_entry.exists(line) ? open_entry[line] : null;
      if ((entry == null) || !entry.filled || (entry.op == 2)) begin
        fail($sformatf("install operation for line %h without a complete fill", line));
        return;
      end
      live = entry.tx && !entry.dead && !tx_abort[entry.thread];
      has_load = 0;
      has_own = '{default: 0};
      foreach (loads[key]) if ((loads[key].entry == entry) && !loads[key].dead) has_load = 1;
      foreach (owns[index])
      if ((owns[index].entry == entry) && !owns[index].dead) has_own[owns[index].thread] = 1;
      if (int'(victim_thread) != entry.thread) fail("victim thread is not the allocating thread");
      if (victim_mask != ((mode.capacity == CapacityWayMasks) ? mode.way_mask[entry.thread] : 8'hff)) begin
        fail("victim mask");
      end
      way = find_way(line);

      // the new W bit on a present line meets the other thread's R or W bit: the holder aborts,
      // or would refuse (older holder in older-wins mode), and then the requester aborts and
      // the line is installed without W
      holder = -1;
      holder_wins = 0;
      if (live && has_own[entry.thread]) begin
        int other;
        bit bits;
        other = 1 - entry.thread;
        bits = (way >= 0) && (tag_mem[c2_set][way].read[other] || tag_mem[c2_set][way].write[other]);
        if ((bits || sig_query_hit[other]) && thread_active[other]) begin
          holder = other;
          holder_wins = (mode.policy == PolicyOlderWins) && (thread_stamp[other] < thread_stamp[entry.thread]);
        end
      end

      // a fill that aborts the holder waits for that abort and is installed on a later try
      if (((way >= 0) || victim.valid) && (holder >= 0) && !holder_wins) begin
        if (ctrl_update.valid || (sig_insert != '0)) fail("install beside the abort of a holder");
        expect_abort(holder, CauseConflict, line);
        deferred++;
        return;
      end

      if (!ctrl_update.valid) begin
        // no evictable way
        if ((way >= 0) || victim.valid) begin
          fail($sformatf("line %h was not installed although a way was free", line));
          return;
        end
        if (entry.tx && !live) begin
          entry.dropped = 1;
          drops++;
          open_entry.delete(entry.line);
        end else if (entry.tx) begin
          expect_abort(entry.thread, CauseCapacity, line);
        end else begin
          // a plain entry aborts the active transactions with W in a candidate way
          for (int thread = 0; thread < NumThreads; thread++) begin
            bit writer;
            writer = 0;
            for (int index = 0; index < WayCount; index++) begin
              if (victim_mask[index] && tag_mem[c2_set][index].valid &&
                  tag_mem[c2_set][index].write[thread])
                writer = 1;
            end
            if (thread_active[thread] && !tx_abort[thread] && writer)
              expect_abort(thread, CauseCapacity, line);
          end
        end
        return;
      end

      installs++;
      if (ctrl_update.set != c2_set) fail("install set");
      if (way >= 0) begin
        if ((int'(ctrl_update.way) != way) || ctrl_update.tag_write)
          fail("a present line was not refilled in its way");
      end else begin
        if (!victim.valid || (ctrl_update.way != victim.way) || !ctrl_update.tag_write || (ctrl_update.tag != ctrl_tag)) begin
          fail("install did not use the victim way");
        end
      end
      if (!ctrl_update.state_write || (ctrl_update.state != entry.grant))
        fail("installed state is not the grant");

      read_bits  = '0;
      write_bits = '0;
      grant_bits = '0;
      if (live && has_load) read_bits[entry.thread] = 1'b1;
      if (live && has_own[entry.thread] && !holder_wins) write_bits[entry.thread] = 1'b1;
      if (entry.tx) begin
        grant_bits = write_bits;
      end else begin
        for (int thread = 0; thread < NumThreads; thread++) grant_bits[thread] = has_own[thread];
      end
      if (ctrl_update.read_set != read_bits) begin
        fail($sformatf("R bits %b on install, expected %b", ctrl_update.read_set, read_bits));
      end
      if (ctrl_update.write_set != write_bits) begin
        fail($sformatf("W bits %b on install, expected %b", ctrl_update.write_set, write_bits));
      end
      if (way < 0) begin
        if (((ctrl_update.read_clear | ctrl_update.read_set) != '1) ||
            ((ctrl_update.write_clear | ctrl_update.write_set) != '1)) begin
          fail("bits of the evicted line survive the install");
        end
      end else if ((ctrl_update.read_clear != '0) || (ctrl_update.write_clear != '0)) begin
        fail("bits of a refilled line were cleared");
      end

      if (holder >= 0) expect_abort(entry.thread, CauseConflict, line);

      if (grant_bits != '0)
        grant_expects.push_back('{cycle: cycle, bits: grant_bits, line: line});

      // the evicted line
      if ((way < 0) && victim.valid && tag_mem[c2_set][victim.way].valid &&
          (tag_mem[c2_set][victim.way].state != MesiI)) begin
        line_addr_t victim_line;
        logic [NumThreads-1:0] spilled;
        evictions++;
        victim_line = {tag_mem[c2_set][victim.way].tag, c2_set};
        if (tag_mem[c2_set][victim.way].state == MesiM) begin
          bit known;
          push_expect_t item;
          int key;
          key = shadow_key(c2_set, victim.way);
          item = '{cycle: cycle, line: victim_line, data: macro_line(c2_set, victim.way),
                   poison: '0, report: '0};
          if (dirty_shadow.exists(key)) begin
            item.data   = dirty_shadow[key].data;
            item.poison = dirty_shadow[key].poison;
            if (dirty_shadow[key].error) begin
              item.report.valid = 1'b1;
              item.report.uncorrectable = dirty_shadow[key].uncorrectable;
              item.report.set = c2_set;
              item.report.way = victim.way;
              item.report.word = WordIndexWidth'(dirty_shadow[key].word);
              item.report.syndrome = MaxCheckWidth'(dirty_shadow[key].syndrome);
              item.report.line_known = 1'b1;
              item.report.line = victim_line;
            end
          end else begin
            fail($sformatf("dirty way %0d of set %0d was not placed by the test", victim.way, c2_set));
          end
          push_expects.push_back(item);
          known = 0;
          foreach (pool[index]) if (pool[index] == victim_line) known = 1;
          if (!known) pool.push_back(victim_line);
        end
        spilled = tag_mem[c2_set][victim.way].read;
        for (int thread = 0; thread < NumThreads; thread++) begin
          if (spilled[thread] && (mode.overflow == OverflowSpill)) begin
            if (!sig_insert[thread] || (sig_insert_line != victim_line))
              fail("read-set victim not inserted into the signature");
          end
          if (spilled[thread] && (mode.overflow == OverflowAbort)) begin
            expect_abort(thread, CauseCapacity, victim_line);
          end
        end
        if ((mode.overflow != OverflowSpill) && (sig_insert != '0))
          fail("signature insert in abort mode");
        if ((sig_insert & ~spilled) != '0)
          fail("signature insert of a thread without R on the victim");
      end else if (sig_insert != '0) begin
        fail("signature insert without an eviction");
      end

      write_expects.push_back('{cycle: cycle, set: c2_set, way: ctrl_update.way,
                              data: entry.data, poison: entry.poison});
      dirty_shadow.delete(shadow_key(c2_set, ctrl_update.way));
      entry.installed = 1;
      open_entry.delete(entry.line);
      foreach (owns[index]) begin
        if (owns[index].entry == entry) owns[index].done = 1;
      end
    end
  endtask

  task automatic check_side_effects();
    // ownership grants
    if (own_grant != '0) begin
      int match;
      match = -1;
      foreach (grant_expects[index]) begin
        if ((match < 0) && (grant_expects[index].bits == own_grant) && (grant_expects[index].line == own_grant_line)) begin
          match = index;
        end
      end
      if (match < 0)
        fail($sformatf("unexpected ownership grant %b for line %h", own_grant, own_grant_line));
      else grant_expects.delete(match);
    end
    foreach (grant_expects[index]) begin
      if (cycle - grant_expects[index].cycle > 2) begin
        fail($sformatf("ownership grant for line %h missing", grant_expects[index].line));
        grant_expects.delete(index);
        break;
      end
    end

    // eviction pushes
    // the data of a poisoned word is not compared
    if (wb_push_valid[0]) begin
      logic [LineWidth-1:0] kept;
      if (!wb_push_ready[0]) fail("eviction pushed while the write-back buffer was full");
      kept = '1;
      if (push_expects.size() != 0) begin
        for (int word = 0; word < WordsPerLine; word++) begin
          if (push_expects[0].poison[word]) kept[word*WordWidth+:WordWidth] = '0;
        end
      end
      if ((push_expects.size() == 0) || (push_expects[0].line != wb_push[0].line) ||
          ((push_expects[0].data & kept) != (wb_push[0].data & kept)) ||
          (push_expects[0].poison != wb_push[0].poison) || wb_push[0].write_clean) begin
        fail($sformatf("unexpected write-back push of line %h", wb_push[0].line));
        if (push_expects.size() != 0)
          $display("  poison %b, expected %b", wb_push[0].poison, push_expects[0].poison);
      end
      if (push_expects.size() != 0) begin
        if (push_expects[0].report.valid)
          report_expects.push_back('{cycle: cycle + 1, report: push_expects[0].report});
        void'(push_expects.pop_front());
      end
    end

    // error reports, one cycle after the push
    if (fill_report.valid) begin
      reports_seen++;
      if ((report_expects.size() == 0) || (report_expects[0].cycle != cycle) ||
          (report_expects[0].report != fill_report)) begin
        fail($sformatf(
             "unexpected report word %0d syndrome %h uncorrectable %0d line %h",
             fill_report.word,
             fill_report.syndrome,
             fill_report.uncorrectable,
             fill_report.line
             ));
        if (report_expects.size() != 0)
          $display("  expected word %0d syndrome %h uncorrectable %0d line %h",
                   report_expects[0].report.word, report_expects[0].report.syndrome,
                   report_expects[0].report.uncorrectable, report_expects[0].report.line);
      end
      if (report_expects.size() != 0) void'(report_expects.pop_front());
    end
    if ((report_expects.size() != 0) && (report_expects[0].cycle < cycle)) begin
      fail($sformatf("report of line %h missing", report_expects[0].report.line));
      void'(report_expects.pop_front());
    end
    if ((push_expects.size() != 0) && (cycle - push_expects[0].cycle > 2)) begin
      fail($sformatf("write-back of dirty victim %h missing", push_expects[0].line));
      void'(push_expects.pop_front());
    end
    for (int port = 0; port < 2; port++) begin
      if (wb_push_valid[port] && wb_push_ready[port]) begin
        wb_c item;
        foreach (wbs[index]) begin
          if (wbs[index].line == wb_push[port].line) begin
            repeated_write_backs++;
            break;
          end
        end
        item = new();
        item.line = wb_push[port].line;
        item.data = wb_push[port].data;
        item.poison = wb_push[port].poison;
        item.clean = wb_push[port].write_clean;
        wbs.push_back(item);
      end
    end

    // fill data in the macros
    foreach (write_expects[index]) begin
      if (cycle - write_expects[index].cycle == 2) begin
        chunk_meta_t [ChunksPerLine-1:0] meta;
        if (macro_line(
                write_expects[index].set, write_expects[index].way
            ) != write_expects[index].data) begin
          fail($sformatf(
               "fill data not in the macros of set %0d way %0d",
               write_expects[index].set,
               write_expects[index].way
               ));
        end
        meta = line_meta(write_expects[index].set, write_expects[index].way);
        for (int word = 0; word < WordsPerLine; word++) begin
          logic poison;
          logic [DataCheckWidth-1:0] check;
          poison = write_expects[index].poison[word];
          check = data_check(poison, write_expects[index].data[word*WordWidth+:WordWidth]);
          if ((meta[word/WordsPerChunk][word%WordsPerChunk].poison != poison) ||
              (meta[word/WordsPerChunk][word%WordsPerChunk].check != check)) begin
            fail($sformatf(
                 "fill word %0d of set %0d way %0d stored poison %0d check %h, expected %0d %h",
                 word,
                 write_expects[index].set,
                 write_expects[index].way,
                 meta[word/WordsPerChunk][word%WordsPerChunk].poison,
                 meta[word/WordsPerChunk][word%WordsPerChunk].check,
                 poison,
                 check
                 ));
          end
        end
      end
    end
    while ((write_expects.size() != 0) && (cycle - write_expects[0].cycle >= 2))
      void'(write_expects.pop_front());

    // aborts raised; a request for a thread that is no longer active has no effect
    for (int thread = 0; thread < NumThreads; thread++) begin
      bit effective;
      effective = thread_active[thread] && !tx_abort[thread] && (last_abort[thread] < cycle - 1);
      if (abort_req[thread].valid && (abort_req[thread].cause == CauseError)) begin
        bit explained;
        explained = 0;
        foreach (replay_takes[index]) begin
          if ((replay_takes[index].cycle == cycle - 1) && (replay_takes[index].thread == thread) &&
              (replay_takes[index].line == abort_req[thread].line))
            explained = 1;
        end
        if (!explained)
          fail($sformatf("error abort of thread %0d line %h without a replay taken a cycle before",
                         thread, abort_req[thread].line));
        if (effective) begin
          abort_due[thread]  = 1;
          last_abort[thread] = cycle;
        end
        aborts_seen[thread][abort_req[thread].cause]++;
      end else if (abort_req[thread].valid) begin
        int match;
        match = -1;
        foreach (abort_expects[index]) begin
          if ((match < 0) && !abort_expects[index].seen && (abort_expects[index].thread == thread) &&
              (abort_expects[index].cause == abort_req[thread].cause) &&
              (abort_expects[index].line == abort_req[thread].line)) begin
            match = index;
          end
        end
        if (match >= 0) begin
          abort_expects[match].seen = 1;
        end else if (effective) begin
          fail($sformatf(
               "unexpected abort of thread %0d cause %s line %h",
               thread,
               abort_req[thread].cause.name(),
               abort_req[thread].line
               ));
          foreach (abort_expects[index]) begin
            $display("  expected: thread %0d cause %s line %h cycle %0d seen %0d",
                     abort_expects[index].thread, abort_expects[index].cause.name(),
                     abort_expects[index].line, abort_expects[index].cycle,
                     abort_expects[index].seen);
          end
        end
        if (effective) begin
          abort_due[thread]  = 1;
          last_abort[thread] = cycle;
        end
        aborts_seen[thread][abort_req[thread].cause]++;
      end
    end

    // A replay taken by a port leaves it in the next cycle, which must be the abort cycle. A
    // replay dropped in an abort cycle needs no abort of its own.
    foreach (replay_takes[index]) begin
      if ((replay_takes[index].cycle == cycle - 1) && !replay_takes[index].dropped) begin
        int thread;
        thread = replay_takes[index].thread;
        replay_checks++;
        if (!abort_req[thread].valid || (abort_req[thread].cause != CauseError))
          fail($sformatf("replay of thread %0d line %h leaves its port without an error abort",
                         thread, replay_takes[index].line));
      end
    end
    while ((replay_takes.size() != 0) && (replay_takes[0].cycle < cycle))
      void'(replay_takes.pop_front());

    // an expected abort may be left out once its thread has aborted for another cause
    foreach (abort_expects[index]) begin
      if (!abort_expects[index].seen && (cycle - abort_expects[index].cycle > 2)) begin
        if (last_abort[abort_expects[index].thread] < abort_expects[index].cycle - 1) begin
          fail($sformatf(
               "abort of thread %0d cause %s line %h missing",
               abort_expects[index].thread,
               abort_expects[index].cause.name(),
               abort_expects[index].line
               ));
        end
        abort_expects[index].seen = 1;
      end
    end
    while ((abort_expects.size() != 0) && abort_expects[0].seen) void'(abort_expects.pop_front());
  endtask

  task automatic check_responses();
    for (int port = 0; port < LoadPorts; port++) begin
      if (fill_rsp_valid[port] && fill_rsp_ready[port]) begin
        int key;
        bit dropped;
        target_c target;
        key = load_key(int'(fill_rsp[port].thread), int'(fill_rsp[port].id));
        responses++;
        if (!loads.exists(key) || loads[key].done) begin
          fail($sformatf(
               "response to thread %0d ID %0d that has no miss",
               fill_rsp[port].thread,
               fill_rsp[port].id
               ));
          continue;
        end
        target = loads[key];
        if (target.dead)
          fail($sformatf("response to a load of an aborted transaction (ID %0d)", target.id));

        // the port drops a transactional response that it takes in the abort cycle
        if (fill_rsp_tx[port] != target.entry.tx)
          fail($sformatf("response to thread %0d ID %0d flagged tx %0d, expected %0d",
                         target.thread, target.id, fill_rsp_tx[port], target.entry.tx));
        dropped = fill_rsp_tx[port] && tx_abort[target.thread];
        if (dropped) port_drops++;
        if (!target.entry.installed && !((target.entry.op == 2) && target.entry.filled)) begin
          fail("response before the install");
        end
        if (target.entry.poison[target.offset/8]) begin
          load_status_e expected;
          expected = target.entry.tx ? LoadReplay : LoadError;
          error_loads++;
          if ((fill_rsp[port].status != expected) || (fill_rsp[port].data != '0))
            fail($sformatf("load of a poisoned word answered %s with data %h, expected %s",
                           fill_rsp[port].status.name(), fill_rsp[port].data, expected.name()));
          if (target.entry.tx)
            replay_takes.push_back('{cycle, target.thread, target.entry.line, dropped});
        end else if (fill_rsp[port].status != LoadOk) begin
          fail("miss response with replay status");
        end else if (fill_rsp[port].data != load_data(target.entry.data, target.offset, target.size)) begin
          fail($sformatf(
               "response data %h, expected %h",
               fill_rsp[port].data,
               load_data(
                   target.entry.data, target.offset, target.size
               )
               ));
        end
        target.done = 1;
        loads.delete(key);
        id_busy[target.thread][target.id] = 0;
      end
    end
  endtask

  logic [LineWidth-1:0] wb_beat_data[int];
  logic [WordsPerLine-1:0] wb_beat_poison[int];
  bit [1:0] wb_beats[int];

  task automatic wb_complete(int txn);
    if (wb_by_txn.exists(txn) && wb_beats.exists(txn) && (wb_beats[txn] == 2'b11)) begin
      if (wb_beat_data[txn] != wb_by_txn[txn].data)
        fail($sformatf("write-back data of line %h", wb_by_txn[txn].line));
      if (wb_beat_poison[txn] != wb_by_txn[txn].poison)
        fail($sformatf("write-back poison %b of line %h, expected %b", wb_beat_poison[txn],
                       wb_by_txn[txn].line, wb_by_txn[txn].poison));
      wb_ack_at[txn] = cycle + 1 + $urandom_range(knobs.wb_ack_delay);
      wb_beats.delete(txn);
    end
  endtask

  task automatic check_write_backs();
    if (wb_req_valid && wb_req_ready) begin
      int  txn;
      wb_c item;
      txn = int'(wb_req.txn);
      if ((txn < 16) || (txn > 23)) fail($sformatf("write-back ID %0d", txn));
      foreach (wbs[index]) begin
        if ((item == null) && !wbs[index].sent && (wbs[index].line == line_of(wb_req.addr)))
          item = wbs[index];
        if (wbs[index].sent && !wbs[index].acked && (wbs[index].line == line_of(wb_req.addr))) begin
          fail($sformatf("second write-back of line %h before the WbAck", wbs[index].line));
        end
      end
      if (item == null) begin
        fail("write-back request without a push");
      end else begin
        if (wb_req.op != (item.clean ? ReqWriteClean : ReqWriteBack)) fail("write-back op");
        if ((wb_req.addr[OffsetWidth-1:0] != '0) || (wb_req.source != CoreId) || wb_req.tx)
          fail("write-back request fields");
        if (wb_by_txn.exists(txn)) fail("write-back ID in use");
        item.sent = 1;
        item.txn = txn;
        wb_by_txn[txn] = item;
        wb_complete(txn);
      end
    end
    if (wb_dat_valid && wb_dat_ready) begin
      int txn;
      txn = int'(wb_dat.id);
      if (wb_dat.snoop || (wb_dat.source != CoreId) || (wb_dat.mask != '1))
        fail("write-back beat fields");
      if (!wb_beats.exists(txn)) wb_beats[txn] = 2'b00;
      if (wb_dat.beat != wb_beats[txn][0]) fail("write-back beats out of order");
      wb_beat_data[txn][wb_dat.beat*BeatWidth+:BeatWidth] = wb_dat.data;
      wb_beat_poison[txn][wb_dat.beat*WordsPerBeat+:WordsPerBeat] = wb_dat.poison;
      wb_beats[txn][wb_dat.beat] = 1'b1;
      wb_complete(txn);
    end
    if (wb_ack_valid) begin
      wb_c item;
      item = wb_by_txn[int'(wb_ack_txn)];
      item.acked = 1;
      wb_by_txn.delete(int'(wb_ack_txn));
      wb_ack_at.delete(int'(wb_ack_txn));
      foreach (wbs[index]) begin
        if (wbs[index] == item) begin
          wbs.delete(index);
          break;
        end
      end
    end
  endtask

  task automatic check_views();
    // snoop lookup: youngest write-back of the line, pushes of this cycle included
    if (snoop_lookup) begin
      bit hit;
      logic [LineWidth-1:0] data;
      logic [WordsPerLine-1:0] poison;
      hit  = 0;
      data = '0;
      poison = '0;
      foreach (wbs[index]) begin
        if ((wbs[index].line == snoop_line) && !wbs[index].acked) begin
          hit  = 1;
          data = wbs[index].data;
          poison = wbs[index].poison;
        end
      end
      if (snoop_hit != hit) fail($sformatf("snoop lookup hit %0d, expected %0d", snoop_hit, hit));
      else if (hit && (snoop_data != data))
        fail("snoop lookup data is not the youngest write-back");
      else if (hit && (snoop_poison != poison))
        fail("snoop lookup poison is not that of the youngest write-back");
    end

    // probe
    begin
      entry_c entry;
      entry = open_entry.exists(probe_line) ? open_entry[probe_line] : null;
      if ((entry != null) && (entry.op != 2) && (entry.allocated != cycle)) begin
        if (!probe.hit || (probe.exclusive != (entry.op == 1)) ||
            (probe.tx != (entry.tx && !entry.dead)) || (probe.thread != thread_t'(entry.thread))) begin
          fail($sformatf(
               "probe of line %h: %b, entry op %0d tx %0d dead %0d thread %0d",
               probe_line,
               probe,
               entry.op,
               entry.tx,
               entry.dead,
               entry.thread
               ));
        end
      end else begin
        bit recent;
        recent = 0;
        foreach (entries[index]) begin
          if ((entries[index].line == probe_line) && lingering(entries[index])) recent = 1;
        end
        if (probe.hit && !recent)
          fail($sformatf("probe hit on line %h without an entry", probe_line));
      end
    end

    // transactional loads still waiting
    for (int thread = 0; thread < NumThreads; thread++) begin
      bit waiting;
      waiting = 0;
      foreach (loads[key]) begin
        if (loads[key].tx && !loads[key].dead && !loads[key].done && (loads[key].thread == thread) &&
            (loads[key].accepted != cycle)) begin
          waiting = 1;
        end
      end
      if (waiting && !tx_abort[thread] && !tx_loads_pending[thread]) begin
        fail($sformatf("transactional load of thread %0d waits but tx_loads_pending is low", thread
             ));
      end
    end
  endtask

  // transactions, retirement and the tag array, after the checks

  task automatic advance();
    bit commit_now[NumThreads];
    commit_now = '{default: 0};

    // aborts of this cycle
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (tx_abort[thread]) begin
        foreach (entries[index])
        if (entries[index].tx && (entries[index].thread == thread)) entries[index].dead = 1;
        foreach (loads[key])
        if (loads[key].tx && (loads[key].thread == thread)) loads[key].dead = 1;
        foreach (owns[index])
        if (owns[index].tx && (owns[index].thread == thread)) owns[index].dead = 1;
        thread_active[thread]  = 0;
        thread_aborted[thread] = 1;
        if (last_abort[thread] < cycle - 1) last_abort[thread] = cycle;
        thread_epoch[thread] = (thread_epoch[thread] + 1) % 8;
        abort_due[thread] = 0;
        ack_due[thread] = cycle + 2 + $urandom_range(6);
      end else if (thread_aborted[thread] && (cycle >= ack_due[thread])) begin
        thread_aborted[thread] = 0;
      end else if (thread_active[thread] && !abort_due[thread] && chance(knobs.end_percent)) begin
        bit pending;
        pending = 0;
        foreach (loads[key])
        if (loads[key].tx && !loads[key].dead && (loads[key].thread == thread)) pending = 1;
        foreach (owns[index])
        if (owns[index].tx && !owns[index].dead && !owns[index].done && (owns[index].thread == thread))
          pending = 1;
        if (chance(knobs.abort_percent)) begin
          abort_due[thread] = 1;
        end else if (!pending && !tx_loads_pending[thread]) begin
          thread_active[thread] = 0;
          commit_now[thread] = 1;
        end
      end else if (!thread_active[thread] && !thread_aborted[thread] && stimulus_on &&
                   knobs.threads[thread] && chance(
              knobs.begin_percent
          )) begin
        bit own_waiting;
        own_waiting = 0;
        foreach (owns[index])
        if (!owns[index].dead && !owns[index].done && (owns[index].thread == thread))
          own_waiting = 1;
        if (!own_waiting) begin
          thread_active[thread] = 1;
          thread_stamp[thread]  = longint'(cycle) + 1;
        end
      end
    end

    // tag array state: the install of this cycle, then flash invalidation of aborts
    for (int set = 0; set < SetCount; set++) begin
      for (int way = 0; way < WayCount; way++) begin
        tag_entry_t entry;
        entry = tag_mem[set][way];
        if (ctrl_update.valid && (ctrl_update.set == set_t'(set)) && (ctrl_update.way == way_t'(way))) begin
          entry.valid = 1'b1;
          if (ctrl_update.tag_write) entry.tag = ctrl_update.tag;
          if (ctrl_update.state_write) entry.state = ctrl_update.state;
          entry.read  = (entry.read & ~ctrl_update.read_clear) | ctrl_update.read_set;
          entry.write = (entry.write & ~ctrl_update.write_clear) | ctrl_update.write_set;
        end
        for (int thread = 0; thread < NumThreads; thread++) begin
          if (commit_now[thread]) begin
            entry.read[thread]  = 1'b0;
            entry.write[thread] = 1'b0;
          end
          if (tx_abort[thread]) begin
            entry.read[thread] = 1'b0;
            if (entry.write[thread]) begin
              entry.state = MesiI;
              entry.valid = 1'b0;
              entry.write[thread] = 1'b0;
            end
          end
        end
        if (entry != tag_mem[set][way]) tag_mem[set][way] <= entry;
      end
    end

    // retire finished entries
    foreach (entries[index]) begin
      entry_c entry;
      entry = entries[index];
      if (!entry.retired) begin
        bit complete;
        complete = entry.cancelled || ((entry.op == 2) ? entry.filled : entry.acked);
        if (complete && resolved(entry, loads, owns)) begin
          entry.retired = 1;
          entry.retired_cycle = cycle;
          if (open_entry.exists(entry.line) && (open_entry[entry.line] == entry))
            open_entry.delete(entry.line);
          foreach (loads[key]) begin
            if ((loads[key].entry == entry) && loads[key].dead) begin
              id_busy[loads[key].thread][loads[key].id] = 0;
              loads.delete(key);
            end
          end
          for (int position = owns.size() - 1; position >= 0; position--) begin
            if (owns[position].entry == entry) owns.delete(position);
          end
        end
      end
    end
    while ((entries.size() != 0) && entries[0].retired && !lingering(
        entries[0]
    ))
      void'(entries.pop_front());
  endtask

  // A dirty line, some words poisoned and some codewords with one or two flipped bits. The
  // shadow keeps what the eviction must push and report.
  function automatic line_write_t dirty_line(set_t set, way_t way, logic [LineWidth-1:0] data);
    line_write_t item;
    dirty_shadow_t shadow;
    item.set = set;
    item.way = way;
    item.data = data;
    shadow = '{data: data, poison: '0, error: 0, uncorrectable: 0, word: 0, syndrome: 0};
    for (int word = 0; word < WordsPerLine; word++) begin
      logic [DataCodeWidth-1:0] code;
      logic poison;
      poison = error_chance(knobs.poison_percent);
      shadow.poison[word] = poison;
      code = {data_check(poison, data[word*WordWidth+:WordWidth]), poison,
              data[word*WordWidth+:WordWidth]};
      if (error_chance(knobs.flip_percent)) begin
        int first;
        int second;
        bit two;
        int syndrome;
        first = $urandom_range(DataCodeWidth - 1);
        second = first;
        two = chance(knobs.double_percent);
        if (two) begin
          while (second == first) second = $urandom_range(DataCodeWidth - 1);
        end
        code[first] = !code[first];
        syndrome = code_column(first);
        if (two) begin
          code[second] = !code[second];
          syndrome ^= code_column(second);
          shadow.poison[word] = 1'b1;
          double_flips++;
        end
        flipped_words++;
        if (!shadow.error) begin
          shadow.error = 1;
          shadow.uncorrectable = two;
          shadow.word = word;
          shadow.syndrome = syndrome;
        end
      end
      item.data[word*WordWidth+:WordWidth] = code[WordWidth-1:0];
      item.meta[word/WordsPerChunk][word%WordsPerChunk].poison = code[WordWidth];
      item.meta[word/WordsPerChunk][word%WordsPerChunk].check = code[DataPayloadWidth+:DataCheckWidth];
    end
    dirty_shadow[shadow_key(set, way)] = shadow;
    return item;
  endfunction

  // test sequencing

  task automatic reset_all();
    rst_n = 1'b0;
    stimulus_on = 0;
    entries.delete();
    open_entry.delete();
    txn_entry.delete();
    loads.delete();
    owns.delete();
    reads.delete();
    beat_queue.delete();
    wbs.delete();
    wb_by_txn.delete();
    wb_ack_at.delete();
    wb_beat_data.delete();
    wb_beats.delete();
    grant_expects.delete();
    push_expects.delete();
    write_expects.delete();
    abort_expects.delete();
    report_expects.delete();
    dirty_shadow.delete();
    wb_beat_poison.delete();
    replay_takes.delete();
    txn_busy = '{default: 0};
    id_busy = '{default: '{default: 0}};
    max_sent = 0;
    max_sent_thread = '{default: 0};
    for (int thread = 0; thread < NumThreads; thread++) begin
      thread_active[thread] = 0;
      thread_aborted[thread] = 0;
      thread_epoch[thread] = 0;
      thread_stamp[thread] = 0;
      abort_due[thread] = 0;
      last_request[thread] = -1000;
      last_abort[thread] = -1000;
    end
    for (int index = 0; index < 3; index++) begin
      requests[index] = '0;
      inject[index].delete();
    end
    load_miss = '0;
    drain_miss = '0;
    fab_req_ready = 0;
    fill_dat_valid = 0;
    fill_dat = '0;
    cancel_valid = 0;
    cancel_txn = '0;
    comp_ack_ready = 0;
    grant_allow = 0;
    fill_rsp_ready = '0;
    tx_abort = '0;
    wb_push_valid[1] = 0;
    wb_push[1] = '0;
    wb_req_ready = 0;
    wb_dat_ready = 0;
    wb_ack_valid = 0;
    wb_ack_txn = '0;
    snoop_lookup = 0;
    snoop_line = '0;
    probe_line = '0;
    mode = knobs.mode;
    tag_clear = 1;

    // request pool: few sets, so lines meet in a set
    pool.delete();
    device_pool.delete();
    while (pool.size() < knobs.lines) begin
      line_addr_t line;
      bit fresh;
      line  = {tag_t'($urandom_range(63)), set_t'($urandom_range(knobs.sets - 1) * 8 + 3)};
      fresh = 1;
      foreach (pool[index]) if (pool[index] == line) fresh = 0;
      if (fresh) pool.push_back(line);
    end
    for (int index = 0; index < 4; index++)
      device_pool.push_back({tag_t'(32'h400_0000 + index), set_t'(index)});

    // dirty lines outside the pool in the same sets
    for (int index = 0; index < knobs.dirty_lines; index++) begin
      set_t set;
      way_t way;
      logic [LineWidth-1:0] data;
      set = set_t'($urandom_range(knobs.sets - 1) * 8 + 3);
      way = way_t'($urandom_range(WayCount - 1));
      for (int word = 0; word < LineWidth / 32; word++) data[word*32+:32] = $urandom;
      tag_writes.push_back(
          '{set, way,
          '{valid: 1'b1, tag: tag_t'(32'h100_0000 + index), state: MesiM, read: '0, write: '0}
          });
      line_writes.push_back(dirty_line(set, way, data));
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  bit cycle_checks;

  // lines placed by reset and by directed tests
  bit tag_clear;

  always @(posedge clk) begin
    if (tag_clear) begin
      for (int set = 0; set < SetCount; set++) begin
        for (int way = 0; way < WayCount; way++) tag_mem[set][way] <= '0;
      end
      tag_clear = 0;
    end else begin
      while (tag_writes.size() != 0) begin
        tag_write_t item;
        item = tag_writes.pop_front();
        tag_mem[item.set][item.way] <= item.entry;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cycle_checks) begin
      check_cycle();
      advance();
    end
    cycle++;
  end

  int seed;
  int reseed;

  // every test starts from its own seed, whichever tests ran before it
  always @(negedge clk) begin
    if (reseed != 0) begin
      void'($urandom(reseed));
      reseed = 0;
    end
    if (rst_n && cycle_checks) drive();
  end

  // directed scenarios: a set whose eight ways hold write-set lines
  localparam set_t FullSet = 7'd3;

  function automatic miss_req_t directed_load(int thread, line_addr_t line, bit tx, int id);
    miss_req_t request;
    request = '0;
    request.valid = 1'b1;
    request.kind = MissLoad;
    request.thread = thread_t'(thread);
    request.tx = tx;
    request.epoch = epoch_t'(thread_epoch[thread]);
    request.id = load_id_t'(id);
    request.addr = {line, 6'h08};
    request.size = SizeDouble;
    return request;
  endfunction

  task automatic place_write(int way, int thread);
    tag_writes.push_back('{FullSet, way_t'(way),
                         '{
                             valid: 1'b1,
                             tag: tag_t'(32'h300 + way),
                             state: MesiE,
                             read: '0,
                             write: (thread == 0) ? 2'b01 : 2'b10
                         }
                         });
  endtask

  task automatic fill_set_with_writes(int thread);
    for (int way = 0; way < WayCount; way++) place_write(way, thread);
  endtask

  task automatic scenario();
    line_addr_t line;
    line = {tag_t'(27'h55), FullSet};
    case (knobs.name)
      // a plain miss finds only write-set lines of the other thread: that thread aborts
      "no_way": begin
        thread_active[1] = 1;
        thread_stamp[1]  = 10;
        fill_set_with_writes(1);
        repeat (3) @(posedge clk);
        inject[0].push_back(directed_load(0, line, 0, 1));
        repeat (200) @(posedge clk);
        if (aborts_seen[1][CauseCapacity] != 1) fail("thread 1 was not aborted for capacity once");
        if (installs != 1) fail("the line was not installed after the abort");
      end
      // a transactional miss finds no way: its own thread aborts and the dead fill is dropped
      "no_way_tx": begin
        thread_active[0] = 1;
        thread_stamp[0]  = 20;
        thread_active[1] = 1;
        thread_stamp[1]  = 10;
        fill_set_with_writes(1);
        repeat (3) @(posedge clk);
        inject[0].push_back(directed_load(0, line, 1, 2));
        repeat (200) @(posedge clk);
        if (aborts_seen[0][CauseCapacity] != 1) fail("thread 0 was not aborted for capacity once");
        if (aborts_seen[1][CauseCapacity] != 0)
          fail("thread 1 was aborted for another thread's miss");
        if (drops != 1) fail("the dead fill was not dropped");
      end
      // a plain miss of a thread that began a transaction after the miss: only the thread with
      // W lines in the set aborts
      "no_way_bystander": begin
        thread_active[1] = 1;
        thread_stamp[1]  = 10;
        fill_set_with_writes(1);
        repeat (3) @(posedge clk);
        inject[0].push_back(directed_load(0, line, 0, 3));
        repeat (3) @(posedge clk);
        thread_active[0] = 1;
        thread_stamp[0]  = 30;
        repeat (200) @(posedge clk);
        if (aborts_seen[1][CauseCapacity] != 1) fail("thread 1 was not aborted for capacity once");
        if (aborts_seen[0][CauseCapacity] != 0)
          fail("thread 0 was aborted without a W line in the set");
        if (installs != 1) fail("the line was not installed after the abort");
      end
      // the same, but the write-set lines belong to the requester's own new transaction
      "no_way_own_writes": begin
        thread_active[1] = 1;
        thread_stamp[1]  = 10;
        repeat (3) @(posedge clk);
        inject[0].push_back(directed_load(0, line, 0, 5));
        repeat (3) @(posedge clk);
        thread_active[0] = 1;
        thread_stamp[0]  = 30;
        fill_set_with_writes(0);
        repeat (200) @(posedge clk);
        if (aborts_seen[0][CauseCapacity] != 1) fail("thread 0 was not aborted for capacity once");
        if (aborts_seen[1][CauseCapacity] != 0)
          fail("thread 1 was aborted without a W line in the set");
        if (installs != 1) fail("the line was not installed after the abort");
      end
      // an upgrade of a line with the other thread's R bit: the reader aborts, the writer gets W
      "upgrade": begin
        thread_active[0] = 1;
        thread_stamp[0]  = 20;
        thread_active[1] = 1;
        thread_stamp[1]  = 10;
        tag_writes.push_back(
            '{FullSet, 3'd2,
            '{valid: 1'b1, tag: tag_of(line), state: MesiS, read: 2'b10, write: 2'b00}});
        repeat (3) @(posedge clk);
        begin
          miss_req_t request;
          request = directed_load(0, line, 1, 0);
          request.kind = MissOwn;
          inject[2].push_back(request);
          repeat (2) @(posedge clk);
          inject[1].push_back(directed_load(0, line, 1, 4));
        end
        repeat (200) @(posedge clk);
        if (aborts_seen[1][CauseConflict] != 1) fail("the reader was not aborted");
        if (tag_mem[FullSet][2].write != 2'b01) fail("the writer did not get its W bit");
        if (tag_mem[FullSet][2].state != MesiE) fail("the upgrade did not make the line E");
      end
      // the same upgrade in older-wins mode against an older reader: the writer aborts, no W
      "upgrade_older": begin
        thread_active[0] = 1;
        thread_stamp[0]  = 20;
        thread_active[1] = 1;
        thread_stamp[1]  = 10;
        tag_writes.push_back(
            '{FullSet, 3'd2,
            '{valid: 1'b1, tag: tag_of(line), state: MesiS, read: 2'b10, write: 2'b00}});
        repeat (3) @(posedge clk);
        begin
          miss_req_t request;
          request = directed_load(0, line, 1, 0);
          request.kind = MissOwn;
          inject[2].push_back(request);
        end
        repeat (200) @(posedge clk);
        if (aborts_seen[0][CauseConflict] != 1) fail("the refused writer was not aborted");
        if (aborts_seen[1][CauseConflict] != 0) fail("the older reader was aborted");
        if (tag_mem[FullSet][2].write != 2'b00) fail("a refused upgrade set W");
        if (tag_mem[FullSet][2].state != MesiE)
          fail("the refused upgrade did not install the line");
      end
      // a ReadUnique fill into a new way meets the other thread's signature: the reader aborts
      "install_signature": begin
        thread_active[0] = 1;
        thread_stamp[0]  = 20;
        thread_active[1] = 1;
        thread_stamp[1]  = 10;
        repeat (3) @(posedge clk);
        sig_lines[1][line] = 1;
        begin
          miss_req_t request;
          request = directed_load(0, line, 1, 0);
          request.kind = MissOwn;
          inject[2].push_back(request);
        end
        repeat (200) @(posedge clk);
        if (aborts_seen[1][CauseConflict] != 1) fail("the spilled reader was not aborted");
        if (aborts_seen[0][CauseConflict] != 0) fail("the writer was aborted");
        if (find_way(line) < 0) fail("the line was not installed");
        else if (tag_mem[FullSet][find_way(line)].write != 2'b01)
          fail("the writer did not get its W bit");
      end
      // the same in older-wins mode against an older reader: the writer aborts, no W
      "install_signature_older": begin
        thread_active[0] = 1;
        thread_stamp[0]  = 20;
        thread_active[1] = 1;
        thread_stamp[1]  = 10;
        repeat (3) @(posedge clk);
        sig_lines[1][line] = 1;
        begin
          miss_req_t request;
          request = directed_load(0, line, 1, 0);
          request.kind = MissOwn;
          inject[2].push_back(request);
        end
        repeat (200) @(posedge clk);
        if (aborts_seen[0][CauseConflict] != 1) fail("the refused writer was not aborted");
        if (aborts_seen[1][CauseConflict] != 0) fail("the older reader was aborted");
        if (find_way(line) < 0) fail("the line was not installed");
        else if (tag_mem[FullSet][find_way(line)].write != 2'b00)
          fail("a refused install set W");
      end
      // overlapping masks: ways 2 and 3 are in both masks and hold thread 1's W lines, ways 0
      // and 1 hold thread 0's, so a plain miss of thread 0 aborts both writers
      "no_way_overlap": begin
        thread_active[1] = 1;
        thread_stamp[1]  = 10;
        repeat (3) @(posedge clk);
        inject[0].push_back(directed_load(0, line, 0, 6));
        repeat (3) @(posedge clk);
        thread_active[0] = 1;
        thread_stamp[0]  = 30;
        for (int way = 0; way < 4; way++) place_write(way, (way < 2) ? 0 : 1);
        repeat (200) @(posedge clk);
        if (aborts_seen[0][CauseCapacity] != 1) fail("thread 0 was not aborted for capacity once");
        if (aborts_seen[1][CauseCapacity] != 1) fail("thread 1 was not aborted for capacity once");
        if (find_way(line) < 0) fail("the line was not installed after the aborts");
        else if (find_way(line) > 3) fail("the line was installed outside thread 0's mask");
      end
      // the same with thread 1's W lines only outside thread 0's mask: thread 1 is left alone
      "no_way_overlap_bystander": begin
        thread_active[1] = 1;
        thread_stamp[1]  = 10;
        repeat (3) @(posedge clk);
        inject[0].push_back(directed_load(0, line, 0, 7));
        repeat (3) @(posedge clk);
        thread_active[0] = 1;
        thread_stamp[0]  = 30;
        for (int way = 0; way < WayCount; way++) place_write(way, (way < 4) ? 0 : 1);
        repeat (200) @(posedge clk);
        if (aborts_seen[0][CauseCapacity] != 1) fail("thread 0 was not aborted for capacity once");
        if (aborts_seen[1][CauseCapacity] != 0)
          fail("thread 1 was aborted for W lines outside thread 0's mask");
        if (find_way(line) < 0) fail("the line was not installed after the abort");
      end
      default: fail("unknown scenario");
      // a held transactional response is taken in its thread's abort cycle, and the port drops it
      "abort_take": begin
        thread_active[0] = 1;
        thread_stamp[0]  = 20;
        knobs.rsp_ready_percent = 0;
        repeat (3) @(posedge clk);
        inject[0].push_back(directed_load(0, line, 1, 6));
        for (int count = 0; (count < 300) && (fill_rsp_valid == '0); count++) @(posedge clk);
        if (fill_rsp_valid == '0) fail("no response was presented");
        repeat (2) @(posedge clk);
        knobs.rsp_ready_percent = 100;
        abort_due[0] = 1;
        repeat (200) @(posedge clk);
        if (port_drops != 1) fail("the response was not taken in the abort cycle");
      end
      // a replay of a poisoned fill word waits for its port: the error abort follows the take
      "poison_replay": begin
        thread_active[0] = 1;
        thread_stamp[0]  = 20;
        knobs.rsp_ready_percent = 0;
        knobs.poison_percent = 100;
        repeat (3) @(posedge clk);
        inject[0].push_back(directed_load(0, line, 1, 7));
        for (int count = 0; (count < 300) && (fill_rsp_valid == '0); count++) @(posedge clk);
        if (fill_rsp_valid == '0) fail("no response was presented");
        repeat (4) @(posedge clk);
        if (aborts_seen[0][CauseError] != 0)
          fail("the error abort came before the replay was taken");
        knobs.rsp_ready_percent = 100;
        repeat (200) @(posedge clk);
        if (aborts_seen[0][CauseError] != 1) fail("thread 0 was not aborted with cause error once");
        if (replay_checks != 1) fail("the replay did not leave its port in the abort cycle");
      end
    endcase
  endtask

  // run one test: traffic, then drain until every entry has ended
  task automatic run_test(knobs_t test_knobs, output bit passed);
    int start_errors;
    int wait_cycles;
    knobs = test_knobs;
    start_errors = errors;
    test_errors = 0;
    installs = 0;
    evictions = 0;
    responses = 0;
    merges = 0;
    refusals = 0;
    cancels = 0;
    drops = 0;
    deferred = 0;
    port_drops = 0;
    replay_checks = 0;
    aborts_seen = '{default: '{default: 0}};
    held_misses = 0;
    repeated_write_backs = 0;
    wb_full_cycles = 0;
    flipped_words = 0;
    double_flips = 0;
    poisoned_fills = 0;
    error_loads = 0;
    reports_seen = 0;
    cycle_checks = 0;
    test_index++;
    void'($urandom(seed * 1000 + test_index));
    reset_all();
    reseed = seed * 1000 + test_index + 500;
    cycle_checks = 1;
    stimulus_on = 1;
    // a reset in mid-traffic forgets everything on both sides, then traffic starts again
    if (knobs.reset_at > 0) begin
      repeat (knobs.reset_at) @(posedge clk);
      cycle_checks = 0;
      reset_all();
      cycle_checks = 1;
      stimulus_on  = 1;
    end
    if (knobs.cycles > 0) begin
      repeat (knobs.cycles) @(posedge clk);
    end else begin
      scenario();
    end
    stimulus_on = 0;
    wait_cycles = 0;
    forever begin
      bit open;
      open = 0;
      foreach (entries[index]) if (!entries[index].retired) open = 1;
      if (!open && (wbs.size() == 0) && (beat_queue.size() == 0) && (reads.size() == 0) && (wait_cycles >= 20))
        break;
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 5000) begin
        fail("traffic did not drain");
        foreach (entries[index]) begin
          if (!entries[index].retired) begin
            $display(
                "  open entry line %h op %0d sent %0d filled %0d installed %0d acked %0d dead %0d",
                entries[index].line, entries[index].op, entries[index].sent, entries[index].filled,
                entries[index].installed, entries[index].acked, entries[index].dead);
          end
        end
        break;
      end
    end
    foreach (loads[key]) begin
      if (!loads[key].dead)
        fail($sformatf("load ID %0d of thread %0d never answered", loads[key].id, loads[key].thread
             ));
    end
    if (tx_loads_pending != '0) fail("tx_loads_pending high with no load waiting");
    if (fill_rsp_valid != '0) fail("response left over");
    if (wb_busy != '0) fail("write-back buffer not empty after its WbAcks");
    cycle_checks = 0;
    if ((knobs.name == "wb_full") && (wb_full_cycles == 0))
      fail("the write-back buffer never filled up");
    if ((knobs.name == "write_backs") && ((held_misses == 0) || (repeated_write_backs == 0))) begin
      fail($sformatf(
           "no miss met a write-back of its line (%0d) or no line was written back twice (%0d)",
           held_misses,
           repeated_write_backs
           ));
    end
    if ((knobs.name == "evict_errors") &&
        ((reports_seen == 0) || (double_flips == 0) || (evictions == 0))) begin
      fail($sformatf("no report (%0d) or no double flip (%0d) was met", reports_seen, double_flips));
    end
    if ((knobs.name == "poison_fills") && ((poisoned_fills == 0) || (error_loads == 0)))
      fail($sformatf("no poisoned fill (%0d) or no load of a poisoned word (%0d)", poisoned_fills,
                     error_loads));
    passed = errors == start_errors;
    if (knobs.flip_percent + knobs.poison_percent != 0)
      $display("%-16s flipped words %0d (%0d double), poisoned fills %0d, error loads %0d, reports %0d",
               knobs.name, flipped_words, double_flips, poisoned_fills, error_loads, reports_seen);
    if (knobs.poison_percent != 0)
      $display("%-16s replays checked against their abort %0d", knobs.name, replay_checks);
    $display(
        "%-16s %s  installs %0d evictions %0d responses %0d merges %0d refusals %0d cancels %0d drops %0d deferred %0d held %0d repeated %0d max in flight %0d (%0d/%0d)",
        knobs.name, passed ? "pass" : "FAIL", installs, evictions, responses, merges, refusals,
        cancels, drops, deferred, held_misses, repeated_write_backs, max_sent, max_sent_thread[0],
        max_sent_thread[1]);
  endtask

  function automatic knobs_t base_knobs(string name);
    knobs_t value;
    value.name = name;
    value.cycles = 3000;
    value.request_percent = '{30, 30, 10};
    value.port_thread = '{-1, -1, -1};
    value.device_percent = 5;
    value.begin_percent = 2;
    value.end_percent = 2;
    value.abort_percent = 30;
    value.lines = 24;
    value.sets = 4;
    value.fill_delay_min = 4;
    value.fill_delay_max = 40;
    value.exclusive_percent = 50;
    value.cancel_percent = 0;
    value.req_ready_percent = 80;
    value.ack_ready_percent = 80;
    value.rsp_ready_percent = 70;
    value.grant_percent = 70;
    value.wb_ready_percent = 80;
    value.wb_ack_delay = 10;
    value.push_percent = 0;
    value.snoop_percent = 20;
    value.threads = 2'b11;
    value.dirty_lines = 0;
    value.poison_percent = 0;
    value.flip_percent = 0;
    value.double_percent = 0;
    value.reset_at = 0;
    value.mode = '0;
    value.mode.budget = 11'd256;
    value.mode.way_mask = 16'hffff;
    return value;
  endfunction

  // knobs of the directed cases
  function automatic knobs_t directed_knobs(string name);
    knobs_t value;
    value = base_knobs(name);
    value.cycles = 0;
    value.request_percent = '{0, 0, 0};
    value.begin_percent = 0;
    value.end_percent = 0;
    value.snoop_percent = 0;
    return value;
  endfunction

  int passed_count;
  int failed_count;
  int test_index;

  string only;

  task automatic tally(knobs_t test_knobs);
    bit passed;
    if ((only != "") && (only != test_knobs.name)) begin
      test_index++;
      return;
    end
    run_test(test_knobs, passed);
    if (passed) passed_count++;
    else failed_count++;
  endtask

  initial begin
    knobs_t test;
    knobs_t tests[$];
    errors = 0;
    cycle = 0;
    passed_count = 0;
    failed_count = 0;
    cycle_checks = 0;
    victim_seed = '0;
    c2_valid = 0;
    c2_set = '0;
    macro_rdata = '0;
    macro_rmeta = '0;
    wb_push_valid = '0;
    wb_push = '0;
    if (!$value$plusargs("test=%s", only)) only = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    errors = 0;
    test_index = 0;
    reseed = 0;

    // plain loads of one thread, no transactions
    test = base_knobs("loads");
    test.threads = 2'b01;
    test.begin_percent = 0;
    test.request_percent = '{40, 40, 0};
    test.device_percent = 0;
    tests.push_back(test);

    // many loads to few lines: merging and full target lists
    test = base_knobs("merging");
    test.lines = 3;
    test.sets = 1;
    test.begin_percent = 0;
    test.request_percent = '{60, 60, 10};
    test.fill_delay_min = 20;
    test.fill_delay_max = 80;
    tests.push_back(test);

    // DR-13: one thread alone fills all entries, two threads keep their reserve
    test = base_knobs("alone");
    test.threads = 2'b01;
    test.begin_percent = 0;
    test.lines = 64;
    test.sets = 16;
    test.request_percent = '{80, 0, 0};
    test.device_percent = 0;
    test.fill_delay_min = 150;
    test.fill_delay_max = 200;
    test.cycles = 600;
    tests.push_back(test);

    test = base_knobs("reservation");
    test.lines = 64;
    test.sets = 16;
    test.begin_percent = 0;
    test.request_percent = '{90, 4, 0};
    test.port_thread = '{0, 1, -1};
    test.device_percent = 0;
    test.fill_delay_min = 150;
    test.fill_delay_max = 200;
    test.cycles = 600;
    tests.push_back(test);

    // transactions with aborts: dead targets, R and W on install, ownership
    test = base_knobs("transactions");
    test.begin_percent = 5;
    test.end_percent = 3;
    test.abort_percent = 40;
    test.request_percent = '{30, 30, 20};
    tests.push_back(test);

    // evictions of dirty and read-set lines, spill mode
    test = base_knobs("evict_spill");
    test.lines = 40;
    test.sets = 2;
    test.dirty_lines = 12;
    test.begin_percent = 6;
    test.end_percent = 1;
    test.abort_percent = 10;
    test.mode.overflow = OverflowSpill;
    test.push_percent = 3;
    tests.push_back(test);

    test = base_knobs("evict_abort");
    test.lines = 40;
    test.sets = 2;
    test.dirty_lines = 12;
    test.begin_percent = 6;
    test.end_percent = 1;
    test.abort_percent = 10;
    test.mode.overflow = OverflowAbort;
    tests.push_back(test);

    // way masks
    test = base_knobs("way_masks");
    test.lines = 40;
    test.sets = 2;
    test.dirty_lines = 6;
    test.mode.capacity = CapacityWayMasks;
    test.mode.way_mask = 16'h0f70;
    tests.push_back(test);

    // Cancel of transactional requests
    test = base_knobs("cancel");
    test.mode.policy = PolicyOlderWins;
    test.begin_percent = 8;
    test.end_percent = 1;
    test.abort_percent = 20;
    test.cancel_percent = 30;
    tests.push_back(test);

    // device loads
    test = base_knobs("device");
    test.begin_percent = 0;
    test.device_percent = 40;
    tests.push_back(test);

    // write-backs against misses of the same line, snoop lookups
    test = base_knobs("write_backs");
    test.lines = 12;
    test.sets = 2;
    test.dirty_lines = 10;
    test.push_percent = 10;
    test.snoop_percent = 60;
    test.wb_ack_delay = 60;
    test.wb_ready_percent = 40;
    tests.push_back(test);

    // a full write-back buffer shared by evictions and write-clean copies
    test = base_knobs("wb_full");
    test.lines = 48;
    test.sets = 2;
    test.dirty_lines = 16;
    test.push_percent = 30;
    test.wb_ack_delay = 150;
    test.request_percent = '{50, 50, 10};
    tests.push_back(test);

    // reset under traffic
    test = base_knobs("reset_traffic");
    test.lines = 30;
    test.sets = 3;
    test.dirty_lines = 8;
    test.begin_percent = 5;
    test.cancel_percent = 10;
    test.push_percent = 5;
    test.reset_at = 700;
    test.cycles = 1500;
    tests.push_back(test);

    // everything with heavy back-pressure
    test = base_knobs("backpressure");
    test.lines = 30;
    test.sets = 3;
    test.dirty_lines = 8;
    test.begin_percent = 5;
    test.cancel_percent = 10;
    test.push_percent = 5;
    test.req_ready_percent = 30;
    test.ack_ready_percent = 30;
    test.rsp_ready_percent = 20;
    test.grant_percent = 25;
    test.wb_ready_percent = 30;
    test.mode.overflow = OverflowSpill;
    tests.push_back(test);

    // poisoned fill words: installed with their poison, loads answered with an error or replayed
    test = base_knobs("poison_fills");
    test.begin_percent = 5;
    test.end_percent = 2;
    test.abort_percent = 20;
    test.request_percent = '{40, 40, 10};
    test.device_percent = 10;
    test.poison_percent = 15;
    tests.push_back(test);

    // dirty victims with poisoned words and flipped codeword bits, write-clean copies with poison
    test = base_knobs("evict_errors");
    test.lines = 40;
    test.sets = 2;
    test.dirty_lines = 16;
    test.poison_percent = 10;
    test.flip_percent = 25;
    test.double_percent = 40;
    test.push_percent = 10;
    test.snoop_percent = 40;
    tests.push_back(test);

    // directed capacity and conflict cases
    test = directed_knobs("no_way");
    tests.push_back(test);
    test.name = "no_way_tx";
    tests.push_back(test);
    test.name = "no_way_bystander";
    tests.push_back(test);
    test.name = "no_way_own_writes";
    tests.push_back(test);
    test.name = "upgrade";
    tests.push_back(test);
    test.name = "upgrade_older";
    test.mode.policy = PolicyOlderWins;
    tests.push_back(test);
    test.name = "install_signature";
    test.mode.policy = PolicyRequesterWins;
    test.mode.overflow = OverflowSpill;
    tests.push_back(test);
    test.name = "install_signature_older";
    test.mode.policy = PolicyOlderWins;
    tests.push_back(test);
    test.name = "no_way_overlap";
    test.mode.policy = PolicyRequesterWins;
    test.mode.overflow = OverflowAbort;
    test.mode.capacity = CapacityWayMasks;
    test.mode.way_mask[0] = 8'h0F;
    test.mode.way_mask[1] = 8'hFC;
    tests.push_back(test);
    test.name = "no_way_overlap_bystander";
    tests.push_back(test);

    // directed response cases around an abort
    test = directed_knobs("abort_take");
    tests.push_back(test);
    test.name = "poison_replay";
    tests.push_back(test);

    // One call of tally, because Verilator copies a task with all it calls into every call site.
    foreach (tests[index]) begin
      tally(tests[index]);
      if ((only != "") && (only != tests[index].name)) continue;
      if ((tests[index].name == "alone") && (max_sent != EntryCount)) begin
        failed_count++;
        passed_count--;
        $display("ERROR alone: a single thread reached %0d misses in flight, expected %0d",
                 max_sent, EntryCount);
      end
      // the share of each thread is checked at every allocation, this checks that both shares are reached
      if ((tests[index].name == "reservation") &&
          ((max_sent_thread[0] < EntryCount - Reserved) || (max_sent_thread[1] < Reserved))) begin
        failed_count++;
        passed_count--;
        $display("ERROR reservation: %0d and %0d misses in flight, expected at least %0d and %0d",
                 max_sent_thread[0], max_sent_thread[1], EntryCount - Reserved, Reserved);
      end
    end

    $display("%0d passed, %0d failed", passed_count, failed_count);
    $finish;
  end

endmodule

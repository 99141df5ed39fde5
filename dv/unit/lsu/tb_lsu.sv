module tb_lsu;
  import ewh_pkg::*;

  localparam ewh_cfg_t Cfg = DefaultCfg;
  localparam int unsigned LoadPorts = 2;
  localparam int unsigned NumThreads = 2;
  localparam int unsigned NumSets = 128;
  localparam int unsigned NumWays = 8;
  localparam int unsigned Rows = 256;
  localparam int unsigned ReserveWait = Cfg.ReserveWait;
  localparam int unsigned FillWaitBound = ReserveWait + 3;
  localparam int unsigned AgentWaitBound = 4 * (ReserveWait + 2);
  localparam int unsigned SbDepth = 8;

  localparam core_id_t CoreId = 6'd13;

  typedef logic [ChunkWidth-1:0] chunk_t;
  typedef logic [LoadDataWidth-1:0] load_data_t;

  // dut

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [LoadPorts-1:0] load_req_valid;
  logic [LoadPorts-1:0] load_req_ready;
  load_req_t [LoadPorts-1:0] load_req;
  logic [LoadPorts-1:0] load_rsp_valid;
  load_rsp_t [LoadPorts-1:0] load_rsp;
  logic [LoadPorts-1:0] tag_lookup;
  set_t [LoadPorts-1:0] tag_set;
  tag_t [LoadPorts-1:0] tag_tag;
  lookup_result_t [LoadPorts-1:0] tag_result;
  logic [LoadPorts-1:0] tag_read_set;
  thread_t [LoadPorts-1:0] tag_thread;
  logic [LoadPorts-1:0] tag_touch;
  logic [LoadPorts-1:0] load_block;
  // a set whose lookups the tag copies answer with a tag error, in the directed cases
  bit tag_error_on;
  set_t tag_error_set;
  ctrl_req_t [CtrlAgents-1:0] ctrl_req;
  logic [CtrlAgents-1:0] ctrl_gnt;
  state_update_t ctrl_update;
  logic ctrl_lookup;
  set_t ctrl_set;
  tag_t ctrl_tag;
  bit ctrl_c2_valid;
  line_addr_t ctrl_c2_line;
  line_access_t [CtrlAgents-1:0] agent_access;
  logic [Macros-1:0] macro_req;
  logic [Macros-1:0] macro_write;
  macro_row_t [Macros-1:0] macro_row;
  logic [Macros-1:0][ChunkWidth-1:0] macro_wdata;
  logic [Macros-1:0][ChunkWidth-1:0] macro_rdata;
  chunk_meta_t [Macros-1:0] macro_rmeta;
  ecc_report_t [LoadPorts-1:0] ecc_report;
  paddr_t [LoadPorts-1:0] forward_addr;
  forward_t [NumThreads-1:0][LoadPorts-1:0] forward;
  miss_req_t [LoadPorts-1:0] miss_req;
  logic [LoadPorts-1:0] miss_ack;
  logic [LoadPorts-1:0] fill_rsp_valid;
  load_rsp_t [LoadPorts-1:0] fill_rsp;
  logic [LoadPorts-1:0] fill_rsp_tx;
  logic [LoadPorts-1:0] fill_rsp_ready;
  tx_state_t [NumThreads-1:0] tx_state;
  logic [NumThreads-1:0] tx_abort;
  age_t [NumThreads-1:0] tx_age;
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
  abort_req_t [NumThreads-1:0] abort;
  logic [NumThreads-1:0] tx_loads_busy;
  refuse_query_t [1:0] refuse_query;
  logic [1:0] refuse_allowed;
  logic [1:0] refuse_take;
  logic [1:0] refuse_tx;
  refuse_query_t [1:0] refuse_release;
  timestamp_t time_now;

  // kept lines: the load ports' own fed back, the fill's and drain's driven here
  reserve_t [LoadPorts-1:0][NumThreads-1:0] reserve_out;
  reserve_t [1:0][NumThreads-1:0] reserve_other;
  reserve_t [ReserveSources-1:0][NumThreads-1:0] reserve_in;

  always_comb begin
    reserve_in[ReserveFill] = reserve_other[0];
    reserve_in[ReserveDrain] = reserve_other[1];
    reserve_in[ReserveLoad0] = reserve_out[0];
    reserve_in[ReserveLoad1] = reserve_out[1];
  end

  ewh_lsu #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .core_id_i(CoreId),
      .time_i(time_now),
      .load_req_valid_i(load_req_valid),
      .load_req_ready_o(load_req_ready),
      .load_block_i(load_block),
      .load_req_i(load_req),
      .load_rsp_valid_o(load_rsp_valid),
      .load_rsp_o(load_rsp),
      .tag_lookup_o(tag_lookup),
      .tag_set_o(tag_set),
      .tag_tag_o(tag_tag),
      .tag_result_i(tag_result),
      .tag_read_set_o(tag_read_set),
      .tag_thread_o(tag_thread),
      .tag_touch_o(tag_touch),
      .ctrl_req_i(ctrl_req),
      .ctrl_gnt_o(ctrl_gnt),
      .ctrl_update_i(ctrl_update),
      .ctrl_lookup_i(ctrl_lookup),
      .ctrl_set_i(ctrl_set),
      .ctrl_tag_i(ctrl_tag),
      .agent_access_i(agent_access),
      .macro_req_o(macro_req),
      .macro_write_o(macro_write),
      .macro_row_o(macro_row),
      .macro_wdata_o(macro_wdata),
      // the agents here write no check bits, so reads are encoded from the data read
      .macro_wmeta_o(),
      .macro_rdata_i(macro_rdata),
      .macro_rmeta_i(macro_rmeta),
      .forward_addr_o(forward_addr),
      .forward_i(forward),
      .miss_req_o(miss_req),
      .miss_ack_i(miss_ack),
      .fill_rsp_valid_i(fill_rsp_valid),
      .fill_rsp_i(fill_rsp),
      .fill_rsp_tx_i(fill_rsp_tx),
      .fill_rsp_ready_o(fill_rsp_ready),
      .tx_state_i(tx_state),
      .tx_abort_i(tx_abort),
      .committing_i('0),
      .tx_age_i(tx_age),
      .thread0_older_i(thread0_older),
      .mode_i(mode),
      .abort_o(abort),
      .tx_loads_busy_o(tx_loads_busy),
      .reserve_i(reserve_in),
      .reserve_o(reserve_out),
      .refuse_query_o(refuse_query),
      .refuse_allowed_i(refuse_allowed),
      .refuse_take_o(refuse_take),
      .refuse_tx_o(refuse_tx),
      .refuse_release_o(refuse_release),
      .ecc_report_o(ecc_report)
  );

  // test state

  typedef enum int {
    PhaseMixed,
    PhaseSaturated,
    PhaseHammer,
    PhaseThroughputFull,
    PhaseThroughputSmall,
    PhaseOlderWins
  } phase_e;

  typedef struct {
    phase_e kind;
    int cycles;
    int load_pct;
    int device_pct;
    int store_pct;
    int snoop_pct;
    int fill_pct;
    int tx_pct;
    int ack_pct;
    int pool_lines;
    int cached_pct;
    int allowed_pct;
  } phase_cfg_t;

  phase_cfg_t pc;
  int cycle;
  int errors;
  int checks;

  // tag and state model
  tag_t tag_m[NumSets][NumWays];
  mesi_e state_m[NumSets][NumWays];
  logic [NumThreads-1:0] read_m[NumSets][NumWays];
  logic [NumThreads-1:0] write_m[NumSets][NumWays];
  set_t c1_set_q[LoadPorts];

  // data macros as the dut drives them, and the data the agents meant to write
  chunk_t sram[Macros][Rows];
  chunk_t sram_rdata[Macros];
  chunk_t ref_mem[Macros][Rows];

  // store buffers
  typedef struct {
    int id;
    logic [PaddrWidth-5:0] chunk;
    chunk_t data;
    logic [ChunkBytes-1:0] mask;
    bit owned;
    bit busy;
    bit device;
  } sb_entry_t;

  sb_entry_t sb[NumThreads][$];
  int sb_next_id;

  line_addr_t pool[$];
  line_addr_t device_pool[$];

  // transaction stand-in
  typedef struct {
    bit active;
    bit aborted;
    bit draining;
    epoch_t epoch;
    bit pulse;
    bit commit;
    bit release_w;
    bit commit_wait;
    int timer;
  } tx_model_t;

  tx_model_t txm[NumThreads];
  bit abort_seen[NumThreads];
  timestamp_t age_base;
  timestamp_t stamp[NumThreads];
  logic [LoadPorts-1:0] allowed_draw;

  // core load generators
  bit gen_valid[LoadPorts];
  load_req_t gen_req[LoadPorts];
  int gen_id;
  int store_tokens;

  // control-port agents
  typedef enum int {
    OpSnoop,
    OpFill,
    OpOwn,
    OpStore,
    OpStorePartial
  } op_e;

  typedef struct {
    op_e kind;
    int agent;
    line_addr_t line;
    int bank;
    int thread;
    int sb_id;
    chunk_t data;
    logic [ChunkBytes-1:0] mask;
    ctrl_req_t req;
    int grant;
    bit present;
    way_t way;
    state_update_t update;
    line_access_t first;
    line_access_t second;
  } op_t;

  bit agent_pending[CtrlAgents];
  op_t agent_op[CtrlAgents];
  int agent_free_at[CtrlAgents];
  int agent_wait[CtrlAgents];
  int agent_wait_max[CtrlAgents];
  op_t flight[$];
  macro_mask_t claimed_model;

  typedef struct {
    int when;
    int macro;
    chunk_t data;
  } read_check_t;

  read_check_t read_checks[$];

  // MSHR stand-in
  typedef struct {
    int ready_at;
    load_rsp_t rsp;
    bit tx;
    int thread;
    epoch_t epoch;
  } mshr_entry_t;

  mshr_entry_t mshr_q[LoadPorts][$];
  bit ack_draw[LoadPorts];
  int fill_wait[LoadPorts];
  int fill_wait_max;
  bit fill_taken_prev[LoadPorts];
  bit fill_dropped_prev[LoadPorts];
  load_rsp_t fill_payload_prev[LoadPorts];

  // load model, one record per pipe stage
  typedef enum int {
    ExpNone,
    ExpOk,
    ExpReplay,
    ExpMiss,
    ExpError
  } expect_e;

  typedef struct {
    bit valid;
    bit launched;
    load_req_t req;
    bit tx;
    epoch_t epoch;
    bit dead;
    forward_t fwd;
    expect_e action;
    load_data_t data;
    expect_e rsp;
    bit word_used;
    way_t way;
    logic [NumThreads-1:0] holders;
    bit clean;
    ecc_report_t report;
  } load_rec_t;

  load_rec_t pipe_m[LoadPorts][5];

  // replayed loads that the core sends again
  load_rec_t reissue_q[$];

  function automatic load_rec_t empty_rec();
    load_rec_t rec;
    rec.valid = 1'b0;
    rec.launched = 1'b0;
    rec.req = '0;
    rec.tx = 1'b0;
    rec.epoch = '0;
    rec.dead = 1'b0;
    rec.fwd = '0;
    rec.action = ExpNone;
    rec.data = '0;
    rec.rsp = ExpNone;
    rec.word_used = 1'b0;
    rec.way = '0;
    rec.holders = '0;
    rec.clean = 1'b0;
    rec.report = '0;
    return rec;
  endfunction

  typedef struct {
    int due;
    int thread;
    abort_cause_e cause;
    line_addr_t line;
  } abort_exp_t;

  abort_exp_t abort_exp[$];

  // winning loads that keep a line from the thread they aborted, by port and aborted thread
  typedef struct {
    bit valid;
    int thread;
    load_id_t id;
    line_addr_t line;
    bit tx;
    epoch_t epoch;
  } win_m_t;

  win_m_t win_m[LoadPorts][NumThreads];
  win_m_t win_next[LoadPorts][NumThreads];
  int other_hold[2][NumThreads];

  function automatic bit model_reserved(int thread, line_addr_t line);
    for (int port = 0; port < LoadPorts; port++) begin
      if (win_m[port][thread].valid && win_m[port][thread].line == line) return 1'b1;
    end
    for (int source = 0; source < 2; source++) begin
      if (reserve_other[source][thread].valid && reserve_other[source][thread].line == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // observations of one cycle, applied at its end
  logic [LoadPorts-1:0] obs_accept;
  logic [CtrlAgents-1:0] obs_gnt;
  logic [LoadPorts-1:0] obs_read_set;
  set_t [LoadPorts-1:0] obs_read_set_set;
  tag_t [LoadPorts-1:0] obs_read_set_tag;
  thread_t [LoadPorts-1:0] obs_thread;
  logic [LoadPorts-1:0] obs_lookup;
  set_t [LoadPorts-1:0] obs_set;
  logic [Macros-1:0] obs_macro_req;
  logic [Macros-1:0] obs_macro_write;
  macro_row_t [Macros-1:0] obs_macro_row;
  logic [Macros-1:0][ChunkWidth-1:0] obs_macro_wdata;
  abort_req_t [NumThreads-1:0] obs_abort;
  logic [LoadPorts-1:0] obs_fill_take;
  logic [LoadPorts-1:0] obs_fill_drop;
  state_update_t obs_update;
  int precedence_phase;
  int accepted_loads;
  int offered_cycles;

  // coverage of the rules the model checks
  typedef enum int {
    CovHit,
    CovHitMerge,
    CovForwardFull,
    CovForwardPartialMiss,
    CovUpdateReplay,
    CovLineReplay,
    CovConflictAbort,
    CovConflictDraining,
    CovDeviceTx,
    CovDeviceMiss,
    CovDeviceReplay,
    CovMissAck,
    CovMissNack,
    CovFillTaken,
    CovFillHeld,
    CovDeadLoad,
    CovAbortedDrop,
    CovSharedChunk,
    CovPortClash,
    CovReservedGrant,
    CovReadSet,
    CovReservedReplay,
    CovWinKept,
    CovWinWait,
    CovWinDone,
    CovErrorCorrected,
    CovErrorPlain,
    CovErrorTx,
    CovErrorPoison,
    CovErrorPoisonCorrected,
    CovErrorOtherWord,
    CovErrorForwarded,
    CovErrorHolder,
    CovErrorPoisonHolder,
    CovErrorRefetch,
    CovFillDropped,
    CovCount
  } cov_e;

  // coverage of the older-wins decisions
  typedef enum int {
    OwQuery,
    OwRefused,
    OwSpentPlain,
    OwSpentTx,
    OwRequesterOlder,
    OwDraining,
    OwRelease,
    OwCount
  } ow_cov_e;

  int ow_cov[OwCount];

  int cov[CovCount];

  // the kept-line points are rare in one phase, so they are required over all phases
  localparam int FirstKeptCov = int'(CovReservedReplay);
  int cov_total[CovCount];

  // Test-side SECDED of a data word: payload bit i (bit 64 is the poison bit) has as its column
  // the i-th byte value of odd weight, counting weight 3 first and then by value. The codeword
  // is the payload followed by the check bits.
  typedef logic [DataCheckWidth-1:0] check_t;
  typedef logic [DataPayloadWidth-1:0] payload_t;
  typedef logic [DataCodeWidth-1:0] codeword_t;

  check_t code_column[DataPayloadWidth];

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

  // syndrome of one flipped codeword bit
  function automatic check_t flip_syndrome(int code_bit);
    if (code_bit < int'(DataPayloadWidth)) return code_column[code_bit];
    return check_t'(1) << (code_bit - int'(DataPayloadWidth));
  endfunction

  // errors put on the macro outputs, per macro and cycle
  typedef enum int {
    InjectNone,
    InjectSingle,
    InjectDouble,
    InjectPoison,
    InjectPoisonSingle
  } inject_e;

  int inject_pct;
  inject_e inject_kind[Macros];
  int inject_word[Macros];
  int inject_first[Macros];
  int inject_second[Macros];

  // read output of one macro: both words encoded clean, then the drawn error applied
  task automatic drive_macro_output(int macro, chunk_t chunk);
    for (int word = 0; word < int'(WordsPerChunk); word++) begin
      payload_t payload;
      codeword_t codeword;
      payload = {1'b0, chunk[WordWidth*word+:WordWidth]};
      if (inject_word[macro] == word &&
          inject_kind[macro] inside {InjectPoison, InjectPoisonSingle}) begin
        payload[WordWidth] = 1'b1;
      end
      codeword = {encode_word(payload), payload};
      if (inject_word[macro] == word &&
          inject_kind[macro] inside {InjectSingle, InjectDouble, InjectPoisonSingle}) begin
        codeword[inject_first[macro]] = ~codeword[inject_first[macro]];
      end
      if (inject_word[macro] == word && inject_kind[macro] == InjectDouble) begin
        codeword[inject_second[macro]] = ~codeword[inject_second[macro]];
      end
      macro_rdata[macro][WordWidth*word+:WordWidth] = codeword[WordWidth-1:0];
      macro_rmeta[macro][word].poison = codeword[WordWidth];
      macro_rmeta[macro][word].check = codeword[DataCodeWidth-1:DataPayloadWidth];
    end
  endtask

  task automatic draw_injection(int macro);
    inject_kind[macro] = InjectNone;
    inject_word[macro] = 0;
    inject_first[macro] = 0;
    inject_second[macro] = 0;
    if (chance(inject_pct)) begin
      inject_kind[macro] = inject_e'($urandom_range(4, 1));
      inject_word[macro] = $urandom_range(int'(WordsPerChunk) - 1, 0);
      inject_first[macro] = $urandom_range(int'(DataCodeWidth) - 1, 0);
      do begin
        inject_second[macro] = $urandom_range(int'(DataCodeWidth) - 1, 0);
      end while (inject_second[macro] == inject_first[macro]);
    end
  endtask

  // helpers

  // the smaller age is the older: timestamps by the sign of their difference, then core, then thread
  function automatic bit older_than(timestamp_t a_time, int a_thread, timestamp_t b_time,
                                    int b_thread);
    longint signed difference;
    difference = longint'(a_time) - longint'(b_time);
    if (difference >= (longint'(1) << 47)) difference -= longint'(1) << 48;
    if (difference < -(longint'(1) << 47)) difference += longint'(1) << 48;
    if (difference != 0) return difference < 0;
    return a_thread < b_thread;
  endfunction

  function automatic bit older_wins_phase();
    return pc.kind == PhaseOlderWins;
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99, 0)) < pct;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endtask

  function automatic int bytes_of(access_size_e size);
    return 1 << int'(size);
  endfunction

  function automatic logic [ChunkBytes-1:0] need_of(paddr_t addr, access_size_e size);
    logic [ChunkBytes-1:0] need;
    need = '0;
    for (int i = 0; i < bytes_of(size); i++) need[int'(addr[3:0])+i] = 1'b1;
    return need;
  endfunction

  function automatic load_data_t load_bytes(chunk_t chunk, forward_t fwd, paddr_t addr,
                                            access_size_e size);
    load_data_t data;
    int byte_index;
    data = '0;
    for (int i = 0; i < bytes_of(size); i++) begin
      byte_index   = int'(addr[3:0]) + i;
      data[8*i+:8] = fwd.hit[byte_index] ? fwd.data[8*byte_index+:8] : chunk[8*byte_index+:8];
    end
    return data;
  endfunction

  function automatic lookup_result_t lookup(set_t set, tag_t tag);
    lookup_result_t result;
    result = '0;
    result.tag_error = tag_error_on && (set == tag_error_set);
    for (int way = 0; way < NumWays; way++) begin
      if (state_m[set][way] != MesiI && tag_m[set][way] == tag) begin
        result.hit   = 1'b1;
        result.way   = way_t'(way);
        result.state = state_m[set][way];
        result.read  = read_m[set][way];
        result.write = write_m[set][way];
      end
    end
    return result;
  endfunction

  function automatic forward_t forward_of(int thread, paddr_t addr);
    forward_t fwd;
    fwd = '0;
    foreach (sb[thread][i]) begin
      if (sb[thread][i].chunk == addr[PaddrWidth-1:4]) begin
        for (int b = 0; b < ChunkBytes; b++) begin
          if (sb[thread][i].mask[b]) begin
            fwd.hit[b] = 1'b1;
            fwd.data[8*b+:8] = sb[thread][i].data[8*b+:8];
          end
        end
      end
    end
    return fwd;
  endfunction

  function automatic chunk_t random_chunk();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic int macro_index(set_t set, int bank);
    return bank * 4 + int'(set[1:0]);
  endfunction

  function automatic macro_mask_t chunk_macro(line_addr_t line, int bank);
    macro_mask_t mask;
    mask = '0;
    mask[macro_index(set_of(line), bank)] = 1'b1;
    return mask;
  endfunction

  function automatic int popcount(logic [31:0] value);
    int count;
    count = 0;
    for (int i = 0; i < 32; i++) count += int'(value[i]);
    return count;
  endfunction

  function automatic bit has_write_bits(set_t set);
    for (int way = 0; way < NumWays; way++) begin
      if (state_m[set][way] != MesiI && write_m[set][way] != '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a fresh line that is not yet in the pool
  function automatic line_addr_t new_line(int set_limit);
    line_addr_t line;
    bit fresh;
    do begin
      line = {$urandom, $urandom};
      line[LineAddrWidth-1] = 1'b0;
      if (set_limit > 0) line[SetWidth-1:0] = set_t'($urandom_range(set_limit - 1, 0));
      fresh = 1'b1;
      foreach (pool[i]) if (pool[i] == line) fresh = 1'b0;
    end while (!fresh);
    return line;
  endfunction

  function automatic bit install(line_addr_t line);
    set_t set;
    set = set_of(line);
    if (lookup(set, tag_of(line)).hit) return 1'b1;
    for (int way = 0; way < NumWays; way++) begin
      if (state_m[set][way] == MesiI) begin
        tag_m[set][way]   = tag_of(line);
        state_m[set][way] = chance(50) ? MesiE : MesiS;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // phase set-up

  task automatic init_phase();
    for (int set = 0; set < NumSets; set++) begin
      for (int way = 0; way < NumWays; way++) begin
        tag_m[set][way]   = tag_t'({$urandom, $urandom});
        state_m[set][way] = MesiI;
        read_m[set][way]  = '0;
        write_m[set][way] = '0;
      end
    end
    for (int macro = 0; macro < Macros; macro++) begin
      for (int row = 0; row < Rows; row++) begin
        sram[macro][row] = random_chunk();
        ref_mem[macro][row] = sram[macro][row];
      end
      sram_rdata[macro] = '0;
    end
    for (int port = 0; port < LoadPorts; port++) c1_set_q[port] = '0;
    for (int port = 0; port < LoadPorts; port++) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        win_m[port][thread] = '{default: 0};
        win_next[port][thread] = '{default: 0};
      end
    end
    reserve_other = '0;
    other_hold = '{default: 0};
    for (int thread = 0; thread < NumThreads; thread++) begin
      sb[thread].delete();
      txm[thread] = '{default: 0};
      abort_seen[thread] = 1'b0;
    end
    pool.delete();
    device_pool.delete();
    reissue_q.delete();
    flight.delete();
    read_checks.delete();
    abort_exp.delete();
    for (int port = 0; port < LoadPorts; port++) begin
      gen_valid[port] = 1'b0;
      mshr_q[port].delete();
      fill_wait[port] = 0;
      fill_taken_prev[port] = 1'b0;
      for (int stage = 0; stage < 5; stage++) pipe_m[port][stage] = empty_rec();
    end
    for (int agent = 0; agent < CtrlAgents; agent++) begin
      agent_pending[agent] = 1'b0;
      agent_free_at[agent] = 0;
      agent_wait[agent] = 0;
      agent_wait_max[agent] = 0;
    end
    claimed_model = '0;
    age_base = chance(50) ? timestamp_t'(48'hffff_ffff_f000) : timestamp_t'({$urandom, $urandom});
    for (int thread = 0; thread < NumThreads; thread++) stamp[thread] = age_base;
    allowed_draw = '0;
    for (int i = 0; i < OwCount; i++) ow_cov[i] = 0;
    store_tokens = 0;
    precedence_phase = -1;
    accepted_loads = 0;
    offered_cycles = 0;
    fill_wait_max = 0;
    obs_accept = '0;
    obs_gnt = '0;
    obs_read_set = '0;
    obs_lookup = '0;
    obs_macro_req = '0;
    obs_abort = '0;
    obs_fill_take = '0;
    obs_update = '0;

    case (pc.kind)
      PhaseThroughputFull: begin
        for (int set = 0; set < NumSets; set++) begin
          for (int way = 0; way < NumWays; way++) begin
            tag_m[set][way]   = tag_t'(way * 977 + set + 1);
            state_m[set][way] = MesiE;
          end
        end
      end
      PhaseHammer: begin
        // every line in set_low 0, so loads and line operations meet on four macros
        for (int i = 0; i < pc.pool_lines; i++) begin
          line_addr_t line;
          line = new_line(NumSets);
          line[1:0] = 2'b00;
          pool.push_back(line);
          void'(install(line));
        end
      end
      default: begin
        for (int i = 0; i < pc.pool_lines; i++) begin
          pool.push_back(new_line(pc.kind == PhaseMixed ? 24 : NumSets));
          if (chance(pc.cached_pct)) void'(install(pool[i]));
        end
      end
    endcase
    for (int i = 0; i < 8; i++) begin
      line_addr_t line;
      line = {$urandom, $urandom};
      line[LineAddrWidth-1] = 1'b1;
      device_pool.push_back(line);
    end
  endtask

  // stimulus

  function automatic load_req_t make_load();
    load_req_t req;
    line_addr_t line;
    int thread;
    int size;
    int offset;
    int bank;
    req = '0;
    thread = $urandom_range(NumThreads - 1, 0);
    size = $urandom_range(3, 0);
    offset = $urandom_range(15, 0) & ~((1 << size) - 1);
    bank = $urandom_range(3, 0);
    if (pc.kind == PhaseThroughputFull) begin
      set_t set;
      set  = set_t'($urandom_range(NumSets - 1, 0));
      line = {tag_m[set][$urandom_range(NumWays-1, 0)], set};
    end else if (chance(pc.device_pct)) begin
      line = device_pool[$urandom_range(device_pool.size()-1, 0)];
      foreach (sb[thread][i]) begin
        if (sb[thread][i].device && chance(50)) begin
          line = sb[thread][i].chunk[PaddrWidth-5:2];
          bank = int'(sb[thread][i].chunk[1:0]);
        end
      end
      req.device = 1'b1;
    end else if (sb[thread].size() > 0 && chance(20)) begin
      // read where own stores are pending
      sb_entry_t entry;
      entry = sb[thread][$urandom_range(sb[thread].size()-1, 0)];
      line  = entry.chunk[PaddrWidth-5:2];
      bank  = int'(entry.chunk[1:0]);
    end else if (sb[1-thread].size() > 0 && chance(15)) begin
      // read where the other thread is writing
      sb_entry_t entry;
      entry = sb[1-thread][$urandom_range(sb[1-thread].size()-1, 0)];
      line  = entry.chunk[PaddrWidth-5:2];
      bank  = int'(entry.chunk[1:0]);
    end else begin
      line = pool[$urandom_range(pool.size()-1, 0)];
    end
    req.thread = thread_t'(thread);
    req.id = load_id_t'(gen_id);
    gen_id++;
    req.addr = {line, 2'(bank), 4'(offset)};
    req.size = access_size_e'(size);
    return req;
  endfunction

  task automatic make_store();
    sb_entry_t entry;
    int thread;
    line_addr_t line;
    thread = $urandom_range(NumThreads - 1, 0);
    if (sb[thread].size() >= SbDepth || txm[thread].aborted) return;
    entry.device = chance(5);
    if (entry.device) line = device_pool[$urandom_range(device_pool.size()-1, 0)];
    else line = pool[$urandom_range(pool.size()-1, 0)];
    entry.id = sb_next_id++;
    entry.chunk = {line, 2'($urandom_range(3, 0))};
    entry.data = random_chunk();
    entry.mask = chance(40) ? '1 : 16'($urandom);
    if (entry.mask == '0) entry.mask = 16'h00f0;
    entry.owned = 1'b0;
    entry.busy  = 1'b0;
    sb[thread].push_back(entry);
  endtask

  function automatic op_t new_op(op_e kind, int agent, line_addr_t line, int bank);
    op_t op;
    op.kind = kind;
    op.thread = 0;
    op.sb_id = 0;
    op.data = '0;
    op.mask = '0;
    op.req = '0;
    op.grant = 0;
    op.present = 1'b0;
    op.way = '0;
    op.update = '0;
    op.first = '0;
    op.second = '0;
    op.agent = agent;
    op.line = line;
    op.bank = bank;
    op.req.valid = 1'b1;
    op.req.tag_port = 1'b1;
    case (kind)
      OpSnoop: op.req.macros_first = line_macros(set_of(line));
      OpFill: begin
        op.req.macros_first  = line_macros(set_of(line));
        op.req.macros_second = line_macros(set_of(line));
      end
      OpOwn:   ;
      OpStore: op.req.macros_first = chunk_macro(line, bank);
      default: begin
        op.req.macros_first  = chunk_macro(line, bank);
        op.req.macros_second = chunk_macro(line, bank);
      end
    endcase
    return op;
  endfunction

  task automatic make_agent_requests();
    // snoop
    if (!agent_pending[AgentSnoop] && cycle >= agent_free_at[AgentSnoop] && pool.size() > 0
        && chance(
            pc.snoop_pct
        )) begin
      agent_op[AgentSnoop] = new_op(OpSnoop, AgentSnoop, pool[$urandom_range(pool.size()-1, 0)], 0);
      agent_pending[AgentSnoop] = 1'b1;
    end

    // fill
    if (!agent_pending[AgentFill] && cycle >= agent_free_at[AgentFill] && pool.size() > 0 && chance(
            pc.fill_pct
        )) begin
      agent_op[AgentFill] = new_op(OpFill, AgentFill, pool[$urandom_range(pool.size()-1, 0)], 0);
      agent_pending[AgentFill] = 1'b1;
    end

    // drain
    if (pc.kind == PhaseThroughputFull || pc.kind == PhaseThroughputSmall) begin
      if (cycle % 4 == 0) store_tokens++;
      if (!agent_pending[AgentDrain] && cycle >= agent_free_at[AgentDrain]
          && store_tokens > 0) begin
        line_addr_t line;
        if (pc.kind == PhaseThroughputFull) begin
          set_t set;
          set  = set_t'($urandom_range(NumSets - 1, 0));
          line = {tag_m[set][$urandom_range(NumWays-1, 0)], set};
        end else begin
          line = pool[$urandom_range(pool.size()-1, 0)];
        end
        agent_op[AgentDrain] =
            new_op(chance(50) ? OpStore : OpStorePartial, AgentDrain, line, $urandom_range(3, 0));
        agent_op[AgentDrain].data = random_chunk();
        agent_op[AgentDrain].mask = agent_op[AgentDrain].kind == OpStore ? '1 : 16'h0ff0;
        agent_op[AgentDrain].sb_id = -1;
        agent_pending[AgentDrain] = 1'b1;
        store_tokens--;
      end
    end else if (!agent_pending[AgentDrain] && cycle >= agent_free_at[AgentDrain]) begin
      int first_thread;
      first_thread = cycle % NumThreads;
      for (int i = 0; i < NumThreads && !agent_pending[AgentDrain]; i++) begin
        int thread;
        thread = (first_thread + i) % NumThreads;
        if (sb[thread].size() > 0 && !sb[thread][0].busy) begin
          sb_entry_t entry;
          line_addr_t line;
          lookup_result_t result;
          op_e kind;
          entry  = sb[thread][0];
          line   = entry.chunk[PaddrWidth-5:2];
          result = lookup(set_of(line), tag_of(line));
          if (txm[thread].active && !entry.owned && result.hit && result.write == '0) kind = OpOwn;
          else if (entry.mask == '1) kind = OpStore;
          else kind = OpStorePartial;
          agent_op[AgentDrain] = new_op(kind, AgentDrain, line, int'(entry.chunk[1:0]));
          agent_op[AgentDrain].thread = thread;
          agent_op[AgentDrain].sb_id = entry.id;
          agent_op[AgentDrain].data = entry.data;
          agent_op[AgentDrain].mask = entry.mask;
          agent_pending[AgentDrain] = 1'b1;
          sb[thread][0].busy = 1'b1;
        end
      end
    end
  endtask

  // an agent's decision in its c2, on the live state
  task automatic decide_c2(ref op_t op);
    set_t set;
    lookup_result_t result;
    line_access_t access;
    set = set_of(op.line);
    result = lookup(set, tag_of(op.line));
    op.present = result.hit;
    op.way = result.way;
    op.update = '0;
    op.first = '0;
    op.second = '0;
    access = '0;
    access.set_low = set[1:0];
    case (op.kind)
      OpSnoop: begin
        if (result.hit && result.write == '0) begin
          op.update.valid = 1'b1;
          op.update.set = set;
          op.update.way = result.way;
          op.update.state_write = 1'b1;
          op.update.state = chance(50) ? MesiI : MesiS;
          op.update.read_clear = op.update.state == MesiI ? '1 : '0;
          access.valid = 1'b1;
          access.banks = '1;
          access.row = row_of(set, result.way);
          op.first = access;
        end
      end
      OpFill: begin
        way_t way;
        bit   found;
        found = result.hit && result.write == '0;
        way   = result.way;
        if (!result.hit) begin
          int start;
          start = $urandom_range(NumWays - 1, 0);
          for (int i = 0; i < NumWays && !found; i++) begin
            int candidate;
            candidate = (start + i) % NumWays;
            if (write_m[set][candidate] == '0 || state_m[set][candidate] == MesiI) begin
              found = 1'b1;
              way   = way_t'(candidate);
            end
          end
        end
        if (found) begin
          op.way = way;
          op.update.valid = 1'b1;
          op.update.set = set;
          op.update.way = way;
          op.update.tag_write = 1'b1;
          op.update.tag = tag_of(op.line);
          op.update.state_write = 1'b1;
          op.update.state = chance(50) ? MesiE : MesiS;
          op.update.read_clear = '1;
          op.update.write_clear = '1;
          access.valid = 1'b1;
          access.banks = '1;
          access.row = row_of(set, way);
          op.first = access;
          access.write = 1'b1;
          for (int bank = 0; bank < ChunksPerLine; bank++) access.data[bank] = random_chunk();
          op.second = access;
        end
      end
      OpOwn: begin
        // like the drain, a line kept from the thread is retried without W
        if (result.hit && txm[op.thread].active && !txm[op.thread].pulse &&
            !model_reserved(op.thread, op.line)) begin
          op.update.valid = 1'b1;
          op.update.set = set;
          op.update.way = result.way;
          op.update.write_set[op.thread] = 1'b1;
        end
      end
      default: begin
        if (result.hit) begin
          op.update.valid = 1'b1;
          op.update.set = set;
          op.update.way = result.way;
          op.update.state_write = 1'b1;
          op.update.state = MesiM;
          op.update.touch = 1'b1;
          access.valid = 1'b1;
          access.banks = 4'(1 << op.bank);
          access.row = row_of(set, result.way);
          if (op.kind == OpStore) begin
            access.write = 1'b1;
            access.data[op.bank] = op.data;
            op.first = access;
          end else begin
            op.first = access;
            access.write = 1'b1;
            op.second = access;
          end
        end
      end
    endcase
  endtask

  // end of a cycle: state changes from what was observed in it

  task automatic end_of_cycle();
    // data macros
    for (int macro = 0; macro < Macros; macro++) begin
      if (obs_macro_req[macro]) begin
        if (obs_macro_write[macro]) sram[macro][obs_macro_row[macro]] = obs_macro_wdata[macro];
        else sram_rdata[macro] = sram[macro][obs_macro_row[macro]];
      end
    end

    // tag stand-in: load read sets, control update, flash, then the c1 set of the next lookup
    for (int port = 0; port < LoadPorts; port++) begin
      if (obs_read_set[port]) begin
        lookup_result_t result;
        result = lookup(obs_read_set_set[port], obs_read_set_tag[port]);
        if (result.hit) read_m[obs_read_set_set[port]][result.way][obs_thread[port]] = 1'b1;
      end
    end
    for (int port = 0; port < LoadPorts; port++) begin
      if (obs_lookup[port]) c1_set_q[port] = obs_set[port];
    end
    if (obs_update.valid) begin
      set_t set;
      way_t way;
      set = obs_update.set;
      way = obs_update.way;
      if (obs_update.tag_write) tag_m[set][way] = obs_update.tag;
      if (obs_update.state_write) state_m[set][way] = obs_update.state;
      read_m[set][way]  = (read_m[set][way] & ~obs_update.read_clear) | obs_update.read_set;
      write_m[set][way] = (write_m[set][way] & ~obs_update.write_clear) | obs_update.write_set;
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (txm[thread].pulse || txm[thread].commit || txm[thread].release_w) begin
        for (int set = 0; set < NumSets; set++) begin
          for (int way = 0; way < NumWays; way++) begin
            if (txm[thread].pulse || txm[thread].commit) read_m[set][way][thread] = 1'b0;
            if (txm[thread].pulse && write_m[set][way][thread]) state_m[set][way] = MesiI;
            if (txm[thread].pulse || txm[thread].release_w) write_m[set][way][thread] = 1'b0;
          end
        end
      end
    end

    // agents: writes of ops in c2 and c3, store-buffer pops, retirement
    foreach (flight[i]) begin
      line_access_t access;
      access = '0;
      if (flight[i].grant == cycle - 2) access = flight[i].first;
      if (flight[i].grant == cycle - 3) access = flight[i].second;
      if (access.valid && access.write) begin
        for (int bank = 0; bank < ChunksPerLine; bank++) begin
          if (access.banks[bank]) begin
            ref_mem[bank*4+int'(access.set_low)][access.row] = access.data[bank];
          end
        end
      end
      if (flight[i].agent == AgentDrain && flight[i].sb_id >= 0) begin
        retire_store(flight[i]);
      end
    end
    for (int i = flight.size() - 1; i >= 0; i--) begin
      if (flight[i].grant <= cycle - 3) flight.delete(i);
    end

    // grants
    claimed_model = '0;
    for (int agent = 0; agent < CtrlAgents; agent++) begin
      if (obs_gnt[agent]) begin
        agent_op[agent].grant = cycle;
        flight.push_back(agent_op[agent]);
        agent_pending[agent] = 1'b0;
        agent_free_at[agent] = cycle + 2;
        claimed_model = agent_op[agent].req.macros_second;
      end
    end

    // transaction stand-in
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (obs_abort[thread].valid) abort_seen[thread] = 1'b1;
    end

    // MSHR stand-in
    for (int port = 0; port < LoadPorts; port++) begin
      fill_taken_prev[port]   = obs_fill_take[port];
      fill_dropped_prev[port] = obs_fill_take[port] && obs_fill_drop[port];
      fill_payload_prev[port] = fill_rsp[port];
      if (obs_fill_take[port]) begin
        void'(mshr_q[port].pop_front());
        fill_wait[port] = 0;
      end else if (fill_rsp_valid[port]) begin
        fill_wait[port]++;
      end else begin
        fill_wait[port] = 0;
      end
    end

    // core
    for (int port = 0; port < LoadPorts; port++) begin
      if (obs_accept[port]) gen_valid[port] = 1'b0;
    end

    cycle++;
  endtask

  task automatic retire_store(op_t op);
    bit done;
    done = (op.kind == OpStore && op.grant == cycle - 2)
        || (op.kind == OpStorePartial && op.grant == cycle - 3)
        || (op.kind == OpStorePartial && op.grant == cycle - 2 && !op.present);
    if (op.kind == OpOwn && op.grant == cycle - 2) begin
      foreach (sb[op.thread][i]) begin
        if (sb[op.thread][i].id == op.sb_id) begin
          sb[op.thread][i].busy  = 1'b0;
          sb[op.thread][i].owned = op.update.valid;
        end
      end
    end
    if (done) begin
      for (int i = sb[op.thread].size() - 1; i >= 0; i--) begin
        if (sb[op.thread][i].id == op.sb_id) sb[op.thread].delete(i);
      end
    end
  endtask

  // start of a cycle: new decisions and inputs

  task automatic start_of_cycle();
    // transaction stand-in
    for (int thread = 0; thread < NumThreads; thread++) begin
      tx_model_t tx;
      bit busy;
      tx = txm[thread];
      if (tx.pulse) begin
        tx.active  = 1'b0;
        tx.aborted = 1'b1;
        tx.epoch   = tx.epoch + 1'b1;
        tx.timer   = $urandom_range(12, 3);
      end
      if (tx.commit) begin
        tx.active = 1'b0;
        tx.draining = 1'b1;
        tx.timer = $urandom_range(30, 5);
      end
      if (tx.release_w) tx.draining = 1'b0;
      tx.pulse = 1'b0;
      tx.commit = 1'b0;
      tx.release_w = 1'b0;
      busy = 1'b0;
      for (int port = 0; port < LoadPorts; port++) begin
        for (int stage = 0; stage < 4; stage++) begin
          if (pipe_m[port][stage].valid && pipe_m[port][stage].tx
              && int'(pipe_m[port][stage].req.thread) == thread) begin
            busy = 1'b1;
          end
        end
      end
      if (tx.aborted) begin
        tx.timer--;
        if (tx.timer <= 0) tx.aborted = 1'b0;
      end else if (tx.draining) begin
        tx.timer--;
        if (tx.timer <= 0) tx.release_w = 1'b1;
      end else if (tx.active) begin
        // a commit waits for the thread's loads to leave the pipe, and the core sends none
        if (abort_seen[thread] || chance(1)) begin
          tx.pulse = 1'b1;
          tx.commit_wait = 1'b0;
        end else if (tx.commit_wait && !busy) begin
          tx.commit = 1'b1;
          tx.commit_wait = 1'b0;
        end else if (chance(2)) begin
          tx.commit_wait = 1'b1;
        end
      end else if (chance(pc.tx_pct)) begin
        tx.active = 1'b1;
        stamp[thread] = age_base + timestamp_t'(cycle) - timestamp_t'($urandom_range(60, 0));
      end
      abort_seen[thread] = 1'b0;
      txm[thread] = tx;
    end

    // The MSHR stand-in drops the targets of aborted transactions from the cycle after the
    // abort, so a response can still be taken in the abort cycle.
    for (int port = 0; port < LoadPorts; port++) begin
      while (mshr_q[port].size() > 0 && mshr_q[port][0].tx
             && mshr_q[port][0].epoch != txm[mshr_q[port][0].thread].epoch) begin
        void'(mshr_q[port].pop_front());
      end
      ack_draw[port] = chance(pc.ack_pct) && mshr_q[port].size() < 6;
      allowed_draw[port] = chance(pc.allowed_pct);
    end

    // core
    for (int port = 0; port < LoadPorts; port++) begin
      if (!gen_valid[port] && chance(pc.load_pct)) begin
        gen_valid[port] = 1'b1;
        gen_req[port]   = make_load();
        // a replayed load is sent again, on either port, unless its transaction has ended
        while (reissue_q.size() > 0 && chance(60)) begin
          load_rec_t again;
          again = reissue_q.pop_front();
          if (!again.tx || (txm[again.req.thread].active && !txm[again.req.thread].aborted &&
                            txm[again.req.thread].epoch == again.epoch)) begin
            gen_req[port] = again.req;
            break;
          end
        end
      end
    end
    if (chance(pc.store_pct)) make_store();

    make_agent_requests();
  endtask

  task automatic drive_inputs();
    for (int port = 0; port < LoadPorts; port++) begin
      // the core sends no load of a thread whose commit is being answered
      load_req_valid[port] = gen_valid[port] && !txm[gen_req[port].thread].commit
          && !txm[gen_req[port].thread].commit_wait;
      load_req[port] = gen_req[port];
    end
    for (int thread = 0; thread < NumThreads; thread++) begin
      tx_state[thread] = '0;
      tx_state[thread].active = txm[thread].active;
      tx_state[thread].aborted = txm[thread].aborted;
      tx_state[thread].draining = txm[thread].draining;
      tx_state[thread].epoch = txm[thread].epoch;
      tx_abort[thread] = txm[thread].pulse;
      tx_age[thread].timestamp = stamp[thread];
      tx_age[thread].core = CoreId;
      tx_age[thread].thread = thread_t'(thread);
    end
    // the fill's and the drain's kept lines come and go
    for (int source = 0; source < 2; source++) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (other_hold[source][thread] > 0) begin
          other_hold[source][thread]--;
        end else if (reserve_other[source][thread].valid) begin
          reserve_other[source][thread] = '0;
        end else if (pc.tx_pct > 0 && pool.size() > 0 && chance(2)) begin
          reserve_other[source][thread].valid = 1'b1;
          reserve_other[source][thread].line = pool[$urandom_range(pool.size()-1, 0)];
          other_hold[source][thread] = $urandom_range(60, 4);
        end
      end
    end
    mode = '0;
    mode.policy = older_wins_phase() ? PolicyOlderWins : PolicyRequesterWins;
    refuse_allowed = allowed_draw;
    time_now = age_base + timestamp_t'(cycle);
    for (int agent = 0; agent < CtrlAgents; agent++) begin
      ctrl_req[agent] = agent_pending[agent] ? agent_op[agent].req : '0;
      agent_access[agent] = '0;
    end
    ctrl_update = '0;

    // the control port's line: set in C1, tag in C2
    ctrl_lookup = 1'b0;
    ctrl_set = '0;
    ctrl_tag = '0;
    ctrl_c2_valid = 1'b0;
    ctrl_c2_line = '0;
    foreach (flight[i]) begin
      if (flight[i].grant == cycle - 1) begin
        ctrl_lookup = 1'b1;
        ctrl_set = set_of(flight[i].line);
      end
      if (flight[i].grant == cycle - 2) begin
        ctrl_tag = tag_of(flight[i].line);
        ctrl_c2_valid = 1'b1;
        ctrl_c2_line = flight[i].line;
      end
    end

    foreach (flight[i]) begin
      if (flight[i].grant == cycle - 2) begin
        op_t op;
        op = flight[i];
        decide_c2(op);
        flight[i] = op;
        ctrl_update = flight[i].update;
        agent_access[flight[i].agent] = flight[i].first;
        if (flight[i].first.valid && !flight[i].first.write) begin
          for (int bank = 0; bank < ChunksPerLine; bank++) begin
            if (flight[i].first.banks[bank]) begin
              read_check_t read;
              read.when  = cycle + 1;
              read.macro = bank * 4 + int'(flight[i].first.set_low);
              read.data  = ref_mem[read.macro][flight[i].first.row];
              read_checks.push_back(read);
            end
          end
        end
      end
      if (flight[i].grant == cycle - 3 && flight[i].second.valid) begin
        op_t op;
        op = flight[i];
        if (op.kind == OpStorePartial) begin
          int macro;
          chunk_t merged;
          macro  = op.bank * 4 + int'(op.second.set_low);
          merged = ref_mem[macro][op.second.row];
          for (int b = 0; b < ChunkBytes; b++) begin
            if (op.mask[b]) merged[8*b+:8] = op.data[8*b+:8];
          end
          op.second.data[op.bank] = merged;
        end
        flight[i] = op;
        agent_access[op.agent] = op.second;
      end
    end
    for (int port = 0; port < LoadPorts; port++) begin
      fill_rsp_valid[port] = mshr_q[port].size() > 0 && mshr_q[port][0].ready_at <= cycle;
      fill_rsp[port] = mshr_q[port].size() > 0 ? mshr_q[port][0].rsp : '0;
      fill_rsp_tx[port] = mshr_q[port].size() > 0 && mshr_q[port][0].tx;
    end
    for (int macro = 0; macro < Macros; macro++) begin
      draw_injection(macro);
      drive_macro_output(macro, sram_rdata[macro]);
    end
  endtask

  // answers of the tag array, store buffers and MSHR to the dut's outputs of this cycle
  task automatic drive_answers();
    for (int port = 0; port < LoadPorts; port++) begin
      tag_result[port] = lookup(c1_set_q[port], tag_tag[port]);
      for (int thread = 0; thread < NumThreads; thread++) begin
        forward[thread][port] = forward_of(thread, forward_addr[port]);
      end
      miss_ack[port] = miss_req[port].valid && ack_draw[port];
    end
  endtask

  // checks of one cycle

  task automatic check_acceptance();
    macro_mask_t reserved;
    macro_mask_t load_claims;
    int reserver;
    bit fits[CtrlAgents];
    int expected_gnt;

    reserver = -1;
    reserved = '0;
    for (int agent = CtrlAgents - 1; agent >= 0; agent--) begin
      if (ctrl_req[agent].valid && agent_wait[agent] >= int'(ReserveWait)) reserver = agent;
    end
    if (reserver >= 0) reserved = ctrl_req[reserver].macros_first;

    load_claims = '0;
    for (int port = 0; port < LoadPorts; port++) begin
      int macro;
      int other;
      bit must_block;
      bit lost;
      bit held;
      if (!load_req_valid[port]) continue;
      macro = int'(macro_of(load_req[port].addr));
      other = 1 - port;
      must_block = claimed_model[macro] || reserved[macro];
      lost = load_req_valid[other] && load_req_ready[other] &&
          macro_of(load_req[other].addr) == macro_of(load_req[port].addr) &&
          load_req[other].addr[PaddrWidth-1:4] != load_req[port].addr[PaddrWidth-1:4];
      held = fill_rsp_valid[port] && fill_wait[port] >= int'(ReserveWait);
      if (load_req_ready[port]) begin
        check(!must_block, $sformatf(
              "port %0d accepted a load on claimed or reserved macro %0d", port, macro));
        load_claims[macro] = 1'b1;
      end else begin
        check(must_block || lost || held, {
              $sformatf(
                  "port %0d not ready without a reason: fill %0d wait %0d reserver %0d",
                  port,
                  fill_rsp_valid[port],
                  fill_wait[port],
                  reserver
              ),
              $sformatf(
                  " macro %0d other %0d/%0d addr %h/%h",
                  macro,
                  load_req_valid[other],
                  load_req_ready[other],
                  load_req[port].addr,
                  load_req[other].addr
              )
              });
        if (lost && !must_block && !held) begin
          int phase;
          phase = other ^ (cycle & 1);
          cov[CovPortClash]++;
          if (precedence_phase < 0) precedence_phase = phase;
          check(phase == precedence_phase, "precedence did not swap");
        end
      end
    end
    if (&(load_req_valid & load_req_ready)) begin
      bit same_macro;
      bit same_chunk;
      same_macro = macro_of(load_req[0].addr) == macro_of(load_req[1].addr);
      same_chunk = load_req[0].addr[PaddrWidth-1:4] == load_req[1].addr[PaddrWidth-1:4];
      check(!same_macro || same_chunk, "two loads accepted on one macro");
      if (same_chunk) cov[CovSharedChunk]++;
    end

    // control-port grant
    check(popcount(32'(ctrl_gnt)) <= 1, "more than one grant");
    expected_gnt = -1;
    for (int agent = 0; agent < CtrlAgents; agent++) begin
      fits[agent] = ctrl_req[agent].valid
          && (ctrl_req[agent].macros_first & (claimed_model | load_claims)) == '0;
      if (fits[agent] && expected_gnt < 0) expected_gnt = agent;
    end
    if (reserver >= 0) expected_gnt = fits[reserver] ? reserver : -1;
    for (int agent = 0; agent < CtrlAgents; agent++) begin
      check(ctrl_gnt[agent] == (agent == expected_gnt), $sformatf(
            "agent %0d grant %0d, expected agent %0d", agent, ctrl_gnt[agent], expected_gnt));
      if (ctrl_gnt[agent] && agent_wait[agent] >= int'(ReserveWait)) cov[CovReservedGrant]++;
      if (ctrl_req[agent].valid && !ctrl_gnt[agent]) agent_wait[agent]++;
      else agent_wait[agent] = 0;
      if (agent_wait[agent] > agent_wait_max[agent]) agent_wait_max[agent] = agent_wait[agent];
      check(agent_wait[agent] <= int'(AgentWaitBound), $sformatf(
            "agent %0d waited %0d cycles", agent, agent_wait[agent]));
    end
  endtask

  task automatic check_loads();
    // advance the model one stage
    for (int port = 0; port < LoadPorts; port++) begin
      for (int stage = 4; stage > 0; stage--) pipe_m[port][stage] = pipe_m[port][stage-1];
      pipe_m[port][0] = empty_rec();
      if (load_req_valid[port] && load_req_ready[port]) begin
        load_rec_t rec;
        thread_t   thread;
        rec = empty_rec();
        thread = load_req[port].thread;
        rec.valid = 1'b1;
        rec.req = load_req[port];
        rec.launched = !tx_state[thread].aborted;
        rec.tx = tx_state[thread].active && !tx_state[thread].aborted;
        rec.epoch = tx_state[thread].epoch;
        if (!rec.launched) cov[CovAbortedDrop]++;
        pipe_m[port][0] = rec;
        accepted_loads++;
      end
      for (int stage = 0; stage < 4; stage++) begin
        if (pipe_m[port][stage].tx && tx_abort[pipe_m[port][stage].req.thread]) begin
          if (!pipe_m[port][stage].dead) cov[CovDeadLoad]++;
          pipe_m[port][stage].dead = 1'b1;
        end
      end
    end

    // kept lines: a winning load ends its reservation once it has performed or its thread
    // aborts, a transactional one also when its transaction ends
    for (int port = 0; port < LoadPorts; port++) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        check(reserve_out[port][thread].valid == win_m[port][thread].valid &&
              (!win_m[port][thread].valid || reserve_out[port][thread].line == win_m[port][thread].line),
              $sformatf("port %0d kept line for thread %0d", port, thread));
        win_next[port][thread] = win_m[port][thread];
      end
    end
    for (int port = 0; port < LoadPorts; port++) begin
      load_rec_t rec;
      rec = pipe_m[port][3];
      if (rec.valid && rec.launched && !rec.dead && !rec.req.device &&
          (rec.action == ExpOk || (rec.action == ExpMiss && miss_ack[port]))) begin
        for (int owner = 0; owner < LoadPorts; owner++) begin
          for (int thread = 0; thread < NumThreads; thread++) begin
            if (win_m[owner][thread].valid && win_m[owner][thread].thread == int'(rec.req.thread)
                && win_m[owner][thread].id == rec.req.id
                && win_m[owner][thread].line == line_of(rec.req.addr)) begin
              win_next[owner][thread].valid = 1'b0;
              cov[CovWinDone]++;
            end
          end
        end
      end
    end
    for (int port = 0; port < LoadPorts; port++) begin
      for (int thread = 0; thread < NumThreads; thread++) begin
        win_m_t win;
        win = win_m[port][thread];
        if (win.valid && (tx_abort[win.thread] || tx_state[win.thread].aborted ||
                          (win.tx && (!tx_state[win.thread].active ||
                                      tx_state[win.thread].epoch != win.epoch)))) begin
          win_next[port][thread].valid = 1'b0;
        end
      end
    end

    for (int port = 0; port < LoadPorts; port++) begin
      // c1: the own thread's store buffer and the refusal query
      if (pipe_m[port][1].valid) begin
        pipe_m[port][1].fwd =
            forward_of(int'(pipe_m[port][1].req.thread), pipe_m[port][1].req.addr);
      end
      begin
        load_rec_t rec;
        bit expect_query;
        int thread;
        rec = pipe_m[port][1];
        thread = int'(rec.req.thread);
        expect_query = older_wins_phase() && rec.valid && rec.launched && !rec.req.device &&
            tx_state[1-thread].active;
        check(refuse_query[port].valid == expect_query, $sformatf(
              "port %0d refusal query %0d, expected %0d", port, refuse_query[port].valid,
              expect_query));
        if (expect_query) begin
          age_t expect_age;
          expect_age.timestamp = rec.tx ? stamp[thread] : time_now;
          expect_age.core = CoreId;
          expect_age.thread = rec.req.thread;
          check(refuse_query[port].requester == expect_age &&
                refuse_query[port].line == line_of(rec.req.addr) &&
                refuse_query[port].holder == thread_t'(1 - thread), $sformatf(
                "port %0d refusal query key", port));
          ow_cov[OwQuery]++;
        end
      end

      // c2: hit, conflicts, read set
      begin
        load_rec_t rec;
        bit expect_read;
        bit expect_touch;
        bit expect_take;
        bit expect_release;
        rec = pipe_m[port][2];
        expect_read = 1'b0;
        expect_touch = 1'b0;
        expect_take = 1'b0;
        expect_release = 1'b0;
        rec.action = ExpNone;
        if (rec.valid && rec.launched && !rec.dead) begin
          logic [ChunkBytes-1:0] need;
          bit forward_all;
          bit forward_any;
          line_addr_t line;
          int thread;
          int other;
          need = need_of(rec.req.addr, rec.req.size);
          forward_all = (rec.fwd.hit & need) == need;
          forward_any = (rec.fwd.hit & need) != '0;
          line = line_of(rec.req.addr);
          thread = int'(rec.req.thread);
          other = 1 - thread;
          if (rec.req.device) begin
            if (rec.tx) begin
              abort_exp_t exp;
              exp.due = cycle + 1;
              exp.thread = thread;
              exp.cause = CauseDisallowed;
              exp.line = line;
              abort_exp.push_back(exp);
              cov[CovDeviceTx]++;
            end else if (forward_any) begin
              rec.action = ExpReplay;
              cov[CovDeviceReplay]++;
            end else begin
              rec.action = ExpMiss;
              cov[CovDeviceMiss]++;
            end
          end else begin
            lookup_result_t result;
            bit clash;
            bit holder;
            result = lookup(set_of(line), tag_of(line));
            clash = ctrl_update.valid && ctrl_update.set == set_of(line) &&
                ((result.hit && ctrl_update.way == result.way) ||
                 (ctrl_update.tag_write && ctrl_update.tag == tag_of(line)));
            // a transactional load steps aside for any control-port operation on its line
            if (!clash && rec.tx && ctrl_c2_valid && ctrl_c2_line == line) begin
              clash = 1'b1;
              cov[CovLineReplay]++;
            end
            // and for a line kept from its thread by an operation that aborted it
            if (!clash && rec.tx && model_reserved(thread, line)) begin
              clash = 1'b1;
              cov[CovReservedReplay]++;
            end
            holder = result.hit && result.write[other];
            expect_release = older_wins_phase() && !clash && !holder &&
                (result.hit || forward_all || !forward_any) && !(result.hit && result.read[other]);
            if (clash) begin
              rec.action = ExpReplay;
              cov[CovUpdateReplay]++;
            end else if (holder) begin
              bit holder_older;
              bit refused;
              rec.action = ExpReplay;
              holder_older = !rec.tx || older_than(stamp[other], other, stamp[thread], thread);
              refused = older_wins_phase() && holder_older && refuse_allowed[port];
              if (tx_state[other].draining) begin
                cov[CovConflictDraining]++;
                if (older_wins_phase()) ow_cov[OwDraining]++;
              end else if (refused) begin
                expect_take = 1'b1;
                ow_cov[OwRefused]++;
              end else if (!(older_wins_phase() && holder_older && rec.tx) &&
                           win_m[port][other].valid &&
                           !(win_m[port][other].id == rec.req.id && win_m[port][other].line == line))
                           begin
                // the port already keeps a line from this holder for another load
                cov[CovWinWait]++;
              end else begin
                abort_exp_t exp;
                bit self;
                self = older_wins_phase() && holder_older && rec.tx;
                exp.due = cycle + 1;
                exp.thread = self ? thread : other;
                exp.cause = CauseConflict;
                exp.line = line;
                abort_exp.push_back(exp);
                cov[CovConflictAbort]++;
                if (!self) begin
                  win_next[port][other].valid = 1'b1;
                  win_next[port][other].thread = thread;
                  win_next[port][other].id = rec.req.id;
                  win_next[port][other].line = line;
                  win_next[port][other].tx = rec.tx;
                  win_next[port][other].epoch = rec.epoch;
                  cov[CovWinKept]++;
                end
                if (older_wins_phase()) begin
                  if (!holder_older) ow_cov[OwRequesterOlder]++;
                  else if (self) ow_cov[OwSpentTx]++;
                  else ow_cov[OwSpentPlain]++;
                end
              end
            end else if (result.hit) begin
              int macro;
              macro = macro_index(set_of(line), int'(rec.req.addr[5:4]));
              rec.action = ExpOk;
              rec.data = load_bytes(
                  ref_mem[macro][row_of(
                      set_of(line), result.way
                  )],
                  rec.fwd,
                  rec.req.addr,
                  rec.req.size
              );
              rec.word_used = !forward_all;
              rec.way = result.way;
              rec.holders = result.read | result.write;
              rec.clean = result.state == MesiS || (result.state == MesiE && result.write == '0);
              expect_read = rec.tx;
              expect_touch = 1'b1;
              cov[CovHit]++;
              if (forward_any) cov[CovHitMerge]++;
            end else if (forward_all) begin
              rec.action = ExpOk;
              rec.data   = load_bytes('0, rec.fwd, rec.req.addr, rec.req.size);
              cov[CovForwardFull]++;
            end else if (forward_any) begin
              rec.action = ExpReplay;
              cov[CovForwardPartialMiss]++;
            end else begin
              rec.action = ExpMiss;
            end
          end
        end
        check(tag_read_set[port] == expect_read, $sformatf(
              "port %0d read-set %0d, expected %0d", port, tag_read_set[port], expect_read));
        if (expect_read) begin
          check(tag_thread[port] == rec.req.thread, "read-set thread");
          cov[CovReadSet]++;
        end
        check(tag_touch[port] == expect_touch, $sformatf("port %0d touch", port));
        check(refuse_take[port] == expect_take, $sformatf(
              "port %0d refusal take %0d, expected %0d", port, refuse_take[port], expect_take));
        check(refuse_tx[port] == (expect_take && rec.tx), $sformatf(
              "port %0d transactional take %0d, expected %0d", port, refuse_tx[port],
              expect_take && rec.tx));
        check(refuse_release[port].valid == expect_release, $sformatf(
              "port %0d release %0d, expected %0d", port, refuse_release[port].valid,
              expect_release));
        if (expect_release) begin
          check(refuse_release[port].requester.core == CoreId &&
                refuse_release[port].requester.thread == rec.req.thread &&
                refuse_release[port].line == line_of(rec.req.addr), $sformatf(
                "port %0d release key", port));
          ow_cov[OwRelease]++;
        end
        pipe_m[port][2] = rec;
      end

      // c3: miss request
      begin
        load_rec_t rec;
        bit expect_miss;
        rec = pipe_m[port][3];
        rec.rsp = ExpNone;
        expect_miss = rec.valid && rec.launched && !rec.dead && rec.action == ExpMiss;
        check(miss_req[port].valid == expect_miss, $sformatf(
              "port %0d miss request %0d, expected %0d", port, miss_req[port].valid, expect_miss));
        if (expect_miss && miss_req[port].valid) begin
          check(miss_req[port].kind == (rec.req.device ? MissDevice : MissLoad), "miss kind");
          check(miss_req[port].thread == rec.req.thread, "miss thread");
          check(miss_req[port].tx == rec.tx, "miss tx");
          check(miss_req[port].epoch == rec.epoch, "miss epoch");
          check(miss_req[port].id == rec.req.id, "miss id");
          check(miss_req[port].addr == rec.req.addr, "miss address");
          check(miss_req[port].size == rec.req.size, "miss size");
          if (miss_ack[port]) begin
            mshr_entry_t entry;
            entry.ready_at = cycle + $urandom_range(24, 2);
            entry.rsp = '0;
            entry.rsp.thread = rec.req.thread;
            entry.rsp.id = rec.req.id;
            entry.rsp.data = {$urandom, $urandom};
            entry.rsp.status = LoadOk;
            entry.tx = rec.tx;
            entry.thread = int'(rec.req.thread);
            entry.epoch = rec.epoch;
            mshr_q[port].push_back(entry);
            cov[CovMissAck]++;
          end else begin
            rec.rsp = ExpReplay;
            cov[CovMissNack]++;
          end
        end else if (rec.valid && rec.launched && !rec.dead) begin
          if (rec.action == ExpOk) rec.rsp = ExpOk;
          if (rec.action == ExpReplay) rec.rsp = ExpReplay;
          if (rec.action == ExpOk) check_word(rec);
        end
        pipe_m[port][3] = rec;
      end

      // c4: response, or a miss response taken in the cycle before
      begin
        load_rec_t rec;
        bit expect_pipe;
        rec = pipe_m[port][4];
        check(ecc_report[port].valid == (rec.valid && rec.report.valid), $sformatf(
              "port %0d error report %0d, expected %0d", port, ecc_report[port].valid,
              rec.valid && rec.report.valid));
        if (rec.valid && rec.report.valid && ecc_report[port].valid) begin
          check(ecc_report[port] == rec.report, $sformatf(
                "port %0d error report %p, expected %p", port, ecc_report[port], rec.report));
        end
        expect_pipe = rec.valid && rec.rsp != ExpNone;
        check(!(expect_pipe && fill_taken_prev[port]), $sformatf(
              "port %0d took a miss response into an occupied slot", port));
        if (expect_pipe) begin
          check(load_rsp_valid[port], $sformatf("port %0d response missing", port));
          check(load_rsp[port].thread == rec.req.thread && load_rsp[port].id == rec.req.id,
                $sformatf(
                "port %0d response id %0d, expected %0d", port, load_rsp[port].id, rec.req.id));
          check(load_rsp[port].status == (rec.rsp == ExpOk ? LoadOk :
                                          rec.rsp == ExpError ? LoadError : LoadReplay),
                $sformatf("port %0d load %0d status %0d", port, rec.req.id,
                          load_rsp[port].status));
          if (rec.rsp == ExpError) begin
            check(load_rsp[port].data == '0, $sformatf(
                  "port %0d load %0d data %h with status error", port, rec.req.id,
                  load_rsp[port].data));
          end
          if (rec.rsp == ExpReplay) reissue_q.push_back(rec);
          if (rec.rsp == ExpOk) begin
            check(load_rsp[port].data == rec.data, $sformatf(
                  "port %0d load %0d addr %h size %0d data %h, expected %h",
                  port,
                  rec.req.id,
                  rec.req.addr,
                  rec.req.size,
                  load_rsp[port].data,
                  rec.data
                  ));
          end
        end else if (fill_dropped_prev[port]) begin
          check(!load_rsp_valid[port], $sformatf(
                "port %0d passed on a transactional miss response taken in its abort cycle", port));
          cov[CovFillDropped]++;
        end else if (fill_taken_prev[port]) begin
          check(load_rsp_valid[port] && load_rsp[port] == fill_payload_prev[port], $sformatf(
                "port %0d miss response not passed on", port));
          cov[CovFillTaken]++;
        end else begin
          check(!load_rsp_valid[port], $sformatf("port %0d unexpected response", port));
        end
      end

      // miss responses wait a bounded time
      if (fill_rsp_valid[port] && fill_rsp_ready[port]) begin
        if (fill_wait[port] >= int'(ReserveWait)) cov[CovFillHeld]++;
        if (fill_wait[port] > fill_wait_max) fill_wait_max = fill_wait[port];
      end
      check(fill_wait[port] <= int'(FillWaitBound), $sformatf(
            "port %0d miss response waited %0d cycles", port, fill_wait[port]));
    end

    for (int port = 0; port < LoadPorts; port++) begin
      for (int thread = 0; thread < NumThreads; thread++) win_m[port][thread] = win_next[port][thread];
    end
  endtask

  // the word of a load that hit, as the dut decodes it in C3 from this cycle's macro output
  task automatic check_word(ref load_rec_t rec);
    int macro;
    int word;
    line_addr_t line;
    check_t syndrome;
    bit poisoned;
    bit uncorrectable;
    line = line_of(rec.req.addr);
    macro = macro_index(set_of(line), int'(rec.req.addr[5:4]));
    word = int'(rec.req.addr[3]);
    if (inject_kind[macro] == InjectNone) return;
    if (inject_word[macro] != word) begin
      cov[CovErrorOtherWord]++;
      return;
    end
    if (!rec.word_used) begin
      cov[CovErrorForwarded]++;
      return;
    end

    syndrome = '0;
    if (inject_kind[macro] inside {InjectSingle, InjectDouble, InjectPoisonSingle}) begin
      syndrome ^= flip_syndrome(inject_first[macro]);
    end
    if (inject_kind[macro] == InjectDouble) syndrome ^= flip_syndrome(inject_second[macro]);
    uncorrectable = inject_kind[macro] == InjectDouble;
    poisoned = inject_kind[macro] inside {InjectPoison, InjectPoisonSingle};

    if (syndrome != '0) begin
      rec.report.valid = 1'b1;
      rec.report.uncorrectable = uncorrectable;
      rec.report.set = set_of(line);
      rec.report.way = rec.way;
      rec.report.word = rec.req.addr[5:3];
      rec.report.syndrome = MaxCheckWidth'(syndrome);
      rec.report.line_known = 1'b1;
      rec.report.line = line;
    end

    if (poisoned || uncorrectable) begin
      if (rec.tx) begin
        abort_exp_t exp;
        exp.due = cycle + 1;
        exp.thread = int'(rec.req.thread);
        exp.cause = CauseError;
        exp.line = line;
        abort_exp.push_back(exp);
        rec.rsp = ExpReplay;
        cov[CovErrorTx]++;
      end else if (uncorrectable && rec.clean) begin
        // the scrub drops a clean line, so the load replays and refetches it
        rec.rsp = ExpReplay;
        cov[CovErrorRefetch]++;
      end else begin
        rec.rsp = ExpError;
        cov[CovErrorPlain]++;
      end
      if (poisoned && syndrome == '0) cov[CovErrorPoison]++;
      if (poisoned && syndrome != '0) cov[CovErrorPoisonCorrected]++;
      // an uncorrectable word aborts every active holder of the line as the hit saw it; a
      // poisoned one with a clean code aborts no other thread
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (!rec.holders[thread] || !tx_state[thread].active) continue;
        if (uncorrectable) begin
          abort_exp_t exp;
          exp.due = cycle + 1;
          exp.thread = thread;
          exp.cause = CauseError;
          exp.line = line;
          abort_exp.push_back(exp);
          if (thread != int'(rec.req.thread) || !rec.tx) cov[CovErrorHolder]++;
        end else if (thread != int'(rec.req.thread)) begin
          cov[CovErrorPoisonHolder]++;
        end
      end
    end else begin
      cov[CovErrorCorrected]++;
    end
  endtask

  task automatic check_aborts();
    for (int thread = 0; thread < NumThreads; thread++) begin
      bit any;
      abort_cause_e best;
      bit line_ok;
      any = 1'b0;
      best = CauseDisallowed;
      line_ok = 1'b0;
      foreach (abort_exp[i]) begin
        if (abort_exp[i].due == cycle && abort_exp[i].thread == thread) begin
          if (!any || abort_exp[i].cause == CauseError ||
              (best != CauseError && abort_exp[i].cause < best)) begin
            best = abort_exp[i].cause;
          end
          any = 1'b1;
        end
      end
      foreach (abort_exp[i]) begin
        if (abort_exp[i].due == cycle && abort_exp[i].thread == thread
            && abort_exp[i].cause == best && abort_exp[i].line == abort[thread].line) begin
          line_ok = 1'b1;
        end
      end
      check(abort[thread].valid == any, $sformatf(
            "thread %0d abort request %0d, expected %0d", thread, abort[thread].valid, any));
      if (any && abort[thread].valid) begin
        check(abort[thread].cause == best && line_ok, $sformatf(
              "thread %0d abort cause %0d line %h", thread, abort[thread].cause, abort[thread].line
              ));
      end
    end
    for (int i = abort_exp.size() - 1; i >= 0; i--) begin
      if (abort_exp[i].due <= cycle) abort_exp.delete(i);
    end
  endtask

  task automatic check_misc();
    // transactional loads in c0..c4
    for (int thread = 0; thread < NumThreads; thread++) begin
      bit busy;
      busy = 1'b0;
      for (int port = 0; port < LoadPorts; port++) begin
        for (int stage = 0; stage < 5; stage++) begin
          if (pipe_m[port][stage].valid && pipe_m[port][stage].launched && pipe_m[port][stage].tx
              && int'(pipe_m[port][stage].req.thread) == thread) begin
            busy = 1'b1;
          end
        end
      end
      check(tx_loads_busy[thread] == busy, $sformatf(
            "thread %0d loads busy %0d, expected %0d", thread, tx_loads_busy[thread], busy));
    end

    // agents' macro reads and writes pass through the mux
    for (int i = read_checks.size() - 1; i >= 0; i--) begin
      if (read_checks[i].when == cycle) begin
        // the macro's stored chunk, ahead of any error put on its output
        check(sram_rdata[read_checks[i].macro] == read_checks[i].data, $sformatf(
              "agent read of macro %0d", read_checks[i].macro));
        read_checks.delete(i);
      end
    end
    for (int agent = 0; agent < CtrlAgents; agent++) begin
      line_access_t access;
      access = agent_access[agent];
      if (!access.valid) continue;
      for (int bank = 0; bank < ChunksPerLine; bank++) begin
        int macro;
        if (!access.banks[bank]) continue;
        macro = bank * 4 + int'(access.set_low);
        check(
            macro_req[macro] && macro_write[macro] == access.write
              && macro_row[macro] == access.row
              && (!access.write || macro_wdata[macro] == access.data[bank]),
            $sformatf("agent %0d access of macro %0d", agent, macro));
      end
    end

  endtask

  task automatic observe();
    check_acceptance();
    check_loads();
    check_aborts();
    check_misc();
    obs_accept = load_req_valid & load_req_ready;
    obs_gnt = ctrl_gnt;
    obs_read_set = tag_read_set;
    for (int port = 0; port < LoadPorts; port++) begin
      obs_read_set_set[port] = c1_set_q[port];
      obs_read_set_tag[port] = tag_tag[port];
    end
    obs_thread = tag_thread;
    obs_lookup = tag_lookup;
    obs_set = tag_set;
    obs_macro_req = macro_req;
    obs_macro_write = macro_write;
    obs_macro_row = macro_row;
    obs_macro_wdata = macro_wdata;
    obs_abort = abort;
    obs_fill_take = fill_rsp_valid & fill_rsp_ready;
    for (int port = 0; port < LoadPorts; port++) begin
      obs_fill_drop[port] = fill_rsp_tx[port] && tx_abort[fill_rsp[port].thread];
    end
    obs_update = ctrl_update;
    if (load_req_valid == '1) offered_cycles++;
  endtask

  // phases

  task automatic idle_inputs();
    load_req_valid = '0;
    load_req = '0;
    tag_result = '0;
    ctrl_req = '0;
    ctrl_update = '0;
    ctrl_lookup = 1'b0;
    ctrl_set = '0;
    ctrl_tag = '0;
    ctrl_c2_valid = 1'b0;
    agent_access = '0;
    macro_rdata = '0;
    forward = '0;
    miss_ack = '0;
    fill_rsp_valid = '0;
    fill_rsp = '0;
    fill_rsp_tx = '0;
    tx_state = '0;
    tx_abort = '0;
    tx_age = '0;
    mode = '0;
    refuse_allowed = '0;
    time_now = '0;
    reserve_other = '0;
  endtask

  int passed;
  int failed;

  // one random phase of the run
  typedef struct {
    string      name;
    phase_cfg_t cfg;
    int         inject_pct;
    bit         need_coverage;
    real        min_rate;
  } phase_row_t;

  task automatic run_phase(string name, phase_cfg_t cfg, bit need_coverage, real min_rate);
    int  errors_before;
    real rate;
    pc = cfg;
    errors_before = errors;
    errors = 0;
    cycle = 0;
    for (int i = 0; i < CovCount; i++) cov[i] = 0;
    init_phase();

    // reset: every ready low
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    load_req_valid = '1;
    fill_rsp_valid = '1;
    for (int agent = 0; agent < CtrlAgents; agent++) ctrl_req[agent].valid = 1'b1;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      #1;
      check(load_req_ready == '0 && fill_rsp_ready == '0 && ctrl_gnt == '0, "ready during reset");
    end
    idle_inputs();
    @(negedge clk);
    rst_n = 1'b1;

    repeat (cfg.cycles) begin
      @(negedge clk);
      if (cycle > 0) end_of_cycle();
      else cycle = 1;
      start_of_cycle();
      drive_inputs();
      #1;
      drive_answers();
      #1;
      observe();
    end

    for (int i = 0; i < CovCount; i++) cov_total[i] += cov[i];
    if (need_coverage) begin
      for (int i = 0; i < FirstKeptCov; i++) begin
        if (cov[i] == 0) fail($sformatf("coverage point %s never reached", cov_e'(i)));
      end
    end
    if (cfg.kind == PhaseOlderWins) begin
      for (int i = 0; i < OwCount; i++) begin
        if (ow_cov[i] == 0) fail($sformatf("coverage point %s never reached", ow_cov_e'(i)));
      end
    end
    rate = real'(accepted_loads) / real'(cfg.cycles);
    if (min_rate > 0.0) begin
      if (rate < min_rate) fail($sformatf("%0.3f loads per cycle, below %0.2f", rate, min_rate));
    end
    $write("%s %s: %0d cycles, %0d checks, %0d errors, %0.3f loads per cycle,",
           errors == 0 ? "PASS" : "FAIL", name, cfg.cycles, checks, errors, rate);
    $display(
        " %0d cycles with both ports offered, agent waits %0d/%0d/%0d, miss response wait %0d",
        offered_cycles, agent_wait_max[0], agent_wait_max[1], agent_wait_max[2], fill_wait_max);
    if (need_coverage) begin
      string line;
      line = "  coverage:";
      for (int i = 0; i < CovCount; i++) line = {line, $sformatf(" %s=%0d", cov_e'(i), cov[i])};
      if (cfg.kind == PhaseOlderWins) begin
        for (int i = 0; i < OwCount; i++) begin
          line = {line, $sformatf(" %s=%0d", ow_cov_e'(i), ow_cov[i])};
        end
      end
      $display("%s", line);
    end
    if (errors == 0) passed++;
    else failed++;
    errors = errors_before + errors;
    checks = 0;
  endtask


  // directed cases, driven cycle by cycle

  set_t dir_c1_set[LoadPorts];

  task automatic dir_start();
    pc = '{kind: PhaseMixed, cycles: 0, load_pct: 0, device_pct: 0, store_pct: 0, snoop_pct: 0,
           fill_pct: 0, tx_pct: 0, ack_pct: 0, pool_lines: 0, cached_pct: 0, allowed_pct: 0};
    init_phase();
    idle_inputs();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int port = 0; port < LoadPorts; port++) dir_c1_set[port] = '0;
    cycle = 0;
    for (int thread = 0; thread < NumThreads; thread++) begin
      tx_age[thread].timestamp = timestamp_t'(100 + thread);
      tx_age[thread].core = CoreId;
      tx_age[thread].thread = thread_t'(thread);
    end
  endtask

  // a cached line in state E, with the W bits given
  function automatic way_t dir_place(line_addr_t line, logic [NumThreads-1:0] write);
    set_t set;
    set = set_of(line);
    for (int way = 0; way < NumWays; way++) begin
      if (state_m[set][way] == MesiI) begin
        tag_m[set][way] = tag_of(line);
        state_m[set][way] = MesiE;
        read_m[set][way] = '0;
        write_m[set][way] = write;
        return way_t'(way);
      end
    end
    return '0;
  endfunction

  function automatic load_req_t dir_load(int thread, int id, line_addr_t line);
    load_req_t req;
    req = '0;
    req.thread = thread_t'(thread);
    req.id = load_id_t'(id);
    req.addr = {line, 6'h08};
    req.size = SizeDouble;
    return req;
  endfunction

  // inputs of one cycle are set before this; the tag copies answer the dut's lookups
  task automatic dir_settle();
    #1;
    for (int port = 0; port < LoadPorts; port++) begin
      tag_result[port] = lookup(dir_c1_set[port], tag_tag[port]);
      for (int thread = 0; thread < NumThreads; thread++) forward[thread][port] = '0;
    end
    #1;
  endtask

  // state writes of the cycle, then the next cycle with one-cycle inputs cleared
  task automatic dir_clock();
    for (int port = 0; port < LoadPorts; port++) begin
      if (tag_read_set[port]) begin
        lookup_result_t result;
        result = lookup(dir_c1_set[port], tag_tag[port]);
        if (result.hit) read_m[dir_c1_set[port]][result.way][tag_thread[port]] = 1'b1;
      end
    end
    if (ctrl_update.valid) begin
      write_m[ctrl_update.set][ctrl_update.way] =
          (write_m[ctrl_update.set][ctrl_update.way] & ~ctrl_update.write_clear) |
          ctrl_update.write_set;
    end
    for (int port = 0; port < LoadPorts; port++) begin
      if (tag_lookup[port]) dir_c1_set[port] = tag_set[port];
    end
    @(negedge clk);
    cycle++;
    load_req_valid = '0;
    ctrl_lookup = 1'b0;
    ctrl_set = '0;
    ctrl_tag = '0;
    ctrl_update = '0;
    tx_abort = '0;
    miss_ack = '0;
  endtask

  // A transactional load of thread 0 and a control-port operation of thread 1 on the same
  // line, the load's C2 one cycle before, in, or one cycle after the operation's C2. The
  // operation sets W(T1) in its C2 when writes is set, else it decides without a state write.
  task automatic dir_meet(int offset, bit writes);
    line_addr_t line;
    way_t way;
    int op_c2;
    int load_c0;
    bit expect_read;
    bit expect_abort;
    line = new_line(NumSets);
    way = dir_place(line, '0);
    for (int thread = 0; thread < NumThreads; thread++) begin
      tx_state[thread] = '0;
      tx_state[thread].active = 1'b1;
      tx_state[thread].epoch = epoch_t'(1);
    end
    op_c2 = 4;
    load_c0 = op_c2 + offset - 2;
    expect_read = (offset < 0) || (offset > 0 && !writes);
    expect_abort = (offset > 0) && writes;
    for (int step = 0; step <= op_c2 + 5; step++) begin
      if (step == load_c0) begin
        load_req_valid[0] = 1'b1;
        load_req[0] = dir_load(0, 7, line);
      end
      if (step == op_c2 - 1) begin
        ctrl_lookup = 1'b1;
        ctrl_set = set_of(line);
      end
      if (step == op_c2) begin
        ctrl_tag = tag_of(line);
        if (writes) begin
          ctrl_update.valid = 1'b1;
          ctrl_update.set = set_of(line);
          ctrl_update.way = way;
          ctrl_update.write_set[1] = 1'b1;
        end
      end
      dir_settle();
      if (step == load_c0) check(load_req_ready[0], "directed load not accepted");
      if (step == load_c0 + 2) begin
        check(tag_read_set[0] == expect_read, $sformatf(
              "offset %0d writes %0d: read-set %0d, expected %0d", offset, writes,
              tag_read_set[0], expect_read));
      end
      // the operation reads the load's R bit on the live state when the load came first
      if (step == op_c2 && offset < 0) begin
        check(read_m[set_of(line)][way][0], "R(T0) not in the state at the operation's C2");
      end
      if (step == load_c0 + 3) begin
        check(abort[1].valid == expect_abort && !abort[0].valid, $sformatf(
              "offset %0d writes %0d: abort %0d/%0d, expected thread 1 %0d", offset, writes,
              abort[0].valid, abort[1].valid, expect_abort));
        if (expect_abort) begin
          check(abort[1].cause == CauseConflict && abort[1].line == line, "abort cause or line");
        end
      end
      if (step == load_c0 + 4) begin
        check(load_rsp_valid[0] && load_rsp[0].id == load_id_t'(7) &&
              load_rsp[0].status == (expect_read ? LoadOk : LoadReplay), $sformatf(
              "offset %0d writes %0d: response %0d status %0d", offset, writes,
              load_rsp_valid[0], load_rsp[0].status));
      end
      dir_clock();
    end
  endtask

  // one load on a port, checked at C2 (read set), C3 (miss, abort) and C4 (response)
  typedef struct {
    bit read;
    bit miss;
    int abort_thread;
    bit replay;
  } dir_expect_t;

  task automatic dir_one(string what, int port, int thread, int id, line_addr_t line,
                         dir_expect_t exp);
    for (int step = 0; step <= 4; step++) begin
      if (step == 0) begin
        load_req_valid[port] = 1'b1;
        load_req[port] = dir_load(thread, id, line);
      end
      dir_settle();
      if (step == 0) check(load_req_ready[port], {what, ": load not accepted"});
      if (step == 2) begin
        check(tag_read_set[port] == exp.read, $sformatf(
              "%s: read-set %0d, expected %0d", what, tag_read_set[port], exp.read));
      end
      if (step == 3) begin
        check(miss_req[port].valid == exp.miss, $sformatf(
              "%s: miss request %0d, expected %0d", what, miss_req[port].valid, exp.miss));
        for (int other = 0; other < NumThreads; other++) begin
          check(abort[other].valid == (exp.abort_thread == other), $sformatf(
                "%s: abort of thread %0d is %0d", what, other, abort[other].valid));
        end
        miss_ack[port] = exp.miss;
      end
      if (step == 4) begin
        if (exp.miss) begin
          check(!load_rsp_valid[port], {what, ": response to a taken miss"});
        end else begin
          check(load_rsp_valid[port] && load_rsp[port].id == load_id_t'(id) &&
                load_rsp[port].status == (exp.replay ? LoadReplay : LoadOk), $sformatf(
                "%s: response %0d status %0d", what, load_rsp_valid[port], load_rsp[port].status));
        end
      end
      if (step == 3 && exp.miss) begin
        // the acknowledge is seen by the pipe in this cycle
        #1;
      end
      dir_clock();
    end
  endtask

  function automatic dir_expect_t outcome(bit read, bit miss, int abort_thread, bit replay);
    dir_expect_t exp;
    exp.read = read;
    exp.miss = miss;
    exp.abort_thread = abort_thread;
    exp.replay = replay;
    return exp;
  endfunction

  task automatic dir_check_kept(int port, int thread, bit valid, line_addr_t line, string what);
    check(reserve_out[port][thread].valid == valid &&
          (!valid || reserve_out[port][thread].line == line), $sformatf(
          "%s: port %0d kept line for thread %0d valid %0d", what, port, thread,
          reserve_out[port][thread].valid));
  endtask

  // lines kept from a thread by the fill path or by a winning load
  task automatic dir_reserve(int part);
    line_addr_t line_x;
    line_addr_t line_y;
    way_t way_x;

    case (part)
      // the fill keeps X from thread 0
      0: begin
        line_x = new_line(NumSets);
        line_y = new_line(NumSets);
        void'(dir_place(line_x, '0));
        void'(dir_place(line_y, '0));
        tx_state = '0;
        tx_state[0].active = 1'b1;
        tx_state[0].epoch = epoch_t'(1);
        tx_state[1].active = 1'b1;
        tx_state[1].epoch = epoch_t'(1);
        reserve_other[0][0].valid = 1'b1;
        reserve_other[0][0].line = line_x;
        dir_one("kept from T0, T0 load", 0, 0, 1, line_x, outcome(0, 0, -1, 1));
        dir_one("kept from T0, T0 load of another line", 0, 0, 2, line_y,
                outcome(1, 0, -1, 0));
        dir_one("kept from T0, T1 load", 1, 1, 3, line_x, outcome(1, 0, -1, 0));
        tx_state[0].active = 1'b0;
        dir_one("kept from T0, T0 plain load", 0, 0, 4, line_x, outcome(0, 0, -1, 0));
        reserve_other = '0;
      end
      // a plain load of thread 0 aborts thread 1 and keeps X until it has been sent again
      1: begin
        line_x = new_line(NumSets);
        way_x = dir_place(line_x, 2'b10);
        tx_state = '0;
        tx_state[1].active = 1'b1;
        tx_state[1].epoch = epoch_t'(1);
        dir_one("plain winner", 0, 0, 5, line_x, outcome(0, 0, 1, 1));
        dir_check_kept(0, 1, 1'b1, line_x, "plain winner");
        tx_abort[1] = 1'b1;
        dir_settle();
        dir_clock();
        state_m[set_of(line_x)][way_x] = MesiI;
        write_m[set_of(line_x)][way_x] = '0;
        tx_state[1].epoch = epoch_t'(2);
        dir_one("aborted T1 loads the kept line", 1, 1, 9, line_x, outcome(0, 0, -1, 1));
        dir_check_kept(0, 1, 1'b1, line_x, "before the reissue");
        dir_one("plain winner sent again on port 1", 1, 0, 5, line_x, outcome(0, 1, -1, 0));
        dir_check_kept(0, 1, 1'b0, line_x, "after the reissue");
        dir_one("T1 loads the released line", 0, 1, 9, line_x, outcome(0, 1, -1, 0));
      end
      // a second winning load on the same port waits for the first
      2: begin
        line_x = new_line(NumSets);
        line_y = new_line(NumSets);
        void'(dir_place(line_x, 2'b10));
        void'(dir_place(line_y, 2'b10));
        tx_state = '0;
        tx_state[1].active = 1'b1;
        tx_state[1].epoch = epoch_t'(1);
        dir_one("first winner", 0, 0, 1, line_x, outcome(0, 0, 1, 1));
        dir_one("second winner, same port", 0, 0, 2, line_y, outcome(0, 0, -1, 1));
        dir_check_kept(0, 1, 1'b1, line_x, "second winner, same port");
        dir_one("second winner, other port", 1, 0, 2, line_y, outcome(0, 0, 1, 1));
        dir_check_kept(1, 1, 1'b1, line_y, "second winner, other port");
      end
      // a transactional winner gives the line up when its own transaction aborts
      3: begin
        line_x = new_line(NumSets);
        void'(dir_place(line_x, 2'b10));
        tx_state = '0;
        tx_state[0].active = 1'b1;
        tx_state[0].epoch = epoch_t'(1);
        tx_state[1].active = 1'b1;
        tx_state[1].epoch = epoch_t'(1);
        dir_one("transactional winner", 0, 0, 3, line_x, outcome(0, 0, 1, 1));
        dir_check_kept(0, 1, 1'b1, line_x, "transactional winner");
        tx_abort[0] = 1'b1;
        dir_settle();
        dir_clock();
        dir_check_kept(0, 1, 1'b0, line_x, "winner aborted");
      end
      default: ;
    endcase
  endtask

  // A lookup with a tag error is not used: the load replays at t+4 without R, PLRU touch, miss,
  // abort or refusal, whatever the line's state.
  task automatic dir_tag_error(int part);
    line_addr_t line;
    way_t way;
    int port;
    port = part % LoadPorts;
    line = new_line(NumSets);
    tx_state = '0;
    case (part)
      // plain hit
      0: way = dir_place(line, '0);
      // transactional hit
      1: begin
        way = dir_place(line, '0);
        tx_state[0].active = 1'b1;
        tx_state[0].epoch = epoch_t'(1);
      end
      // a line held with W by the other thread, which a plain load would abort
      2: begin
        way = dir_place(line, 2'b10);
        tx_state[1].active = 1'b1;
        tx_state[1].epoch = epoch_t'(1);
      end
      // the same under older wins, where a refusal would be taken
      3: begin
        way = dir_place(line, 2'b10);
        tx_state[1].active = 1'b1;
        tx_state[1].epoch = epoch_t'(1);
        mode.policy = PolicyOlderWins;
        refuse_allowed = '1;
      end
      // a miss, which would go to the MSHR file
      default: way = '0;
    endcase
    tag_error_on = 1'b1;
    tag_error_set = set_of(line);
    for (int step = 0; step <= 4; step++) begin
      if (step == 0) begin
        load_req_valid[port] = 1'b1;
        load_req[port] = dir_load(0, 11, line);
      end
      dir_settle();
      if (step == 0) check(load_req_ready[port], "tag error case: load not accepted");
      if (step == 2) begin
        check(!tag_read_set[port] && !tag_touch[port] && !refuse_take[port], $sformatf(
              "tag error case %0d: read-set %0d touch %0d refusal %0d", part,
              tag_read_set[port], tag_touch[port], refuse_take[port]));
      end
      if (step == 3) begin
        check(!miss_req[port].valid && !abort[0].valid && !abort[1].valid, $sformatf(
              "tag error case %0d: miss %0d aborts %0d %0d", part, miss_req[port].valid,
              abort[0].valid, abort[1].valid));
      end
      if (step == 4) begin
        check(load_rsp_valid[port] && load_rsp[port].id == load_id_t'(11) &&
              load_rsp[port].status == LoadReplay, $sformatf(
              "tag error case %0d: response %0d status %0d", part, load_rsp_valid[port],
              load_rsp[port].status));
      end
      dir_clock();
    end
    tag_error_on = 1'b0;
    check(read_m[set_of(line)][way] == '0 || part > 3, "tag error case: R bit set");
    mode.policy = PolicyRequesterWins;
    refuse_allowed = '0;

    // the same line again without the error hits
    if (part == 0) begin
      dir_one("after the scrub", port, 0, 12, line, outcome(0, 0, -1, 0));
    end

    // a blocked port has its ready low for the cycle, the other port is unaffected
    if (part == 4) begin
      load_block = 2'b01;
      load_req_valid = '1;
      load_req[0] = dir_load(0, 13, line);
      load_req[1] = dir_load(1, 14, new_line(NumSets));
      dir_settle();
      check(!load_req_ready[0] && load_req_ready[1], $sformatf(
            "blocked port 0: ready %b", load_req_ready));
      load_block = '0;
      dir_clock();
    end
  endtask

  // A miss response of thread 1 taken in its abort cycle is dropped when it is transactional and
  // passed on when it is plain. A transactional replay taken in the cycle before the abort cycle
  // leaves in the abort cycle.
  task automatic dir_fill_abort(int part);
    load_rsp_t rsp;
    string what;
    what = (part == 0) ? "transactional response in the abort cycle" :
        (part == 1) ? "plain response in the abort cycle" : "replay before the abort cycle";
    rsp = '0;
    rsp.thread = 1'b1;
    rsp.id = load_id_t'(13 + part);
    rsp.status = (part == 2) ? LoadReplay : LoadOk;
    rsp.data = (part == 2) ? '0 : 64'h0123_4567_89ab_cdef;
    tx_state[1].active = 1'b1;
    tx_state[1].depth = 3'd1;

    fill_rsp_valid[0] = 1'b1;
    fill_rsp[0] = rsp;
    fill_rsp_tx[0] = part != 1;
    tx_abort[1] = part != 2;
    dir_settle();
    check(fill_rsp_ready[0], {what, ": miss response not taken"});
    dir_clock();

    fill_rsp_valid[0] = 1'b0;
    fill_rsp_tx[0] = 1'b0;
    if (part == 2) tx_abort[1] = 1'b1;
    dir_settle();
    if (part == 0) begin
      check(!load_rsp_valid[0], {what, ": response after the abort cycle"});
    end else begin
      check(load_rsp_valid[0] && load_rsp[0] == rsp, $sformatf(
            "%s: response %0d status %0d", what, load_rsp_valid[0], load_rsp[0].status));
    end
    dir_clock();
  endtask

  task automatic run_directed(string name, int kind);
    int errors_before;
    errors_before = errors;
    errors = 0;
    checks = 0;
    // a reset before every case
    for (int index = 0; index < ((kind == 0) ? 6 : (kind == 1) ? 4 : (kind == 2) ? 5 : 3); index++)
    begin
      dir_start();
      // offsets -1, 0 and 1, each without and then with the state write
      if (kind == 0) dir_meet(index / 2 - 1, index % 2);
      else if (kind == 1) dir_reserve(index);
      else if (kind == 2) dir_tag_error(index);
      else dir_fill_abort(index);
    end
    $display("%s %s: %0d checks, %0d errors", errors == 0 ? "PASS" : "FAIL", name, checks, errors);
    if (errors == 0) passed++;
    else failed++;
    errors = errors_before + errors;
    checks = 0;
  endtask

  initial begin
    phase_row_t row;
    phase_row_t phases[$];
    string directed[$];
    passed = 0;
    failed = 0;
    errors = 0;
    for (int i = 0; i < CovCount; i++) cov_total[i] = 0;
    checks = 0;
    gen_id = 0;
    sb_next_id = 0;
    load_block = '0;
    tag_error_on = 1'b0;
    tag_error_set = '0;
    idle_inputs();
    build_code_columns();
    inject_pct = 0;

    directed.push_back("control_port_meet");
    directed.push_back("kept_lines");
    directed.push_back("tag_error");
    directed.push_back("miss_response_abort");

    row.name = "mixed";
    row.cfg = '{
        kind: PhaseMixed,
        cycles: 40000,
        load_pct: 60,
        device_pct: 4,
        store_pct: 30,
        snoop_pct: 8,
        fill_pct: 8,
        tx_pct: 5,
        ack_pct: 70,
        pool_lines: 48,
        cached_pct: 70,
        allowed_pct: 0
    };
    row.inject_pct = 3;
    row.need_coverage = 1'b1;
    row.min_rate = 0.0;
    phases.push_back(row);

    row.name = "saturated";
    row.cfg = '{
        kind: PhaseSaturated,
        cycles: 30000,
        load_pct: 100,
        device_pct: 3,
        store_pct: 25,
        snoop_pct: 10,
        fill_pct: 10,
        tx_pct: 5,
        ack_pct: 90,
        pool_lines: 96,
        cached_pct: 50,
        allowed_pct: 0
    };
    row.inject_pct = 3;
    row.need_coverage = 1'b1;
    row.min_rate = 0.0;
    phases.push_back(row);

    row.name = "older_wins";
    row.cfg = '{
        kind: PhaseOlderWins,
        cycles: 40000,
        load_pct: 80,
        device_pct: 2,
        store_pct: 30,
        snoop_pct: 6,
        fill_pct: 6,
        tx_pct: 20,
        ack_pct: 80,
        pool_lines: 24,
        cached_pct: 80,
        allowed_pct: 50
    };
    row.inject_pct = 3;
    row.need_coverage = 1'b1;
    row.min_rate = 0.0;
    phases.push_back(row);

    row.name = "hammer";
    row.cfg = '{
        kind: PhaseHammer,
        cycles: 10000,
        load_pct: 100,
        device_pct: 0,
        store_pct: 25,
        snoop_pct: 30,
        fill_pct: 30,
        tx_pct: 0,
        ack_pct: 90,
        pool_lines: 24,
        cached_pct: 100,
        allowed_pct: 0
    };
    row.inject_pct = 2;
    row.need_coverage = 1'b0;
    row.min_rate = 0.0;
    phases.push_back(row);

    row.name = "throughput_full";
    row.cfg = '{
        kind: PhaseThroughputFull,
        cycles: 20000,
        load_pct: 100,
        device_pct: 0,
        store_pct: 0,
        snoop_pct: 0,
        fill_pct: 0,
        tx_pct: 0,
        ack_pct: 100,
        pool_lines: 0,
        cached_pct: 100,
        allowed_pct: 0
    };
    row.inject_pct = 0;
    row.need_coverage = 1'b0;
    row.min_rate = 1.8;
    phases.push_back(row);

    row.name = "throughput_small";
    row.cfg = '{
        kind: PhaseThroughputSmall,
        cycles: 20000,
        load_pct: 100,
        device_pct: 0,
        store_pct: 0,
        snoop_pct: 0,
        fill_pct: 0,
        tx_pct: 0,
        ack_pct: 100,
        pool_lines: 16,
        cached_pct: 100,
        allowed_pct: 0
    };
    row.inject_pct = 0;
    row.need_coverage = 1'b0;
    row.min_rate = 1.8;
    phases.push_back(row);

    // One call of each test task, because Verilator copies a task with all it calls into every
    // call site.
    foreach (directed[kind]) run_directed(directed[kind], kind);
    foreach (phases[index]) begin
      inject_pct = phases[index].inject_pct;
      run_phase(phases[index].name, phases[index].cfg, phases[index].need_coverage,
                phases[index].min_rate);
    end

    begin
      string line;
      bit reached;
      reached = 1'b1;
      line = "kept-line coverage over all phases:";
      for (int i = FirstKeptCov; i < CovCount; i++) begin
        line = {line, $sformatf(" %s=%0d", cov_e'(i), cov_total[i])};
        if (cov_total[i] == 0) reached = 1'b0;
      end
      $display("%s", line);
      if (reached) passed++;
      else failed++;
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit test failed");
    $finish;
  end

endmodule

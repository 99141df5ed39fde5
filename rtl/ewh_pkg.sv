package ewh_pkg;

  // fixed geometry
  localparam int unsigned PaddrWidth = 40;
  localparam int unsigned OffsetWidth = 6;
  localparam int unsigned LineAddrWidth = PaddrWidth - OffsetWidth;

  // The reduced build for layout keeps every width except the set index.
`ifdef EWH_REDUCED
  localparam int unsigned SetWidth = 5;
`else
  localparam int unsigned SetWidth = 7;
`endif

  localparam int unsigned Sets = 2 ** SetWidth;
  localparam int unsigned TagWidth = LineAddrWidth - SetWidth;
  localparam int unsigned WayWidth = 3;
  localparam int unsigned Ways = 8;
  localparam int unsigned Threads = 2;
  localparam int unsigned ThreadWidth = 1;
  localparam int unsigned LoadIdWidth = 6;
  localparam int unsigned CoreIdWidth = 6;
  localparam int unsigned TimeWidth = 48;
  localparam int unsigned EpochWidth = 3;
  localparam int unsigned DepthWidth = 3;
  localparam int unsigned AbortCountWidth = 16;
  localparam int unsigned CodeWidth = 8;
  localparam int unsigned LoadDataWidth = 64;
  localparam int unsigned ChunkBytes = 16;
  localparam int unsigned ChunkWidth = 8 * ChunkBytes;
  localparam int unsigned ChunksPerLine = 4;
  localparam int unsigned LineWidth = 512;
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned BeatWidth = 8 * BeatBytes;
  localparam int unsigned Banks = ChunksPerLine;
  localparam int unsigned MacrosPerBank = 4;
  localparam int unsigned Macros = Banks * MacrosPerBank;
  localparam int unsigned MacroRowWidth = SetWidth - 2 + WayWidth;
  localparam int unsigned SnoopIdWidth = 8;
  localparam int unsigned TxnIdWidth = 5;
  localparam int unsigned BudgetWidth = 11;
  localparam int unsigned SbIndexWidth = 4;
  localparam int unsigned SbEntries = 2 ** SbIndexWidth;
  localparam int unsigned RunWidth = 8;
  localparam int unsigned BackoffLimitWidth = 3;
  localparam int unsigned HoldWidth = 16;

  // error protection: SECDED per 64-bit word with its poison bit, and per tag; each unit uses
  // the constants of its own code
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned WordWidth = 64;
  localparam int unsigned WordsPerChunk = ChunkWidth / WordWidth;
  localparam int unsigned WordsPerBeat = BeatWidth / WordWidth;
  localparam int unsigned WordsPerLine = LineWidth / WordWidth;
  localparam int unsigned WordIndexWidth = 3;
  localparam int unsigned DataCheckWidth = 8;
  localparam int unsigned DataPayloadWidth = WordWidth + 1;
  localparam int unsigned DataCodeWidth = DataPayloadWidth + DataCheckWidth;
  localparam int unsigned TagCheckWidth = 7;
  localparam int unsigned TagCodeWidth = TagWidth + TagCheckWidth;
  localparam int unsigned CheckMacroWidth = 32;
  localparam int unsigned TagCheckRowWidth = Ways * TagCheckWidth;
  localparam int unsigned CodeBitWidth = 7;
  localparam int unsigned MaxCheckWidth = 8;
  /* verilator lint_on UNUSEDPARAM */

  // configuration, limits checked in ewh_apb_regs
  typedef struct packed {
    int unsigned MshrEntries;
    int unsigned MshrTargets;
    int unsigned MshrReserved;
    int unsigned MshrActiveWindow;
    int unsigned FillBuffers;
    int unsigned WbEntries;
    int unsigned TrackerEntries;
    int unsigned MaxNesting;
    int unsigned SigBits;
    int unsigned SigFilters;
    int unsigned CounterWidth;
    int unsigned ReserveWait;
    int unsigned BudgetMin;
    int unsigned BudgetMax;
  } ewh_cfg_t;

  localparam ewh_cfg_t DefaultCfg = '{
`ifdef EWH_REDUCED
      MshrEntries: 8,
`else
      MshrEntries: 16,
`endif
      MshrTargets: 8,
      MshrReserved: 4,
      MshrActiveWindow: 64,
      FillBuffers: 4,
      WbEntries: 8,
      TrackerEntries: 8,
      MaxNesting: 7,
      SigBits: 1024,
      SigFilters: 2,
      CounterWidth: 32,
      ReserveWait: 4,
      BudgetMin: 16,
      BudgetMax: 1024
  };

  // fabric transaction IDs: MSHR entries, write-back entries, device writes
  localparam int unsigned TxnMshrBase = 0;
  localparam int unsigned TxnWbBase = 16;
  localparam int unsigned TxnDeviceBase = 24;

  typedef logic [PaddrWidth-1:0] paddr_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [ThreadWidth-1:0] thread_t;
  typedef logic [LoadIdWidth-1:0] load_id_t;
  typedef logic [CoreIdWidth-1:0] core_id_t;
  typedef logic [TimeWidth-1:0] timestamp_t;
  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic [Macros-1:0] macro_mask_t;
  typedef logic [MacroRowWidth-1:0] macro_row_t;

  typedef enum logic [1:0] {
    MesiI = 2'd0,
    MesiS = 2'd1,
    MesiE = 2'd2,
    MesiM = 2'd3
  } mesi_e;

  // age: smaller is older
  typedef struct packed {
    timestamp_t timestamp;
    core_id_t   core;
    thread_t    thread;
  } age_t;

  // serial-number compare, so that ages stay ordered across a wrap of the time base
  function automatic logic age_older(age_t a, age_t b);
    logic [TimeWidth-1:0] diff;
    diff = a.timestamp - b.timestamp;
    if (diff != '0) return diff[TimeWidth-1];
    if (a.core != b.core) return a.core < b.core;
    return a.thread < b.thread;
  endfunction

  // core load channel
  typedef enum logic [1:0] {
    SizeByte   = 2'd0,
    SizeHalf   = 2'd1,
    SizeWord   = 2'd2,
    SizeDouble = 2'd3
  } access_size_e;

  typedef struct packed {
    thread_t      thread;
    load_id_t     id;
    paddr_t       addr;
    access_size_e size;
    logic         device;
  } load_req_t;

  typedef enum logic [1:0] {
    LoadOk     = 2'd0,
    LoadReplay = 2'd1,
    LoadError  = 2'd2
  } load_status_e;

  typedef struct packed {
    thread_t                  thread;
    load_id_t                 id;
    logic [LoadDataWidth-1:0] data;
    load_status_e             status;
  } load_rsp_t;

  // core store channel
  typedef struct packed {
    thread_t               thread;
    paddr_t                addr;
    logic [ChunkWidth-1:0] data;
    logic [ChunkBytes-1:0] mask;
    logic                  device;
  } store_req_t;

  // transaction commands and responses
  typedef enum logic [1:0] {
    TxBegin  = 2'd0,
    TxCommit = 2'd1,
    TxAbort  = 2'd2,
    TxAck    = 2'd3
  } tx_op_e;

  // abandon is read with ACK only
  typedef struct packed {
    thread_t               thread;
    tx_op_e                op;
    logic [CodeWidth-1:0]  code;
    logic                  abandon;
  } tx_cmd_t;

  typedef enum logic [2:0] {
    RspBegin      = 3'd0,
    RspCommit     = 3'd1,
    RspAbort      = 3'd2,
    RspAck        = 3'd3,
    RspAbortEvent = 3'd4
  } tx_rsp_op_e;

  typedef enum logic [1:0] {
    TxOk      = 2'd0,
    TxAborted = 2'd1,
    TxError   = 2'd2
  } tx_result_e;

  // Listed in rank order, the lower code winning among causes raised in one cycle, except that
  // CauseError ranks first.
  typedef enum logic [2:0] {
    CauseNone       = 3'd0,
    CauseConflict   = 3'd1,
    CauseCapacity   = 3'd2,
    CauseExplicit   = 3'd3,
    CauseInterrupt  = 3'd4,
    CauseNesting    = 3'd5,
    CauseDisallowed = 3'd6,
    CauseError      = 3'd7
  } abort_cause_e;

  localparam int unsigned AbortCauses = 7;

  typedef enum logic {
    HintRetry    = 1'b0,
    HintFallBack = 1'b1
  } retry_hint_e;

  typedef struct packed {
    thread_t                    thread;
    tx_rsp_op_e                 op;
    tx_result_e                 result;
    abort_cause_e               cause;
    logic [CodeWidth-1:0]       code;
    line_addr_t                 line;
    logic [DepthWidth-1:0]      depth;
    logic [AbortCountWidth-1:0] consecutive_aborts;
    retry_hint_e                hint;
    logic [RunWidth-1:0]        run;
  } tx_rsp_t;

  // fabric request channel
  typedef enum logic [2:0] {
    ReqReadShared  = 3'd0,
    ReqReadUnique  = 3'd1,
    ReqWriteBack   = 3'd2,
    ReqWriteClean  = 3'd3,
    ReqReadDevice  = 3'd4,
    ReqWriteDevice = 3'd5
  } fab_req_op_e;

  typedef struct packed {
    fab_req_op_e            op;
    core_id_t               source;
    logic [TxnIdWidth-1:0]  txn;
    paddr_t                 addr;
    access_size_e           size;
    age_t                   age;
    logic                   tx;
  } fab_req_t;

  // fabric snoop channel
  typedef enum logic {
    SnpShared = 1'b0,
    SnpUnique = 1'b1
  } fab_snp_op_e;

  typedef struct packed {
    fab_snp_op_e             op;
    logic [SnoopIdWidth-1:0] id;
    line_addr_t              line;
    age_t                    age;
    logic                    tx;
  } fab_snp_t;

  // responses from the L1
  typedef enum logic [2:0] {
    RspSnpAck     = 3'd0,
    RspSnpAckData = 3'd1,
    RspSnpRetry   = 3'd2,
    RspSnpRefuse  = 3'd3,
    RspCompAck    = 3'd4
  } fab_rsp_out_op_e;

  typedef struct packed {
    fab_rsp_out_op_e         op;
    core_id_t                source;
    logic [SnoopIdWidth-1:0] id;
  } fab_rsp_out_t;

  // responses from the home node
  typedef enum logic [1:0] {
    RspWbAck     = 2'd0,
    RspDeviceAck = 2'd1,
    RspCancel    = 2'd2
  } fab_rsp_in_op_e;

  typedef struct packed {
    fab_rsp_in_op_e        op;
    logic [TxnIdWidth-1:0] txn;
  } fab_rsp_in_t;

  // data beats; beat 0 holds bytes 0 to 31 of the line
  typedef struct packed {
    logic                    snoop;
    core_id_t                source;
    logic [SnoopIdWidth-1:0] id;
    logic                    beat;
    logic [BeatWidth-1:0]    data;
    logic [BeatBytes-1:0]    mask;
    logic [WordsPerBeat-1:0] poison;
  } fab_dat_out_t;

  typedef struct packed {
    logic [TxnIdWidth-1:0] txn;
    logic                  beat;
    mesi_e                   grant;
    logic [BeatWidth-1:0]    data;
    logic [WordsPerBeat-1:0] poison;
  } fab_dat_in_t;

  // run-time modes from the register block
  typedef enum logic {
    PolicyRequesterWins = 1'b0,
    PolicyOlderWins     = 1'b1
  } conflict_policy_e;

  typedef enum logic {
    CapacityShared   = 1'b0,
    CapacityWayMasks = 1'b1
  } capacity_mode_e;

  typedef enum logic {
    OverflowAbort = 1'b0,
    OverflowSpill = 1'b1
  } overflow_mode_e;

  typedef struct packed {
    conflict_policy_e                policy;
    capacity_mode_e                  capacity;
    overflow_mode_e                  overflow;
    logic [BudgetWidth-1:0]          budget;
    logic [Threads-1:0][Ways-1:0]    way_mask;
    logic                            predictor;
    logic [BackoffLimitWidth-1:0]    backoff_limit;
    logic [RunWidth-1:0]             fallback_run;
    logic [HoldWidth-1:0]            hold_cap;
  } mode_cfg_t;

  // per-thread transaction state seen by every unit
  typedef struct packed {
    logic                  active;
    logic                  aborted;
    logic                  draining;
    epoch_t                epoch;
    logic [DepthWidth-1:0] depth;
  } tx_state_t;

  // abort request from one source, for one thread; winner_tx marks a conflict lost to a
  // transactional winner
  typedef struct packed {
    logic         valid;
    abort_cause_e cause;
    line_addr_t   line;
    epoch_t       epoch;
    logic         winner_tx;
  } abort_req_t;

  // Tag array: lookup result of one port. With tag_error set a counted way of the set has a
  // tag error in this copy, and the rest of the result must not be used.
  typedef struct packed {
    logic                hit;
    way_t                way;
    mesi_e               state;
    logic [Threads-1:0]  read;
    logic [Threads-1:0]  write;
    logic                tag_error;
  } lookup_result_t;

  // tag array: victim for a fill
  typedef struct packed {
    logic               valid;
    way_t               way;
    tag_t               tag;
    mesi_e              state;
    logic [Threads-1:0] read;
  } victim_t;

  // tag array: a way of the control copy compared under a tag held from a retire pass
  typedef struct packed {
    logic    valid;
    thread_t thread;
    set_t    set;
    way_t    way;
    tag_t    tag;
  } tag_pin_t;

  // tag array: one line's state change from the control port
  typedef struct packed {
    logic               valid;
    set_t               set;
    way_t               way;
    logic               tag_write;
    tag_t               tag;
    logic               state_write;
    mesi_e              state;
    logic [Threads-1:0] read_set;
    logic [Threads-1:0] read_clear;
    logic [Threads-1:0] write_set;
    logic [Threads-1:0] write_clear;
    logic               touch;
  } state_update_t;

  // control-port agents: snoop unit, fill path, store drain, data scrub
  typedef enum logic [1:0] {
    AgentSnoop = 2'd0,
    AgentFill  = 2'd1,
    AgentDrain = 2'd2,
    AgentScrub = 2'd3
  } ctrl_agent_e;

  localparam int unsigned CtrlAgents = 4;

  // abort sources of one thread, fed to its transaction manager
  typedef enum logic [2:0] {
    SourceSnoop  = 3'd0,
    SourceLoad   = 3'd1,
    SourceDrain  = 3'd2,
    SourceMshr   = 3'd3,
    SourceStore  = 3'd4,
    SourceScrub  = 3'd5
  } abort_source_e;

  localparam int unsigned AbortSources = 6;

  // refusal tracker users
  localparam int unsigned TrackerPorts = 4;
  localparam int unsigned TrackerSnoop = 0;
  localparam int unsigned TrackerLoad0 = 1;
  localparam int unsigned TrackerLoad1 = 2;
  localparam int unsigned TrackerDrain = 3;

  // A line kept for an operation that aborted its holder and will retry. The entry is indexed
  // by the aborted thread, whose transactional accesses to the line replay until it clears.
  typedef struct packed {
    logic       valid;
    line_addr_t line;
  } reserve_t;

  localparam int unsigned ReserveSources = 4;
  localparam int unsigned ReserveFill = 0;
  localparam int unsigned ReserveDrain = 1;
  localparam int unsigned ReserveLoad0 = 2;
  localparam int unsigned ReserveLoad1 = 3;

  // winning load that holds a reservation, and a load that went ahead
  typedef struct packed {
    logic       valid;
    thread_t    thread;
    load_id_t   id;
    line_addr_t line;
    logic       tx;
    epoch_t     epoch;
  } load_win_t;

  typedef struct packed {
    logic       valid;
    thread_t    thread;
    load_id_t   id;
    line_addr_t line;
  } load_done_t;

  // true when a reservation of any source keeps the line from the thread
  function automatic logic line_reserved(reserve_t [ReserveSources-1:0][Threads-1:0] reserve,
                                         thread_t thread, line_addr_t line);
    logic match;
    match = 1'b0;
    for (int source = 0; source < ReserveSources; source++) begin
      match |= reserve[source][thread].valid && (reserve[source][thread].line == line);
    end
    return match;
  endfunction

  // request for the control tag port in cycle t+1 and data macros in t+2 and t+3
  typedef struct packed {
    logic        valid;
    logic        tag_port;
    macro_mask_t macros_first;
    macro_mask_t macros_second;
  } ctrl_req_t;

  // check bits and poison of one word, kept in the companion check macro
  typedef struct packed {
    logic                      poison;
    logic [DataCheckWidth-1:0] check;
  } word_meta_t;

  typedef word_meta_t [WordsPerChunk-1:0] chunk_meta_t;

  // outcome of one decoded codeword
  typedef struct packed {
    logic                      corrected;
    logic                      uncorrectable;
    logic [MaxCheckWidth-1:0]  syndrome;
  } ecc_status_t;

  // data macro access in the cycle it is driven; chunk b goes to macro {b, set_low}, and the
  // writer encodes the meta of every chunk it writes
  typedef struct packed {
    logic                                     valid;
    logic                                     write;
    logic [1:0]                               set_low;
    logic [ChunksPerLine-1:0]                 banks;
    macro_row_t                               row;
    logic [ChunksPerLine-1:0][ChunkWidth-1:0] data;
    chunk_meta_t [ChunksPerLine-1:0]          meta;
  } line_access_t;

  // miss or ownership request into the MSHR file
  typedef enum logic [1:0] {
    MissLoad   = 2'd0,
    MissOwn    = 2'd1,
    MissDevice = 2'd2
  } miss_kind_e;

  typedef struct packed {
    logic                     valid;
    miss_kind_e               kind;
    thread_t                  thread;
    logic                     tx;
    epoch_t                   epoch;
    load_id_t                 id;
    paddr_t                   addr;
    access_size_e             size;
  } miss_req_t;

  // store-buffer head and forwarding
  typedef struct packed {
    logic                  valid;
    logic [SbIndexWidth-1:0] index;
    paddr_t                addr;
    logic [ChunkWidth-1:0] data;
    logic [ChunkBytes-1:0] mask;
    logic                  tx;
    logic                  committed;
    logic                  owned;
    logic                  device;
  } sb_entry_t;

  typedef struct packed {
    logic [ChunkBytes-1:0] hit;
    logic [ChunkWidth-1:0] data;
  } forward_t;

  // write-back buffer entry request
  typedef struct packed {
    logic                    write_clean;
    line_addr_t              line;
    logic [LineWidth-1:0]    data;
    logic [WordsPerLine-1:0] poison;
  } wb_push_t;

  // refusal tracker query, presented the cycle before the decision that may refuse
  typedef struct packed {
    logic       valid;
    age_t       requester;
    line_addr_t line;
    thread_t    holder;
  } refuse_query_t;

  // drain-side outcome of an ownership lookup on a store-buffer entry
  typedef struct packed {
    logic                    valid;
    logic [SbIndexWidth-1:0] index;
    logic                    owned;
    logic                    requested;
  } sb_mark_t;

  // MSHR entry seen by a snoop of its line
  typedef struct packed {
    logic    hit;
    logic    exclusive;
    logic    tx;
    thread_t thread;
  } mshr_probe_t;

  // tag copy of a lookup port
  typedef enum logic [1:0] {
    CopyLoad0   = 2'd0,
    CopyLoad1   = 2'd1,
    CopyControl = 2'd2
  } tag_copy_e;

  // One error found by one operation. An operation that finds several reports the lowest way or
  // word; the syndrome of a tag error uses its low TagCheckWidth bits.
  typedef struct packed {
    logic                      valid;
    logic                      tag;
    tag_copy_e                 copy;
    logic                      uncorrectable;
    set_t                      set;
    way_t                      way;
    logic [WordIndexWidth-1:0] word;
    logic [MaxCheckWidth-1:0]  syndrome;
    logic                      line_known;
    line_addr_t                line;
  } ecc_report_t;

  // scrub queue and retired-way table
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned ScrubEntries = 4;
  localparam int unsigned ScrubHistory = 4;
  localparam int unsigned RetiredWays = 8;
  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic [1:0] {
    ScrubData   = 2'd0,
    ScrubTag    = 2'd1,
    ScrubRetire = 2'd2
  } scrub_kind_e;

  // One queued operation. A data scrub names the row by its chunk of the line; line is the
  // address of the access that found the error, used when all three tag copies are lost.
  typedef struct packed {
    logic        valid;
    scrub_kind_e kind;
    set_t        set;
    way_t        way;
    logic [1:0]  chunk;
    logic        line_known;
    line_addr_t  line;
  } scrub_op_t;

  // one entry of the retired-way table
  typedef struct packed {
    logic valid;
    set_t set;
    way_t way;
  } retired_way_t;

  localparam int unsigned ScrubDataEntries = ScrubEntries - 1;
  localparam int unsigned ScrubSources = 4;
  // the kept entry is numbered after the data entries
  localparam int unsigned ScrubEntryWidth = $clog2(ScrubEntries);

  // end of a pass: free the entry, keep it (a data scrub with its word known lost, or a retire
  // to try again), or scrub the row or tag of a retire that is not made
  typedef enum logic [1:0] {
    ScrubFree   = 2'd0,
    ScrubAgain  = 2'd1,
    ScrubDemote = 2'd3
  } scrub_outcome_e;

  typedef struct packed {
    logic                       valid;
    logic [ScrubEntryWidth-1:0] entry;
    scrub_outcome_e             outcome;
  } scrub_done_t;

  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned EccReporters = 8;
  localparam int unsigned ReportLoad0 = 0;
  localparam int unsigned ReportLoad1 = 1;
  localparam int unsigned ReportTag0 = 2;
  localparam int unsigned ReportTag1 = 3;
  localparam int unsigned ReportTagControl = 4;
  localparam int unsigned ReportDrain = 5;
  localparam int unsigned ReportFill = 6;
  localparam int unsigned ReportSnoop = 7;
  /* verilator lint_on UNUSEDPARAM */

  // Flips one or two codeword bits of the next write of the data array (word 0 of the lowest
  // macro written) or of the tag arrays (the written way, in all three copies).
  typedef struct packed {
    logic                    valid;
    logic                    tag;
    logic                    two;
    logic [CodeBitWidth-1:0] first;
    logic [CodeBitWidth-1:0] second;
  } ecc_inject_t;

  // Hsiao columns: every odd weight from 3 up, each weight in increasing value
  function automatic logic [MaxCheckWidth-1:0] hsiao_column(int unsigned index,
                                                             int unsigned check_width);
    int unsigned seen;
    seen = 0;
    for (int unsigned weight = 3; weight <= check_width; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_width); value++) begin
        if ($countones(value) == weight) begin
          if (seen == index) return MaxCheckWidth'(value);
          seen++;
        end
      end
    end
    return '0;
  endfunction

  typedef logic [DataPayloadWidth-1:0][DataCheckWidth-1:0] data_columns_t;
  typedef logic [TagWidth-1:0][TagCheckWidth-1:0] tag_columns_t;

  function automatic data_columns_t data_code_columns();
    data_columns_t columns;
    for (int unsigned index = 0; index < DataPayloadWidth; index++) begin
      columns[index] = hsiao_column(index, DataCheckWidth);
    end
    return columns;
  endfunction

  function automatic tag_columns_t tag_code_columns();
    tag_columns_t columns;
    for (int unsigned index = 0; index < TagWidth; index++) begin
      columns[index] = TagCheckWidth'(hsiao_column(index, TagCheckWidth));
    end
    return columns;
  endfunction

  // parity-check matrices, one column per payload bit; payload bit WordWidth of a data word is
  // its poison bit
  /* verilator lint_off UNUSEDPARAM */
  localparam data_columns_t DataCodeColumns = data_code_columns();
  localparam tag_columns_t TagCodeColumns = tag_code_columns();
  /* verilator lint_on UNUSEDPARAM */

  // address helpers
  // each helper takes a whole address and uses only its own field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_addr_t line_of(paddr_t addr);
    return addr[PaddrWidth-1:OffsetWidth];
  endfunction

  function automatic set_t set_of(line_addr_t line);
    return line[SetWidth-1:0];
  endfunction

  function automatic tag_t tag_of(line_addr_t line);
    return line[LineAddrWidth-1:SetWidth];
  endfunction

  // a chunk lives in bank addr[5:4], macro set[1:0] of that bank
  function automatic logic [3:0] macro_of(paddr_t addr);
    return {addr[5:4], addr[7:6]};
  endfunction

  function automatic macro_row_t row_of(set_t set, way_t way);
    return {set[SetWidth-1:2], way};
  endfunction

  function automatic macro_mask_t line_macros(set_t set);
    macro_mask_t mask;
    mask = '0;
    for (int bank = 0; bank < ChunksPerLine; bank++) begin
      mask[{bank[1:0], set[1:0]}] = 1'b1;
    end
    return mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

module ewh_l1d
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter type load_req_t = ewh_pkg::load_req_t,
    parameter type load_rsp_t = ewh_pkg::load_rsp_t,
    parameter type store_req_t = ewh_pkg::store_req_t,
    parameter type tx_cmd_t = ewh_pkg::tx_cmd_t,
    parameter type tx_rsp_t = ewh_pkg::tx_rsp_t,
    parameter type fab_req_t = ewh_pkg::fab_req_t,
    parameter type fab_snp_t = ewh_pkg::fab_snp_t,
    parameter type fab_rsp_out_t = ewh_pkg::fab_rsp_out_t,
    parameter type fab_rsp_in_t = ewh_pkg::fab_rsp_in_t,
    parameter type fab_dat_out_t = ewh_pkg::fab_dat_out_t,
    parameter type fab_dat_in_t = ewh_pkg::fab_dat_in_t,
    localparam int unsigned LoadPorts = 2,
    localparam int unsigned NumThreads = Threads
) (
    input logic clk_i,
    input logic rst_ni,

    input core_id_t   core_id_i,
    input timestamp_t time_i,

    input  logic      [LoadPorts-1:0] load_req_valid_i,
    output logic      [LoadPorts-1:0] load_req_ready_o,
    input  load_req_t [LoadPorts-1:0] load_req_i,
    output logic      [LoadPorts-1:0] load_rsp_valid_o,
    output load_rsp_t [LoadPorts-1:0] load_rsp_o,

    input  logic                        store_req_valid_i,
    output logic       [NumThreads-1:0] store_req_ready_o,
    input  store_req_t                  store_req_i,
    output logic       [NumThreads-1:0] store_buffer_empty_o,

    input  logic                     tx_cmd_valid_i,
    output logic    [NumThreads-1:0] tx_cmd_ready_o,
    input  tx_cmd_t                  tx_cmd_i,
    output logic    [NumThreads-1:0] tx_rsp_valid_o,
    output tx_rsp_t [NumThreads-1:0] tx_rsp_o,
    input  logic    [NumThreads-1:0] interrupt_i,

    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [11:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pready_o,
    output logic        apb_pslverr_o,

    output logic     fab_req_valid_o,
    input  logic     fab_req_ready_i,
    output fab_req_t fab_req_o,

    input  logic     fab_snp_valid_i,
    output logic     fab_snp_ready_o,
    input  fab_snp_t fab_snp_i,

    output logic         fab_rsp_out_valid_o,
    input  logic         fab_rsp_out_ready_i,
    output fab_rsp_out_t fab_rsp_out_o,

    input  logic        fab_rsp_in_valid_i,
    output logic        fab_rsp_in_ready_o,
    input  fab_rsp_in_t fab_rsp_in_i,

    output logic         fab_dat_out_valid_o,
    input  logic         fab_dat_out_ready_i,
    output fab_dat_out_t fab_dat_out_o,

    input  logic        fab_dat_in_valid_i,
    output logic        fab_dat_in_ready_o,
    input  fab_dat_in_t fab_dat_in_i
);

  // behavioral stand-in that keeps transactional stores in the store buffer until
  // the commit point and never evicts, so it has no write-back traffic

  typedef struct packed {
    mesi_e        state;
    logic [511:0] data;
    logic [1:0]   read;
    logic [1:0]   write;
  } line_t;

  typedef struct packed {
    paddr_t       addr;
    logic [127:0] data;
    logic [15:0]  mask;
    bit           tx;
    bit           device;
    bit           sent;
    longint       accepted;
  } entry_t;

  typedef struct packed {
    bit           valid;
    bit           acking;
    line_addr_t   line;
    bit           unique_request;
    bit           device;
    bit           tx;
    int           thread;
    paddr_t       addr;
    access_size_e size;
    logic [511:0] data;
    bit [1:0]     beats;
    mesi_e        grant;
  } mshr_t;

  typedef struct packed {
    int           entry;
    int           thread;
    load_id_t     id;
    paddr_t       addr;
    access_size_e size;
    bit           tx;
    int           epoch;
    longint       accepted;
  } target_t;

  typedef struct packed {
    longint    due;
    load_rsp_t rsp;
    bit        tx;
    int        epoch;
  } timed_rsp_t;

  line_t               cache            [line_addr_t];
  entry_t              buffer           [          2] [$];
  mshr_t               mshr             [         16];
  target_t             targets          [          $];
  timed_rsp_t          hit_rsp          [          2] [$];
  timed_rsp_t          miss_rsp         [          $];
  tx_rsp_t             cmd_rsp          [          2] [$];
  fab_req_t            req_q            [          $];
  fab_rsp_out_t        rsp_q            [          $];
  fab_dat_out_t        dat_q            [          $];
  int                  device_txn_thread[         32];
  int                  device_next;

  longint              now;
  int                  state            [          2];
  int                  depth            [          2];
  int                  epoch            [          2];
  int                  consecutive      [          2];
  timestamp_t          age_time         [          2];
  bit                  kept_age         [          2];
  abort_cause_e        pending_cause    [          2];
  logic         [ 7:0] pending_code     [          2];
  line_addr_t          pending_line     [          2];
  bit                  commanded        [          2];
  logic         [31:0] commits          [          2];
  logic         [31:0] abort_count      [          2] [7];
  logic         [31:0] control;
  logic         [31:0] budget;
  logic         [31:0] way_mask;

  // registered views for the combinational readies
  logic         [ 1:0] store_ready_q;
  logic         [ 1:0] empty_q;
  logic         [ 1:0] commit_ok_q;
  int                  state_q          [          2];
  int                  depth_q          [          2];
  logic                precedence_q;
  logic         [ 1:0] live_q;

  localparam int Idle = 0, Active = 1, Aborted = 2;

  // fault injection, to show that the testbench catches a broken design
  int bug;
  initial if (!$value$plusargs("standin_bug=%d", bug)) bug = 0;

  function automatic bit port_ready(int p);
    logic [3:0] macro0, macro1;
    if (!live_q[1]) return 0;
    if (p == 0 && precedence_q == 1'b0) return 1;
    if (p == 1 && precedence_q == 1'b1) return 1;
    macro0 = macro_of(load_req_i[0].addr);
    macro1 = macro_of(load_req_i[1].addr);
    if (!load_req_valid_i[0] || !load_req_valid_i[1]) return 1;
    if (macro0 != macro1) return 1;
    return load_req_i[0].addr[39:4] == load_req_i[1].addr[39:4];
  endfunction

  function automatic bit command_ready(int t);
    if (!live_q[1]) return 0;
    if (state_q[t] != Active) begin
      if (state_q[t] == Idle && tx_cmd_i.op == TxBegin)
        return empty_q[t] && !(apb_psel_i && apb_penable_i && apb_pwrite_i &&
                               apb_paddr_i inside {12'h008, 12'h00C, 12'h010});
      return 1;
    end
    if (tx_cmd_i.op == TxCommit && depth_q[t] == 1) return commit_ok_q[t];
    return 1;
  endfunction

  always_comb begin
    load_req_ready_o[0] = port_ready(0);
    load_req_ready_o[1] = port_ready(1);
    store_req_ready_o = live_q[1] ? store_ready_q : '0;
    store_buffer_empty_o = live_q[1] ? empty_q : '1;
    tx_cmd_ready_o[0] = command_ready(0);
    tx_cmd_ready_o[1] = command_ready(1);
    fab_snp_ready_o = live_q[1];
    fab_rsp_in_ready_o = live_q[1];
    fab_dat_in_ready_o = live_q[1];
    apb_pready_o = live_q[1] && apb_psel_i && apb_penable_i;
  end

  function automatic logic [511:0] line_data(line_addr_t line);
    if (cache.exists(line)) return cache[line].data;
    return '0;
  endfunction

  function automatic bit owned(line_addr_t line);
    return cache.exists(line) && cache[line].state inside {MesiE, MesiM};
  endfunction

  function automatic int find_entry(line_addr_t line);
    for (int i = 0; i < 16; i++) if (mshr[i].valid && mshr[i].line == line) return i;
    return -1;
  endfunction

  function automatic int free_entry();
    for (int i = 0; i < 16; i++) if (!mshr[i].valid && !mshr[i].acking) return i;
    return -1;
  endfunction

  function automatic void abort_thread(int t, abort_cause_e cause, logic [7:0] code,
                                       line_addr_t line, bit command);
    entry_t kept[$];
    if (state[t] != Active) return;
    state[t] = Aborted;
    depth[t] = 0;
    epoch[t]++;
    if (consecutive[t] < 16'hFFFF) consecutive[t]++;
    pending_cause[t] = cause;
    kept_age[t] = cause == CauseConflict;
    pending_code[t] = cause == CauseExplicit ? code : '0;
    pending_line[t] = cause inside {CauseConflict, CauseCapacity, CauseDisallowed} ? line : '0;
    abort_count[t][cause]++;
    foreach (cache[l]) begin
      cache[l].read[t]  = 1'b0;
      cache[l].write[t] = 1'b0;
    end
    foreach (buffer[t][i]) begin
      if (!buffer[t][i].tx) kept.push_back(buffer[t][i]);
      else if (bug == 1 && cache.exists(line_of(buffer[t][i].addr))) write_entry(t, buffer[t][i]);
    end
    buffer[t] = kept;
    if (!command) begin
      tx_rsp_t rsp = '0;
      rsp.thread = thread_t'(t);
      rsp.op = RspAbortEvent;
      rsp.result = TxAborted;
      rsp.cause = cause;
      rsp.code = pending_code[t];
      rsp.line = pending_line[t];
      rsp.consecutive_aborts = 16'(consecutive[t]);
      cmd_rsp[t].push_back(rsp);
    end
  endfunction

  // own store buffer bytes over the line, youngest first
  function automatic logic [63:0] load_bytes(int t, paddr_t addr, access_size_e size);
    logic [ 63:0] value;
    logic [511:0] data;
    value = '0;
    data  = line_data(line_of(addr));
    for (int b = 0; b < (1 << int'(size)); b++) begin
      paddr_t byte_addr;
      logic [7:0] v;
      bit hit;
      byte_addr = addr + paddr_t'(b);
      v = data[8*byte_addr[5:0]+:8];
      hit = 0;
      for (int i = buffer[t].size() - 1; i >= 0 && !hit; i--) begin
        if (!buffer[t][i].device && buffer[t][i].addr == chunk_addr(
                byte_addr
            ) && buffer[t][i].mask[byte_addr[3:0]] && bug != 2) begin
          v   = buffer[t][i].data[8*byte_addr[3:0]+:8];
          hit = 1;
        end
      end
      value[8*b+:8] = v;
    end
    return value;
  endfunction

  function automatic int covered_bytes(int t, paddr_t addr, access_size_e size);
    int covered;
    covered = 0;
    for (int b = 0; b < (1 << int'(size)); b++) begin
      paddr_t byte_addr;
      bit hit;
      byte_addr = addr + paddr_t'(b);
      hit = 0;
      foreach (buffer[t][i])
      if (!buffer[t][i].device && buffer[t][i].addr == chunk_addr(
              byte_addr
          ) && buffer[t][i].mask[byte_addr[3:0]])
        hit = 1;
      if (hit) covered++;
    end
    return covered;
  endfunction

  function automatic paddr_t chunk_addr(paddr_t addr);
    return {addr[39:4], 4'b0};
  endfunction

  function automatic void send_request(fab_req_op_e op, int txn, paddr_t addr, access_size_e size,
                                       int t, bit tx);
    fab_req_t req = '0;
    req.op = op;
    req.source = core_id_i;
    req.txn = 5'(txn);
    req.addr = addr;
    req.size = size;
    req.age.timestamp = tx ? age_time[t] : time_i;
    req.age.core = core_id_i;
    req.age.thread = thread_t'(t);
    req.tx = tx;
    req_q.push_back(req);
  endfunction

  function automatic void accept_load(int p);
    load_req_t req = load_req_i[p];
    int t = int'(req.thread);
    line_addr_t line = line_of(req.addr);
    timed_rsp_t slot;
    int covered, total, entry;
    bit tx = state[t] == Active;
    slot.due = now + 4;
    slot.tx = tx;
    slot.epoch = epoch[t];
    slot.rsp = '0;
    slot.rsp.thread = req.thread;
    slot.rsp.id = req.id;
    slot.rsp.status = LoadReplay;
    if (state[t] == Aborted) return;
    if (req.device) begin
      if (tx) begin
        abort_thread(t, CauseDisallowed, 0, line, 0);
        return;
      end
      entry = free_entry();
      if (entry >= 0 && find_entry(line) < 0) begin
        target_t target;
        mshr[entry] = '{
            valid: 1,
            acking: 0,
            line: line,
            unique_request: 0,
            device: 1,
            tx: 0,
            thread: t,
            addr: req.addr,
            size: req.size,
            data: '0,
            beats: 0,
            grant: MesiI
        };
        target = '{
            entry: entry,
            thread: t,
            id: req.id,
            addr: req.addr,
            size: req.size,
            tx: 0,
            epoch: epoch[t],
            accepted: now
        };
        targets.push_back(target);
        send_request(ReqReadDevice, entry, req.addr, req.size, t, 0);
        return;
      end
      hit_rsp[p].push_back(slot);
      return;
    end
    slot.rsp.data = load_bytes(t, req.addr, req.size);
    covered = covered_bytes(t, req.addr, req.size);
    total = 1 << int'(req.size);
    if (cache.exists(line)) begin
      if (cache[line].write[1-t] && state[1-t] == Active) begin
        abort_thread(1 - t, CauseConflict, 0, line, 0);
        hit_rsp[p].push_back(slot);
        return;
      end
      if (tx) cache[line].read[t] = 1'b1;
      slot.rsp.status = LoadOk;
    end else if (covered == total) begin
      slot.rsp.status = LoadOk;
    end else if (covered == 0) begin
      entry = find_entry(line);
      if (entry >= 0 && !mshr[entry].device && (!mshr[entry].tx || (tx && mshr[entry].thread == t))
          && !(tx && !mshr[entry].tx)) begin
        targets.push_back('{entry: entry, thread: t, id: req.id, addr: req.addr,
                          size: req.size, tx: tx, epoch: epoch[t], accepted: now});
        return;
      end
      if (entry < 0) begin
        entry = free_entry();
        if (entry >= 0) begin
          mshr[entry] = '{
              valid: 1,
              acking: 0,
              line: line,
              unique_request: 0,
              device: 0,
              tx: tx,
              thread: t,
              addr: {line, 6'b0},
              size: SizeDouble,
              data: '0,
              beats: 0,
              grant: MesiI
          };
          targets.push_back('{entry: entry, thread: t, id: req.id, addr: req.addr,
                            size: req.size, tx: tx, epoch: epoch[t], accepted: now});
          send_request(ReqReadShared, entry, {line, 6'b0}, SizeDouble, t, tx);
          return;
        end
      end
    end
    hit_rsp[p].push_back(slot);
  endfunction

  function automatic void accept_store();
    int t = int'(store_req_i.thread);
    entry_t entry;
    if (state[t] == Aborted) return;
    if (store_req_i.device && state[t] == Active) begin
      abort_thread(t, CauseDisallowed, 0, line_of(store_req_i.addr), 0);
      return;
    end
    entry = '{
        addr: store_req_i.addr,
        data: store_req_i.data,
        mask: store_req_i.mask,
        tx: state[t] == Active,
        device: store_req_i.device,
        sent: 0,
        accepted: now
    };
    buffer[t].push_back(entry);
  endfunction

  function automatic void write_entry(int t, entry_t entry);
    line_addr_t line = line_of(entry.addr);
    for (int b = 0; b < 16; b++)
    if (entry.mask[b]) cache[line].data[8*(16*entry.addr[5:4]+b)+:8] = entry.data[8*b+:8];
    cache[line].state = MesiM;
  endfunction

  function automatic void drain(int t);
    // ownership for every waiting entry, one request a cycle
    foreach (buffer[t][i]) begin
      line_addr_t line = line_of(buffer[t][i].addr);
      if (buffer[t][i].device) continue;
      if (owned(line)) begin
        if (cache[line].read[1-t] || cache[line].write[1-t])
          abort_thread(1 - t, CauseConflict, 0, line, 0);
        if (buffer[t][i].tx) cache[line].write[t] = 1'b1;
      end else if (find_entry(line) < 0 && free_entry() >= 0) begin
        int entry = free_entry();
        mshr[entry] = '{
            valid: 1,
            acking: 0,
            line: line,
            unique_request: 1,
            device: 0,
            tx: buffer[t][i].tx,
            thread: t,
            addr: {line, 6'b0},
            size: SizeDouble,
            data: '0,
            beats: 0,
            grant: MesiI
        };
        send_request(ReqReadUnique, entry, {line, 6'b0}, SizeDouble, t, buffer[t][i].tx);
        break;
      end
    end
    if (buffer[t].size() == 0 || buffer[t][0].accepted == now) return;
    if (buffer[t][0].device) begin
      if (!buffer[t][0].sent) begin
        fab_dat_out_t beat = '0;
        int txn = 24 + device_next;
        device_next = (device_next + 1) % 8;
        device_txn_thread[txn] = t;
        buffer[t][0].sent = 1;
        send_request(ReqWriteDevice, txn, buffer[t][0].addr, SizeDouble, t, 0);
        beat.source = core_id_i;
        beat.id = 8'(txn);
        beat.beat = buffer[t][0].addr[5];
        beat.data[128*buffer[t][0].addr[4]+:128] = buffer[t][0].data;
        beat.mask[16*buffer[t][0].addr[4]+:16] = buffer[t][0].mask;
        dat_q.push_back(beat);
      end
      return;
    end
    if (bug == 5 && buffer[t].size() > 1 && !buffer[t][$].tx && !buffer[t][$].device && owned(
            line_of(buffer[t][$].addr)
        )) begin
      write_entry(t, buffer[t][$]);
      void'(buffer[t].pop_back());
    end else if (!buffer[t][0].tx && owned(line_of(buffer[t][0].addr))) begin
      write_entry(t, buffer[t][0]);
      void'(buffer[t].pop_front());
    end
  endfunction

  function automatic void snoop(fab_snp_t snp);
    fab_rsp_out_t rsp = '0;
    line_addr_t   line = snp.line;
    rsp.source = core_id_i;
    rsp.id = snp.id;
    rsp.op = RspSnpAck;
    for (int t = 0; t < 2; t++) begin
      if (state[t] == Active && cache.exists(
              line
          ) && (cache[line].write[t] || (snp.op == SnpUnique && cache[line].read[t])))
        abort_thread(t, CauseConflict, 0, line, 0);
    end
    if (cache.exists(line)) begin
      if (cache[line].state == MesiM && bug != 4) begin
        fab_dat_out_t beat = '0;
        rsp.op = RspSnpAckData;
        beat.snoop = 1;
        beat.source = core_id_i;
        beat.id = snp.id;
        beat.mask = '1;
        beat.data = cache[line].data[255:0];
        dat_q.push_back(beat);
        beat.beat = 1;
        beat.data = cache[line].data[511:256];
        dat_q.push_back(beat);
      end
      if (snp.op == SnpUnique) cache.delete(line);
      else cache[line].state = MesiS;
    end
    rsp_q.push_back(rsp);
  endfunction

  function automatic void fill(fab_dat_in_t beat);
    int entry = int'(beat.txn);
    target_t kept[$];
    if (entry > 15 || !mshr[entry].valid) return;
    mshr[entry].data[256*beat.beat+:256] = beat.data;
    mshr[entry].beats[beat.beat] = 1;
    mshr[entry].grant = beat.grant;
    if (mshr[entry].device) begin
      foreach (targets[i]) begin
        if (targets[i].entry != entry) kept.push_back(targets[i]);
        else begin
          timed_rsp_t slot;
          paddr_t addr = targets[i].addr;
          slot.due = targets[i].accepted + 5 > now + 1 ? targets[i].accepted + 5 : now + 1;
          slot.tx = 0;
          slot.epoch = 0;
          slot.rsp = '0;
          slot.rsp.thread = thread_t'(targets[i].thread);
          slot.rsp.id = targets[i].id;
          slot.rsp.status = LoadOk;
          for (int b = 0; b < (1 << int'(targets[i].size)); b++)
          slot.rsp.data[8*b+:8] = beat.data[8*(addr[4:0]+b)+:8];
          miss_rsp.push_back(slot);
        end
      end
      targets = kept;
      mshr[entry].valid = 0;
      return;
    end
    if (mshr[entry].beats != 2'b11) return;
    begin
      line_addr_t line = mshr[entry].line;
      fab_rsp_out_t ack = '0;
      line_t installed;
      installed.state = mshr[entry].grant;
      installed.data  = mshr[entry].data;
      installed.read  = '0;
      installed.write = '0;
      if (cache.exists(line)) begin
        installed.read  = cache[line].read;
        installed.write = cache[line].write;
      end
      cache[line] = installed;
      foreach (targets[i]) begin
        if (targets[i].entry != entry) kept.push_back(targets[i]);
        else if (!targets[i].tx || targets[i].epoch == epoch[targets[i].thread]) begin
          timed_rsp_t slot;
          int covered, total;
          int t = targets[i].thread;
          slot.due = targets[i].accepted + 5 > now + 1 ? targets[i].accepted + 5 : now + 1;
          slot.tx = targets[i].tx;
          slot.epoch = targets[i].epoch;
          slot.rsp = '0;
          slot.rsp.thread = thread_t'(t);
          slot.rsp.id = targets[i].id;
          slot.rsp.status = LoadOk;
          slot.rsp.data = load_bytes(t, targets[i].addr, targets[i].size);
          if (targets[i].tx) cache[line].read[t] = 1'b1;
          miss_rsp.push_back(slot);
        end
      end
      targets = kept;
      mshr[entry].valid = 0;
      mshr[entry].acking = 1;
      ack.op = RspCompAck;
      ack.source = core_id_i;
      ack.id = 8'(entry);
      rsp_q.push_back(ack);
    end
  endfunction

  function automatic void command(tx_cmd_t cmd);
    int t = int'(cmd.thread);
    tx_rsp_t rsp = '0;
    rsp.thread = cmd.thread;
    rsp.op = cmd.op == TxBegin ? RspBegin : cmd.op == TxCommit ? RspCommit :
        cmd.op == TxAbort ? RspAbort : RspAck;
    commanded[t] = 1;
    if (state[t] == Aborted) begin
      if (cmd.op == TxAck) begin
        state[t]   = Idle;
        rsp.result = TxOk;
      end else begin
        rsp.result = TxAborted;
        rsp.cause  = pending_cause[t];
        rsp.code   = pending_code[t];
        rsp.line   = pending_line[t];
      end
    end else if (state[t] == Idle) begin
      if (cmd.op == TxBegin) begin
        if (!kept_age[t]) age_time[t] = time_i;
        kept_age[t] = 0;
        state[t] = Active;
        depth[t] = 1;
        rsp.result = TxOk;
      end else rsp.result = TxError;
    end else begin
      case (cmd.op)
        TxBegin:
        if (depth[t] == 7) begin
          abort_thread(t, CauseNesting, 0, '0, 1);
          rsp.result = TxAborted;
          rsp.cause  = CauseNesting;
        end else begin
          depth[t]++;
          rsp.result = TxOk;
        end
        TxCommit:
        if (depth[t] > 1) begin
          depth[t]--;
          rsp.result = TxOk;
        end else begin
          entry_t kept[$];
          foreach (buffer[t][i]) begin
            if (buffer[t][i].tx) write_entry(t, buffer[t][i]);
            else kept.push_back(buffer[t][i]);
          end
          buffer[t] = kept;
          foreach (cache[l]) begin
            cache[l].read[t]  = 1'b0;
            cache[l].write[t] = 1'b0;
          end
          state[t] = Idle;
          depth[t] = 0;
          consecutive[t] = 0;
          kept_age[t] = 0;
          commits[t]++;
          rsp.result = TxOk;
        end
        TxAbort: begin
          abort_thread(t, CauseExplicit, cmd.code, '0, 1);
          rsp.result = TxAborted;
          rsp.cause  = CauseExplicit;
          rsp.code   = cmd.code;
        end
        default: rsp.result = TxError;
      endcase
    end
    rsp.depth = 3'(depth[t]);
    rsp.consecutive_aborts = 16'(consecutive[t]);
    cmd_rsp[t].push_back(rsp);
  endfunction

  function automatic logic [31:0] register_read(logic [11:0] addr, output bit error);
    error = 0;
    case (addr)
      12'h000: return 32'h4557_4801;
      12'h008: return control;
      12'h00C: return budget;
      12'h010: return way_mask;
      12'h014:
      return {
        11'b0,
        state[1] == Aborted,
        state[1] == Active,
        3'(depth[1]),
        11'b0,
        state[0] == Aborted,
        state[0] == Active,
        3'(depth[0])
      };
      12'h018: return {16'(consecutive[1]), 16'(consecutive[0])};
      default: ;
    endcase
    if (addr >= 12'h040 && addr < 12'h080 && addr[1:0] == 0 && addr[4:0] <= 5'h18) begin
      int t = addr >= 12'h060;
      int index = int'(addr[4:2]);
      return index == 0 ? commits[t] : abort_count[t][index];
    end
    error = 1;
    return '0;
  endfunction

  function automatic bit register_write(logic [11:0] addr, logic [31:0] data, bit apply);
    bit busy = state[0] == Active || state[1] == Active;
    case (addr)
      12'h008:
      if (busy) return 1;
      else if (apply) control = data & 32'h7;
      12'h00C:
      if (busy || data[10:0] < 16 || data[10:0] > 1024) return 1;
      else if (apply) budget = {21'b0, data[10:0]};
      12'h010:
      if (busy || data[7:0] == 0 || data[15:8] == 0) return 1;
      else if (apply) way_mask = {16'b0, data[15:0]};
      default: return 1;
    endcase
    return 0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache.delete();
      buffer[0].delete();
      buffer[1].delete();
      foreach (mshr[i]) begin
        mshr[i].valid  = 0;
        mshr[i].acking = 0;
      end
      targets.delete();
      hit_rsp[0].delete();
      hit_rsp[1].delete();
      miss_rsp.delete();
      cmd_rsp[0].delete();
      cmd_rsp[1].delete();
      req_q.delete();
      rsp_q.delete();
      dat_q.delete();
      device_next = 0;
      for (int t = 0; t < 2; t++) begin
        state[t] = Idle;
        depth[t] = 0;
        epoch[t] = 0;
        kept_age[t] = 0;
        consecutive[t] = 0;
        commits[t] = 0;
        for (int c = 0; c < 7; c++) abort_count[t][c] = 0;
      end
      control  = 0;
      budget   = 256;
      way_mask = 32'hFFFF;
      live_q <= '0;
      store_ready_q <= '0;
      empty_q <= '1;
      commit_ok_q <= '0;
      state_q[0] <= Idle;
      state_q[1] <= Idle;
      depth_q[0] <= 0;
      depth_q[1] <= 0;
      precedence_q <= 1'b0;
      load_rsp_valid_o <= '0;
      load_rsp_o <= '0;
      tx_rsp_valid_o <= '0;
      tx_rsp_o <= '0;
      fab_req_valid_o <= 1'b0;
      fab_req_o <= '0;
      fab_rsp_out_valid_o <= 1'b0;
      fab_rsp_out_o <= '0;
      fab_dat_out_valid_o <= 1'b0;
      fab_dat_out_o <= '0;
      apb_prdata_o <= '0;
      apb_pslverr_o <= 1'b0;
      now = 0;
    end else begin
      now++;
      live_q <= {live_q[0], 1'b1};
      commanded = '{0, 0};
      if (live_q[1]) begin
        // outgoing channels
        if (fab_req_valid_o && fab_req_ready_i) void'(req_q.pop_front());
        if (fab_rsp_out_valid_o && fab_rsp_out_ready_i) begin
          if (rsp_q[0].op == RspCompAck) mshr[rsp_q[0].id].acking = 0;
          void'(rsp_q.pop_front());
        end
        if (fab_dat_out_valid_o && fab_dat_out_ready_i) void'(dat_q.pop_front());

        // incoming messages
        if (fab_snp_valid_i) snoop(fab_snp_i);
        if (fab_dat_in_valid_i) fill(fab_dat_in_i);
        if (fab_rsp_in_valid_i) begin
          automatic int txn = int'(fab_rsp_in_i.txn);
          if (fab_rsp_in_i.op == RspDeviceAck) begin
            automatic int t = device_txn_thread[txn];
            if (buffer[t].size() > 0 && buffer[t][0].device) void'(buffer[t].pop_front());
          end else if (fab_rsp_in_i.op == RspCancel && txn < 16 && mshr[txn].valid) begin
            automatic target_t kept[$];
            if (mshr[txn].tx) abort_thread(mshr[txn].thread, CauseConflict, 0, mshr[txn].line, 0);
            foreach (targets[i]) if (targets[i].entry != txn) kept.push_back(targets[i]);
            targets = kept;
            mshr[txn].valid = 0;
          end
        end

        // core side
        if (tx_cmd_valid_i && tx_cmd_ready_o[tx_cmd_i.thread]) command(tx_cmd_i);
        if (store_req_valid_i && store_ready_q[store_req_i.thread]) accept_store();
        for (int p = 0; p < 2; p++) if (load_req_valid_i[p] && load_req_ready_o[p]) accept_load(p);
        for (int t = 0; t < 2; t++) begin
          if (interrupt_i[t] && state[t] == Active && !commanded[t])
            abort_thread(t, CauseInterrupt, 0, '0, 0);
        end
        drain(now[0]);
        drain(!now[0]);

        // apb: answer prepared in the setup phase, write applied in the access phase
        apb_pslverr_o <= 1'b0;
        apb_prdata_o  <= '0;
        if (apb_psel_i && !apb_penable_i) begin
          automatic bit error;
          if (apb_pwrite_i) apb_pslverr_o <= register_write(apb_paddr_i, apb_pwdata_i, 0);
          else begin
            apb_prdata_o  <= register_read(apb_paddr_i, error);
            apb_pslverr_o <= error;
          end
        end
        if (apb_psel_i && apb_penable_i && apb_pwrite_i)
          void'(register_write(apb_paddr_i, apb_pwdata_i, 1));
      end

      // load responses: hits first, misses in free slots
      for (int p = 0; p < 2; p++) begin
        automatic bit sent = 0;
        load_rsp_valid_o[p] <= 1'b0;
        while (hit_rsp[p].size() > 0 && hit_rsp[p][0].due <= now + 1 && !sent) begin
          automatic timed_rsp_t slot = hit_rsp[p].pop_front();
          if (slot.tx && slot.epoch != epoch[slot.rsp.thread]) continue;
          load_rsp_valid_o[p] <= 1'b1;
          load_rsp_o[p] <= slot.rsp;
          sent = 1;
        end
        while (!sent && miss_rsp.size() > 0 && miss_rsp[0].due <= now + 1) begin
          automatic timed_rsp_t slot = miss_rsp.pop_front();
          if (slot.tx && slot.epoch != epoch[slot.rsp.thread]) continue;
          load_rsp_valid_o[p] <= 1'b1;
          load_rsp_o[p] <= slot.rsp;
          sent = 1;
        end
      end
      for (int t = 0; t < 2; t++) begin
        tx_rsp_valid_o[t] <= cmd_rsp[t].size() > 0;
        if (cmd_rsp[t].size() > 0) tx_rsp_o[t] <= cmd_rsp[t].pop_front();
      end
      fab_req_valid_o <= req_q.size() > 0;
      fab_req_o <= req_q.size() > 0 ? req_q[0] : '0;
      fab_rsp_out_valid_o <= rsp_q.size() > 0;
      fab_rsp_out_o <= rsp_q.size() > 0 ? rsp_q[0] : '0;
      fab_dat_out_valid_o <= dat_q.size() > 0;
      fab_dat_out_o <= dat_q.size() > 0 ? dat_q[0] : '0;

      for (int t = 0; t < 2; t++) begin
        automatic bit ready = 1;
        foreach (buffer[t][i]) if (buffer[t][i].tx && !owned(line_of(buffer[t][i].addr))) ready = 0;
        foreach (targets[i])
        if (targets[i].thread == t && targets[i].tx && targets[i].epoch == epoch[t]) ready = 0;
        foreach (hit_rsp[p])
        foreach (hit_rsp[p][i])
        if (hit_rsp[p][i].tx && int'(hit_rsp[p][i].rsp.thread) == t) ready = 0;
        commit_ok_q[t] <= ready;
        store_ready_q[t] <= buffer[t].size() < 40 || state[t] == Aborted;
        empty_q[t] <= buffer[t].size() == 0;
        state_q[t] <= state[t];
        depth_q[t] <= depth[t];
      end
      precedence_q <= live_q[1] ? !precedence_q : 1'b0;
    end
  end
endmodule

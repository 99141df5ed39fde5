class ewh_home_request;
  int                     cache;
  fab_req_t               req;
  line_addr_t             line;
  longint                 received;
  int                     pending;
  bit                     refused;
  bit                     granted;
  bit         [Cores-1:0] released;
  longint                 snooped   = Never;
  bit         [Cores-1:0] forced;
  longint                 arrival;
endclass

class ewh_age_entry;
  int         core;
  int         thread;
  line_addr_t line;
  timestamp_t timestamp;
  timestamp_t expected;
  longint     cycle;
endclass

class ewh_home_snoop;
  int              cache;
  int              id;
  fab_snp_t        msg;
  ewh_home_request request;
  longint          first_sent;
  bit              answered;
  bit              with_data;
endclass

class ewh_line_state;
  int                          owner              = -1;
  bit              [Cores-1:0] sharers;
  ewh_home_request             active;
  ewh_home_request             waiting   [    $];
  longint                      granted_at[Cores];
  longint                      served              = -1;
endclass

class ewh_partial_line;
  logic [511:0] data;
  logic [ 63:0] mask;
  logic [  7:0] poison;
  bit   [  1:0] beats;
endclass

class ewh_timed #(
    type T = logic
);
  T       item;
  longint due;
endclass

class ewh_device_read;
  paddr_t        addr;
  int            bytes;
  logic   [63:0] value;
endclass

class ewh_request_note;
  fab_req_op_e op;
  line_addr_t  line;
  longint      cycle;
endclass

class ewh_home_node;
  ewh_env                            env;
  ewh_tb_cfg                         cfg;
  ewh_model                          model;
  virtual ewh_fabric_if              vif                  [       Cores];

  logic                      [511:0] memory               [ line_addr_t];
  logic                      [  7:0] poison               [ line_addr_t];
  logic                      [  7:0] device_memory        [     paddr_t];
  ewh_line_state                     lines                [ line_addr_t];

  // inbound, each delayed by the fabric latency
  ewh_timed #(fab_req_t)             in_req               [       Cores]      [          $];
  ewh_timed #(fab_rsp_out_t)         in_rsp               [       Cores]      [          $];
  ewh_timed #(fab_dat_out_t)         in_dat               [       Cores]      [          $];

  // outbound
  ewh_timed #(fab_snp_t)             out_snp              [       Cores]      [          $];
  ewh_timed #(fab_rsp_in_t)          out_rsp              [       Cores]      [          $];
  ewh_timed #(fab_dat_in_t)          out_dat              [       Cores]      [          $];
  bit                                snp_shown            [       Cores];
  bit                                rsp_shown            [       Cores];
  bit                                dat_shown            [       Cores];
  bit                                req_ready            [       Cores];
  bit                                rsp_ready            [       Cores];
  bit                                dat_ready            [       Cores];

  // bookkeeping per cache
  ewh_home_snoop                     snoops               [       Cores][int];
  ewh_home_snoop                     retry_due            [           $];
  longint                            retry_at             [           $];
  ewh_home_request                   fills                [       Cores][int];
  fab_req_t                          write_requests       [       Cores][int];
  longint                            write_received       [       Cores][int];
  ewh_partial_line                   write_beats          [       Cores][int];
  ewh_partial_line                   snoop_beats          [       Cores][int];
  bit                                txn_busy             [       Cores][int];
  bit                                txn_cancelled        [       Cores][int];
  ewh_device_read                    device_reads         [       Cores]      [          $];
  ewh_op                             device_stores        [       Cores]      [          2] [$];
  longint                            cancels              [       Cores]      [line_addr_t] [$];

  // fills of held lines are parked until the test releases them
  bit                                held_lines           [ line_addr_t];
  ewh_timed #(fab_dat_in_t)          parked               [       Cores]      [          $];
  line_addr_t                        parked_lines         [       Cores]      [          $];

  // WbAck of a cache whose acknowledgements are held, so that its write-back buffer stays full
  bit                                wb_acks_held         [       Cores];
  ewh_timed #(fab_rsp_in_t)          held_acks            [       Cores]      [          $];

  // protocol monitor state
  bit                                req_held             [       Cores];
  fab_req_t                          req_last             [       Cores];
  bit                                rsp_held             [       Cores];
  fab_rsp_out_t                      rsp_last             [       Cores];
  bit                                dat_held             [       Cores];
  fab_dat_out_t                      dat_last             [       Cores];
  bit                                second_beat          [       Cores];
  fab_dat_out_t                      first_beat           [       Cores];

  // figures
  longint unsigned                   requests             [fab_req_op_e];
  longint unsigned                   snoops_sent;
  longint unsigned                   snoop_retries;
  longint unsigned                   snoop_refusals;
  longint unsigned                   cancels_sent;
  longint unsigned                   stale_write_backs;
  longint unsigned                   snoop_data;
  longint unsigned                   write_cleans;
  longint unsigned                   snoops_on_pending;
  longint unsigned                   snoops_on_pending_tx;
  int                                in_flight            [       Cores];
  int                                in_flight_max        [       Cores];
  int                                flushing;
  line_addr_t                        flush_waiting        [           $];
  bit                                log_ages;
  ewh_age_entry                      age_log              [           $];
  longint unsigned                   snoops_accepted;
  longint                            write_back_open      [       Cores]      [line_addr_t];
  line_addr_t                        wb_ack_lines         [       Cores][int];
  bit                                open_reads           [       Cores]      [line_addr_t];

  // every request of each cache, for tests that check which requests an operation made
  ewh_request_note                   request_log          [       Cores]      [          $];

  // order of service
  longint                            arrivals;
  fab_req_t                          sent_reqs            [       Cores]      [          $];

  bit                                trace;
  bit                                gapless;

  function new(ewh_env env);
    this.env = env;
    this.cfg = env.cfg;
    this.model = env.model;
    trace = $test$plusargs("trace_fabric");
    gapless = $test$plusargs("gapless_fills");
  endfunction

  function string unit(int cache, string channel);
    return $sformatf("core %0d fabric %s", cache, channel);
  endfunction

  function longint delay(longint now);
    if (!cfg.fabric_random) return now + cfg.latency_min;
    return now + longint'($urandom_range(cfg.latency_max, cfg.latency_min));
  endfunction

  function logic [511:0] line_data(line_addr_t line);
    logic [511:0] data;
    if (memory.exists(line)) return memory[line];
    for (int i = 0; i < 64; i++) data[8*i+:8] = model.base_byte(line_base(line) + paddr_t'(i));
    return data;
  endfunction

  // one poison bit per word, none where the line was never written with one
  function logic [7:0] line_poison(line_addr_t line);
    if (poison.exists(line)) return poison[line];
    return '0;
  endfunction

  function void store_line(line_addr_t line, logic [511:0] data, logic [7:0] words);
    memory[line] = data;
    if (words != 0 || poison.exists(line)) poison[line] = words;
  endfunction

  // a line the test declares lost in memory before any cache holds it
  function void preset_poison(line_addr_t line, logic [7:0] words);
    poison[line] = line_poison(line) | words;
    model.preset_poison(line, words);
  endfunction

  function logic [7:0] device_byte(paddr_t addr);
    if (device_memory.exists(addr)) return device_memory[addr];
    return initial_byte(addr);
  endfunction

  function ewh_line_state state_of(line_addr_t line);
    if (!lines.exists(line)) lines[line] = new();
    return lines[line];
  endfunction

  // expectations from the core drivers

  function void expect_device_store(int cache, int thread, ewh_op op);
    device_stores[cache][thread].push_back(op);
  endfunction

  function string take_device_read(int cache, paddr_t addr, int bytes, logic [63:0] data);
    foreach (device_reads[cache][i]) begin
      ewh_device_read read = device_reads[cache][i];
      if (read.addr == addr && read.bytes == bytes && read.value == data) begin
        device_reads[cache].delete(i);
        return "";
      end
    end
    return $sformatf(
        "device load %h size %0d returned %h, which the home node never served", addr, bytes, data
    );
  endfunction

  function bit cancelled(int cache, line_addr_t line, longint since);
    if (!cancels[cache].exists(line)) return 0;
    foreach (cancels[cache][line][i]) if (cancels[cache][line][i] >= since) return 1;
    return 0;
  endfunction

  // one cycle

  function void cycle(longint now);
    flush_some(now);
    for (int c = 0; c < Cores; c++) sample (c, now);
    for (int c = 0; c < Cores; c++) process_inbound(c, now);
    for (int i = 0; i < retry_due.size(); i++) begin
      if (retry_at[i] <= now) begin
        push_snoop(retry_due[i], now);
        retry_due.delete(i);
        retry_at.delete(i);
        i--;
      end
    end
    for (int c = 0; c < Cores; c++) drive(c, now);
  endfunction

  function void sample (int c, longint now);
    // outputs of the L1: hold and stability
    if (req_held[c] && (!vif[c].req_valid || vif[c].req !== req_last[c]))
      env.error(unit(c, "request"), "valid or payload changed before ready");
    if (rsp_held[c] && (!vif[c].rsp_out_valid || vif[c].rsp_out !== rsp_last[c]))
      env.error(unit(c, "response"), "valid or payload changed before ready");
    if (dat_held[c] && (!vif[c].dat_out_valid || vif[c].dat_out !== dat_last[c]))
      env.error(unit(c, "data"), "valid or payload changed before ready");
    req_held[c] = vif[c].req_valid && !vif[c].req_ready;
    req_last[c] = vif[c].req;
    rsp_held[c] = vif[c].rsp_out_valid && !vif[c].rsp_out_ready;
    rsp_last[c] = vif[c].rsp_out;
    dat_held[c] = vif[c].dat_out_valid && !vif[c].dat_out_ready;
    dat_last[c] = vif[c].dat_out;

    if (vif[c].rsp_out_valid && vif[c].rsp_out_ready) receive_response(c, vif[c].rsp_out, now);
    if (vif[c].req_valid && vif[c].req_ready) receive_request(c, vif[c].req, now);
    if (vif[c].dat_out_valid && vif[c].dat_out_ready) receive_data(c, vif[c].dat_out, now);

    if (snp_shown[c] && vif[c].snp_ready) begin
      check_snoop(c, vif[c].snp);
      snoops_accepted++;
      if (open_reads[c].exists(out_snp[c][0].item.line)) begin
        snoops_on_pending++;
        if (open_reads[c][out_snp[c][0].item.line]) snoops_on_pending_tx++;
      end
      if (trace)
        $display(
            "cycle %0d core %0d snoop %s id %0d line %h",
            now,
            c,
            out_snp[c][0].item.op.name(),
            out_snp[c][0].item.id,
            out_snp[c][0].item.line
        );
      void'(out_snp[c].pop_front());
      snp_shown[c] = 0;
    end
    if (rsp_shown[c] && vif[c].rsp_in_ready) begin
      if (trace)
        $display(
            "cycle %0d core %0d home response %s txn %0d",
            now,
            c,
            out_rsp[c][0].item.op.name(),
            out_rsp[c][0].item.txn
        );
      if (out_rsp[c][0].item.op == RspWbAck) begin
        line_addr_t line = wb_ack_lines[c][int'(out_rsp[c][0].item.txn)];
        write_back_open[c].delete(line);
      end
      void'(out_rsp[c].pop_front());
      rsp_shown[c] = 0;
    end
    if (dat_shown[c] && vif[c].dat_in_ready) begin
      if (env.flips != null && fills[c].exists(int'(out_dat[c][0].item.txn)))
        env.flips.filled(c, fills[c][int'(out_dat[c][0].item.txn)].line);
      if (trace)
        $display(
            "cycle %0d core %0d fill txn %0d beat %0d grant %s",
            now,
            c,
            out_dat[c][0].item.txn,
            out_dat[c][0].item.beat,
            out_dat[c][0].item.grant.name()
        );
      void'(out_dat[c].pop_front());
      dat_shown[c] = 0;
    end
  endfunction

  function void receive_request(int c, fab_req_t req, longint now);
    ewh_timed #(fab_req_t) timed = new();
    int txn = int'(req.txn);
    if (trace)
      $display(
          "cycle %0d core %0d request %s txn %0d addr %h tx %0d age %h",
          now,
          c,
          req.op.name(),
          txn,
          req.addr,
          req.tx,
          req.age.timestamp
      );
    env.progress(now);
    begin
      ewh_request_note note = new();
      note.op = req.op;
      note.line = line_of(req.addr);
      note.cycle = now;
      request_log[c].push_back(note);
    end
    if (requests.exists(req.op)) requests[req.op]++;
    else requests[req.op] = 1;
    if (req.source != core_id_t'(c))
      env.error(unit(c, "request"), $sformatf("source %0d", req.source));
    case (req.op)
      ReqReadShared, ReqReadUnique: begin
        if (txn > 15 || req.addr[5:0] != 0 || cfg.is_device(req.addr))
          env.error(unit(c, "request"), $sformatf("%s txn %0d addr %h", req.op.name(), txn, req.addr
                    ));
        if (req.age.core != core_id_t'(c))
          env.error(unit(c, "request"), $sformatf("%s age of core %0d", req.op.name(), req.age.core
                    ));
        if (write_back_open[c].exists(line_of(req.addr)))
          env.error(unit(c, "request"), $sformatf(
                    "%s of line %h while its write-back from cycle %0d awaits WbAck",
                    req.op.name(),
                    line_of(
                        req.addr
                    ),
                    write_back_open[c][line_of(
                        req.addr
                    )]
                    ));
        check_age(c, req);
        open_reads[c][line_of(req.addr)] = req.tx;
        in_flight[c]++;
        if (in_flight[c] > in_flight_max[c]) in_flight_max[c] = in_flight[c];
      end
      ReqWriteBack, ReqWriteClean: begin
        if (txn < 16 || txn > 23 || req.addr[5:0] != 0 || cfg.is_device(req.addr))
          env.error(unit(c, "request"), $sformatf("%s txn %0d addr %h", req.op.name(), txn, req.addr
                    ));
        if (req.op == ReqWriteClean) write_cleans++;
        write_back_open[c][line_of(req.addr)] = now;
      end
      ReqReadDevice: begin
        if (txn > 15 || !cfg.is_device(
                req.addr
            ) || (req.addr & paddr_t'(size_bytes(
                req.size
            ) - 1)) != 0)
          env.error(unit(c, "request"), $sformatf(
                    "ReadDevice txn %0d addr %h size %0d", txn, req.addr, size_bytes(req.size)));
      end
      ReqWriteDevice: begin
        if (txn < 24 || req.addr[3:0] != 0 || !cfg.is_device(req.addr))
          env.error(unit(c, "request"), $sformatf("WriteDevice txn %0d addr %h", txn, req.addr));
      end
      default: env.error(unit(c, "request"), $sformatf("unknown op %0d", req.op));
    endcase
    if (!(req.op inside {ReqReadShared, ReqReadUnique}) && req.tx)
      env.error(unit(c, "request"), $sformatf("%s with tx set", req.op.name()));
    if (txn_busy[c].exists(txn))
      env.error(unit(c, "request"), $sformatf(
                "%s reuses txn %0d before its request ended", req.op.name(), txn));
    txn_busy[c][txn] = 1;
    txn_cancelled[c].delete(txn);
    if (req.op inside {ReqReadShared, ReqReadUnique}) sent_reqs[c].push_back(req);
    timed.item = req;
    timed.due  = delay(now);
    in_req[c].push_back(timed);
  endfunction

  // a transactional request carries its thread's transaction age and any other
  // one the time of its allocation, which cannot lie in the future
  function void check_age(int c, fab_req_t req);
    ewh_thread_state st = env.cores[c].threads[req.age.thread];
    timestamp_t behind = env.current_time - req.age.timestamp;
    if (req.tx) begin
      if (log_ages && st.state == ThreadActive) begin
        ewh_age_entry entry = new();
        entry.core = c;
        entry.thread = int'(req.age.thread);
        entry.line = line_of(req.addr);
        entry.timestamp = req.age.timestamp;
        entry.expected = st.age_time;
        entry.cycle = env.cycle;
        age_log.push_back(entry);
      end
      if (!(req.age.timestamp inside {st.recent_ages}))
        env.error(unit(c, "request"), $sformatf(
                  "transactional %s of line %h from thread %0d has timestamp %h, not one of its transaction ages",
                  req.op.name(),
                  line_of(
                      req.addr
                  ),
                  req.age.thread,
                  req.age.timestamp
                  ));
    end else if (behind > 48'd200000)
      env.error(unit(c, "request"), $sformatf(
                "%s of line %h has timestamp %h, time is %h",
                req.op.name(),
                line_of(
                    req.addr
                ),
                req.age.timestamp,
                env.current_time
                ));
  endfunction

  function void receive_response(int c, fab_rsp_out_t rsp, longint now);
    ewh_timed #(fab_rsp_out_t) timed = new();
    if (trace) $display("cycle %0d core %0d response %s id %0d", now, c, rsp.op.name(), rsp.id);
    env.progress(now);
    if (rsp.source != core_id_t'(c))
      env.error(unit(c, "response"), $sformatf("source %0d", rsp.source));
    // a CompAck ends its request at once, so that a reuse of the txn cannot overtake it
    if (rsp.op == RspCompAck) begin
      if (!fills[c].exists(int'(rsp.id)) && txn_cancelled[c].exists(int'(rsp.id)))
        env.error(unit(c, "response"), $sformatf("CompAck for txn %0d after its Cancel", rsp.id));
      else if (!fills[c].exists(int'(rsp.id)))
        env.error(unit(c, "response"), $sformatf("CompAck for txn %0d with no fill", rsp.id));
      else begin
        txn_busy[c].delete(int'(rsp.id));
        in_flight[c]--;
        comp_ack(c, int'(rsp.id), now);
      end
      return;
    end else if (rsp.op inside {RspSnpAck, RspSnpAckData, RspSnpRetry, RspSnpRefuse}) begin
      if (!snoops[c].exists(int'(rsp.id)) || snoops[c][int'(rsp.id)].answered)
        env.error(unit(c, "response"), $sformatf(
                  "%s for snoop %0d, which awaits no answer", rsp.op.name(), rsp.id));
      else snoops[c][int'(rsp.id)].answered = 1;
    end else env.error(unit(c, "response"), $sformatf("unknown op %0d", rsp.op));
    timed.item = rsp;
    timed.due  = delay(now);
    in_rsp[c].push_back(timed);
  endfunction

  function void receive_data(int c, fab_dat_out_t beat, longint now);
    ewh_timed #(fab_dat_out_t) timed = new();
    bit device = !beat.snoop && beat.id >= 24;
    env.progress(now);
    if (beat.source != core_id_t'(c))
      env.error(unit(c, "data"), $sformatf("source %0d", beat.source));
    if (second_beat[c]) begin
      if (beat.beat != 1'b1 || beat.snoop != first_beat[c].snoop || beat.id != first_beat[c].id)
        env.error(unit(c, "data"), $sformatf(
                  "beat %0d of %s %0d between the beats of %s %0d",
                  beat.beat,
                  beat.snoop ? "snoop" : "txn",
                  beat.id,
                  first_beat[c].snoop ? "snoop" : "txn",
                  first_beat[c].id
                  ));
      second_beat[c] = 0;
    end else if (!device) begin
      if (beat.beat != 1'b0)
        env.error(unit(c, "data"), $sformatf(
                  "line data of %s %0d starts with beat 1", beat.snoop ? "snoop" : "txn", beat.id));
      second_beat[c] = 1;
      first_beat[c]  = beat;
    end
    if (!device && beat.mask != '1)
      env.error(unit(c, "data"), $sformatf("line beat with mask %h", beat.mask));
    if (device && beat.poison != '0)
      env.error(unit(c, "data"), $sformatf("device write %0d with poison %b", beat.id, beat.poison
                ));
    if (!beat.snoop && (beat.id < 16 || beat.id > 31))
      env.error(unit(c, "data"), $sformatf("write data with id %0d", beat.id));
    if (beat.snoop && !snoops[c].exists(int'(beat.id)))
      env.error(unit(c, "data"), $sformatf(
                "snoop data for snoop %0d, which is not outstanding", beat.id));
    timed.item = beat;
    timed.due  = delay(now);
    in_dat[c].push_back(timed);
  endfunction

  function void process_inbound(int c, longint now);
    while (in_dat[c].size() > 0 && in_dat[c][0].due <= now) begin
      fab_dat_out_t beat = in_dat[c].pop_front().item;
      ewh_partial_line part;
      int id = int'(beat.id);
      if (beat.snoop) begin
        if (!snoop_beats[c].exists(id)) snoop_beats[c][id] = new();
        part = snoop_beats[c][id];
      end else begin
        if (!write_beats[c].exists(id)) write_beats[c][id] = new();
        part = write_beats[c][id];
      end
      part.data[256*beat.beat+:256] = beat.data;
      part.mask[32*beat.beat+:32] = beat.mask;
      part.poison[4*beat.beat+:4] = beat.poison;
      part.beats[beat.beat] = 1;
      if (beat.snoop) snoop_data_arrived(c, id, now);
      else write_data_arrived(c, id, now);
    end
    while (in_rsp[c].size() > 0 && in_rsp[c][0].due <= now) begin
      fab_rsp_out_t rsp = in_rsp[c].pop_front().item;
      if (rsp.op == RspCompAck) comp_ack(c, int'(rsp.id), now);
      else snoop_answer(c, rsp, now);
    end
    while (in_req[c].size() > 0 && in_req[c][0].due <= now) begin
      fab_req_t req = in_req[c].pop_front().item;
      int txn = int'(req.txn);
      case (req.op)
        ReqReadDevice: read_device(c, req, now);
        ReqWriteDevice, ReqWriteBack, ReqWriteClean: begin
          write_requests[c][txn] = req;
          write_received[c][txn] = now;
          write_data_arrived(c, txn, now);
        end
        default: queue_request(c, req, now);
      endcase
    end
  endfunction

  // coherent requests, one at a time per line

  function void queue_request(int c, fab_req_t req, longint now);
    ewh_home_request request = new();
    ewh_line_state   state;
    request.cache = c;
    request.req = req;
    request.line = line_of(req.addr);
    request.received = now;
    request.arrival = arrivals++;
    if (sent_reqs[c].size() == 0 || sent_reqs[c][0] != req)
      env.error(unit(c, "request"), $sformatf(
                "%s txn %0d of line %h reached the line queue out of the order it was sent",
                req.op.name(),
                req.txn,
                request.line
                ));
    else void'(sent_reqs[c].pop_front());
    state = state_of(request.line);
    state.waiting.push_back(request);
    if (state.active == null) start_next(state, now);
  endfunction

  function void start_next(ewh_line_state state, longint now);
    while (state.active == null && state.waiting.size() > 0) begin
      ewh_home_request request = state.waiting.pop_front();
      state.active = request;
      if (request.req.op inside {ReqWriteBack, ReqWriteClean}) finish_write_back(request, now);
      else start_request(state, request, now);
    end
  endfunction

  function void start_request(ewh_line_state state, ewh_home_request request, longint now);
    bit [Cores-1:0] targets = '0;
    bit unique_request = request.cache < 0 || request.req.op == ReqReadUnique;
    if (request.cache >= 0) begin
      if (request.arrival < state.served)
        env.error(unit(request.cache, "request"), $sformatf(
                  "%s txn %0d of line %h served after a request that arrived later",
                  request.req.op.name(),
                  request.req.txn,
                  request.line
                  ));
      state.served = request.arrival;
    end
    if (unique_request) begin
      targets = state.sharers;
      if (state.owner >= 0) targets[state.owner] = 1;
      if (cfg.broadcast_snoops) targets = '1;
    end else if (state.owner >= 0) targets[state.owner] = 1;
    if (request.cache >= 0) targets[request.cache] = 0;
    if (request.forced != '0) targets = request.forced;
    request.pending = 0;
    request.snooped = now;
    for (int c = 0; c < Cores; c++) begin
      if (targets[c]) begin
        ewh_home_snoop snoop = new();
        int id = 0;
        while (snoops[c].exists(id)) id++;
        if (id > 255) env.error(unit(c, "snoop"), "more than 256 snoops outstanding");
        snoop.cache = c;
        snoop.id = id;
        snoop.request = request;
        snoop.first_sent = now;
        snoop.msg.op = unique_request ? SnpUnique : SnpShared;
        snoop.msg.id = 8'(id);
        snoop.msg.line = request.line;
        snoop.msg.age = request.req.age;
        snoop.msg.tx = request.req.tx;
        snoops[c][id] = snoop;
        request.pending++;
        push_snoop(snoop, now);
      end
    end
    if (request.pending == 0) complete_request(state, request, now);
  endfunction

  // a snoop, first sent or resent, carries the op, line, age and flag of its request
  function void check_snoop(int c, fab_snp_t seen);
    ewh_home_snoop snoop;
    ewh_home_request request;
    if (!snoops[c].exists(int'(seen.id))) begin
      env.error(unit(c, "snoop"), $sformatf("snoop %0d sent with no request behind it", seen.id));
      return;
    end
    snoop = snoops[c][int'(seen.id)];
    request = snoop.request;
    if (seen.line != request.line || seen.age != request.req.age || seen.tx != request.req.tx ||
        seen.op != (request.cache < 0 || request.req.op == ReqReadUnique ? SnpUnique : SnpShared))
      env.error(unit(c, "snoop"), $sformatf(
                "snoop %0d %s line %h age %h.%0d.%0d tx %0d differs from its request %s line %h age %h.%0d.%0d tx %0d",
                seen.id,
                seen.op.name(),
                seen.line,
                seen.age.timestamp,
                seen.age.core,
                seen.age.thread,
                seen.tx,
                request.req.op.name(),
                request.line,
                request.req.age.timestamp,
                request.req.age.core,
                request.req.age.thread,
                request.req.tx
                ));
  endfunction

  function void push_snoop(ewh_home_snoop snoop, longint now);
    ewh_timed #(fab_snp_t) timed = new();
    snoop.answered = 0;
    timed.item = snoop.msg;
    timed.due = delay(now);
    out_snp[snoop.cache].push_back(timed);
    snoops_sent++;
  endfunction

  function void snoop_answer(int c, fab_rsp_out_t rsp, longint now);
    ewh_home_snoop snoop;
    int id = int'(rsp.id);
    if (!snoops[c].exists(id)) return;
    snoop = snoops[c][id];
    case (rsp.op)
      RspSnpRetry: begin
        snoop_retries++;
        retry_due.push_back(snoop);
        retry_at.push_back(cfg.fabric_random ? now + longint'($urandom_range(cfg.retry_delay_max, 1
                           )) : now + 1);
      end
      RspSnpRefuse: begin
        snoop_refusals++;
        snoop.request.refused = 1;
        snoop_done(snoop, now, 0);
      end
      RspSnpAckData: begin
        snoop.with_data = 1;
        snoop_data_arrived(c, id, now);
      end
      default: snoop_done(snoop, now);
    endcase
  endfunction

  function void snoop_data_arrived(int c, int id, longint now);
    ewh_home_snoop snoop;
    ewh_partial_line part;
    string failure;
    if (!snoops[c].exists(id) || !snoop_beats[c].exists(id)) return;
    snoop = snoops[c][id];
    part  = snoop_beats[c][id];
    if (!snoop.with_data || part.beats != 2'b11) return;
    snoop_data++;
    failure = model.check_line(snoop.request.line, part.data, snoop.first_sent, now, part.poison);
    if (failure != "")
      env.error(unit(c, "data"), $sformatf("snoop data of line %h: %s", snoop.request.line, failure
                ));
    store_line(snoop.request.line, part.data, part.poison);
    snoop_beats[c].delete(id);
    snoop_done(snoop, now);
  endfunction

  function void snoop_done(ewh_home_snoop snoop, longint now, bit gave_up = 1);
    ewh_home_request request = snoop.request;
    ewh_line_state   state = state_of(request.line);
    snoops[snoop.cache].delete(snoop.id);
    if (snoop.msg.op == SnpUnique && gave_up) request.released[snoop.cache] = 1;
    // a refused snoop leaves the holder's line as it was, so the owner stays on record
    if (snoop.msg.op == SnpShared && state.owner == snoop.cache && gave_up) begin
      state.owner = -1;
      state.sharers[snoop.cache] = 1;
    end
    request.pending--;
    if (request.pending == 0) complete_request(state, request, now);
  endfunction

  function void complete_request(ewh_line_state state, ewh_home_request request, longint now);
    int c = request.cache;
    if (c < 0) begin
      state.owner   = -1;
      state.sharers = '0;
      flushing--;
      finish(state, now);
      return;
    end
    if (request.refused) begin
      ewh_timed #(fab_rsp_in_t) timed = new();
      // caches that answered the SnpUnique with an acknowledgement have
      // invalidated the line, so a write-back they still send is stale
      for (int other = 0; other < Cores; other++) begin
        if (!request.released[other]) continue;
        state.sharers[other] = 0;
        if (state.owner == other) state.owner = -1;
      end
      cancels_sent++;
      txn_cancelled[c][int'(request.req.txn)] = 1;
      timed.item.op = RspCancel;
      timed.item.txn = request.req.txn;
      timed.due = delay(now);
      out_rsp[c].push_back(timed);
      cancels[c][request.line].push_back(now);
      open_reads[c].delete(request.line);
      txn_busy[c].delete(int'(request.req.txn));
      in_flight[c]--;
      finish(state, now);
      return;
    end
    begin
      mesi_e grant;
      bit [Cores-1:0] others = state.sharers;
      logic [511:0] data = line_data(request.line);
      logic [7:0] words = line_poison(request.line);
      if (state.owner >= 0) others[state.owner] = 1;
      others[c] = 0;
      if (request.req.op == ReqReadUnique || others == '0) begin
        grant = MesiE;
        state.owner = c;
        if (request.req.op == ReqReadUnique) state.sharers = '0;
        state.sharers[c] = 1;
        state.granted_at[c] = now;
      end else begin
        grant = MesiS;
        state.owner = -1;
        state.sharers[c] = 1;
      end
      for (int beat = 0; beat < 2; beat++) begin
        ewh_timed #(fab_dat_in_t) timed = new();
        timed.item.txn = request.req.txn;
        timed.item.beat = 1'(beat);
        timed.item.grant = grant;
        timed.item.data = data[256*beat+:256];
        timed.item.poison = words[4*beat+:4];
        timed.due = delay(now) + cfg.fill_delay;
        if (held_lines.exists(request.line)) begin
          parked[c].push_back(timed);
          parked_lines[c].push_back(request.line);
        end else out_dat[c].push_back(timed);
      end
      request.granted = 1;
      fills[c][int'(request.req.txn)] = request;
      release_write_backs(state, now);
    end
  endfunction

  function void comp_ack(int c, int txn, longint now);
    ewh_home_request request;
    if (!fills[c].exists(txn)) return;
    request = fills[c][txn];
    fills[c].delete(txn);
    open_reads[c].delete(request.line);
    finish(state_of(request.line), now);
  endfunction

  function void finish(ewh_line_state state, longint now);
    state.active = null;
    start_next(state, now);
  endfunction

  function void hold_fills(line_addr_t line);
    held_lines[line] = 1;
  endfunction

  function int parked_count(line_addr_t line);
    int count = 0;
    for (int c = 0; c < Cores; c++) foreach (parked_lines[c][i]) if (parked_lines[c][i] == line) count++;
    return count;
  endfunction

  function void release_fills(line_addr_t line, longint now);
    held_lines.delete(line);
    for (int c = 0; c < Cores; c++) begin
      for (int i = 0; i < parked[c].size(); i++) begin
        if (parked_lines[c][i] != line) continue;
        parked[c][i].due = now;
        out_dat[c].push_back(parked[c][i]);
        parked[c].delete(i);
        parked_lines[c].delete(i);
        i--;
      end
    end
  endfunction

  // write-backs and device accesses

  function void write_data_arrived(int c, int txn, longint now);
    fab_req_t req;
    ewh_partial_line part;
    if (!write_requests[c].exists(txn) || !write_beats[c].exists(txn)) return;
    req  = write_requests[c][txn];
    part = write_beats[c][txn];
    if (req.op == ReqWriteDevice) begin
      write_device(c, req, part, now);
      return;
    end
    if (part.beats != 2'b11) return;
    if (req.op == ReqWriteClean)
      check_write_clean(c, line_of(req.addr), part, write_received[c][txn]);
    // the write-back now joins the line's queue
    begin
      ewh_home_request request = new();
      ewh_line_state   state;
      request.cache = c;
      request.req = req;
      request.line = line_of(req.addr);
      request.received = write_received[c][txn];
      state = state_of(request.line);
      if (waits_for_comp_ack(state)) finish_write_back(request, now, 0);
      else begin
        state.waiting.push_back(request);
        if (state.active == null) start_next(state, now);
      end
    end
  endfunction

  // A WriteClean copy is taken while a transaction of the cache that writes the line is active,
  // before any store of that transaction reaches the line. Its data must therefore be a value
  // the line held between that transaction's BEGIN and its end, and the commit point is left
  // out because the committed stores become visible there.
  function void check_write_clean(int c, line_addr_t line, ewh_partial_line part, longint sent);
    string failure = "no transaction of the core stored to the line before the request";
    for (int t = 0; t < 2; t++) begin
      ewh_thread_state st = env.cores[c].threads[t];
      foreach (st.history[i]) begin
        ewh_tx_record tx = st.history[i];
        longint last = sent;
        string found;
        if (!tx.write_lines.exists(line) || tx.begin_accepted >= sent) continue;
        if (tx.committed) last = tx.commit_accepted - 1;
        else if (tx.aborted) last = tx.aborted_at;
        found = model.check_line(line, part.data, tx.begin_accepted, last, part.poison);
        if (found == "") return;
        failure = $sformatf(
            "against transaction %0d of thread %0d (cycles %0d to %0d): %s",
            tx.id,
            t,
            tx.begin_accepted,
            last,
            found
        );
      end
    end
    env.error(unit(c, "request"), $sformatf(
              "WriteClean of line %h in cycle %0d holds no value of the line from a transaction that writes it, %s",
              line,
              sent,
              failure
              ));
  endfunction

  function void hold_wb_acks(int cache);
    wb_acks_held[cache] = 1;
  endfunction

  function void release_wb_acks(int cache, longint now);
    wb_acks_held[cache] = 0;
    foreach (held_acks[cache][i]) begin
      held_acks[cache][i].due = now;
      out_rsp[cache].push_back(held_acks[cache][i]);
    end
    held_acks[cache].delete();
  endfunction

  function bit waits_for_comp_ack(ewh_line_state state);
    return state.active != null && state.active.granted && state.active.pending == 0;
  endfunction

  // write-backs queued behind a request go ahead once it waits only for its CompAck
  function void release_write_backs(ewh_line_state state, longint now);
    ewh_home_request held[$];
    for (int i = 0; i < state.waiting.size(); i++) begin
      if (state.waiting[i].req.op inside {ReqWriteBack, ReqWriteClean}) begin
        held.push_back(state.waiting[i]);
        state.waiting.delete(i);
        i--;
      end
    end
    foreach (held[i]) finish_write_back(held[i], now, 0);
  endfunction

  function void finish_write_back(ewh_home_request request, longint now, bit ends_turn = 1);
    int c = request.cache;
    int txn = int'(request.req.txn);
    ewh_line_state state = state_of(request.line);
    ewh_partial_line part = write_beats[c][txn];
    ewh_timed #(fab_rsp_in_t) timed = new();
    if (state.owner == c) begin
      string failure = model.check_line(
          request.line, part.data, state.granted_at[c], now, part.poison
      );
      if (failure != "")
        env.error(unit(c, "data"), $sformatf(
                  "%s of line %h: %s", request.req.op.name(), request.line, failure));
      store_line(request.line, part.data, part.poison);
      if (request.req.op == ReqWriteBack) state.owner = -1;
    end else stale_write_backs++;
    write_requests[c].delete(txn);
    write_beats[c].delete(txn);
    timed.item.op = RspWbAck;
    timed.item.txn = 5'(txn);
    timed.due = delay(now) + cfg.wb_ack_delay;
    wb_ack_lines[c][txn] = request.line;
    if (wb_acks_held[c]) held_acks[c].push_back(timed);
    else out_rsp[c].push_back(timed);
    txn_busy[c].delete(txn);
    if (ends_turn) finish(state, now);
  endfunction

  function void read_device(int c, fab_req_t req, longint now);
    ewh_timed #(fab_dat_in_t) timed = new();
    ewh_device_read read = new();
    paddr_t beat_base = {req.addr[PaddrWidth-1:5], 5'b0};
    read.addr  = req.addr;
    read.bytes = size_bytes(req.size);
    read.value = '0;
    for (int i = 0; i < read.bytes; i++) read.value[8*i+:8] = device_byte(req.addr + paddr_t'(i));
    device_reads[c].push_back(read);
    timed.item.txn = req.txn;
    timed.item.beat = req.addr[5];
    timed.item.grant = MesiI;
    timed.item.poison = '0;
    for (int i = 0; i < 32; i++) timed.item.data[8*i+:8] = device_byte(beat_base + paddr_t'(i));
    timed.due = delay(now);
    out_dat[c].push_back(timed);
    txn_busy[c].delete(int'(req.txn));
  endfunction

  function void write_device(int c, fab_req_t req, ewh_partial_line part, longint now);
    int txn = int'(req.txn);
    int half = int'(req.addr[4]);
    int beat = int'(req.addr[5]);
    logic [127:0] data = part.data[256*beat+128*half+:128];
    logic [15:0] mask = part.mask[32*beat+16*half+:16];
    logic [31:0] beat_mask = part.mask[32*beat+:32];
    ewh_timed #(fab_rsp_in_t) timed = new();
    bit matched = 0;
    if (part.beats != (2'b01 << beat) || (beat_mask & ~(32'hFFFF << (16 * half))) != 0)
      env.error(unit(c, "data"), $sformatf(
                "WriteDevice %h beats %b mask %h", req.addr, part.beats, beat_mask));
    for (int t = 0; t < 2 && !matched; t++) begin
      if (device_stores[c][t].size() > 0) begin
        ewh_op op = device_stores[c][t][0];
        if (op.addr == req.addr && op.mask == mask && ((op.data ^ data) & byte_mask(
                mask
            )) == 0) begin
          matched = 1;
          void'(device_stores[c][t].pop_front());
        end
      end
    end
    if (!matched)
      env.error(unit(c, "request"), $sformatf(
                "WriteDevice %h mask %h data %h is not the oldest device store of either thread",
                req.addr,
                mask,
                data
                ));
    for (int i = 0; i < 16; i++) if (mask[i]) device_memory[req.addr+paddr_t'(i)] = data[8*i+:8];
    write_requests[c].delete(txn);
    write_beats[c].delete(txn);
    timed.item.op = RspDeviceAck;
    timed.item.txn = 5'(txn);
    timed.due = delay(now);
    out_rsp[c].push_back(timed);
    txn_busy[c].delete(txn);
  endfunction

  // channel drive for the next cycle

  function void drive(int c, longint now);
    bit random = cfg.fabric_random;
    // a resent snoop is not due for a while, so an earlier-due snoop of
    // another line goes ahead of it
    if (!snp_shown[c] && out_snp[c].size() > 1 && out_snp[c][0].due > now) begin
      foreach (out_snp[c][i]) begin
        if (out_snp[c][i].due <= now) begin
          ewh_timed #(fab_snp_t) ready = out_snp[c][i];
          out_snp[c].delete(i);
          out_snp[c].push_front(ready);
          break;
        end
      end
    end
    if (!snp_shown[c] && out_snp[c].size() > 0 && out_snp[c][0].due <= now &&
        (!random || $urandom_range(
            99
        ) < cfg.ready_percent))
      snp_shown[c] = 1;
    if (!rsp_shown[c] && out_rsp[c].size() > 0 && out_rsp[c][0].due <= now &&
        (!random || $urandom_range(
            99
        ) < cfg.ready_percent))
      rsp_shown[c] = 1;
    if (!dat_shown[c] && out_dat[c].size() > 0 &&
        ((out_dat[c][0].due <= now && (!random || $urandom_range(
            99
        ) < cfg.ready_percent)) || (gapless && out_dat[c][0].item.beat)))
      dat_shown[c] = 1;
    vif[c].snp_valid <= snp_shown[c];
    vif[c].snp <= snp_shown[c] ? out_snp[c][0].item : '0;
    vif[c].rsp_in_valid <= rsp_shown[c];
    vif[c].rsp_in <= rsp_shown[c] ? out_rsp[c][0].item : '0;
    vif[c].dat_in_valid <= dat_shown[c];
    vif[c].dat_in <= dat_shown[c] ? out_dat[c][0].item : '0;
    vif[c].req_ready <= !random || $urandom_range(99) < cfg.ready_percent;
    vif[c].rsp_out_ready <= !random || $urandom_range(99) < cfg.ready_percent;
    vif[c].dat_out_ready <= !random || $urandom_range(99) < cfg.ready_percent;
  endfunction

  function void idle();
    for (int c = 0; c < Cores; c++) begin
      vif[c].snp_valid <= 1'b0;
      vif[c].snp <= '0;
      vif[c].rsp_in_valid <= 1'b0;
      vif[c].rsp_in <= '0;
      vif[c].dat_in_valid <= 1'b0;
      vif[c].dat_in <= '0;
      vif[c].req_ready <= 1'b0;
      vif[c].rsp_out_ready <= 1'b0;
      vif[c].dat_out_ready <= 1'b0;
    end
  endfunction

  // end of test and reset

  // snoop every line still held by a cache, a few lines at a time so that
  // snoop IDs never run out
  function void start_flush(longint now);
    foreach (lines[line]) begin
      ewh_line_state state = lines[line];
      if (state.owner >= 0 || state.sharers != '0) flush_waiting.push_back(line);
    end
  endfunction

  function void flush_some(longint now);
    while (flush_waiting.size() > 0 && flushing < 64) begin
      line_addr_t line = flush_waiting.pop_front();
      ewh_line_state state = lines[line];
      begin
        ewh_home_request request = new();
        request.cache = -1;
        request.line = line;
        request.req = '0;
        request.req.op = ReqReadUnique;
        request.req.addr = line_base(line);
        request.req.age.timestamp = env.time_now();
        request.req.age.core = '1;
        request.received = now;
        request.arrival = arrivals++;
        flushing++;
        state.waiting.push_back(request);
        if (state.active == null) start_next(state, now);
      end
    end
  endfunction

  // a snoop of one cache for a line it may not hold
  function void probe(int cache, line_addr_t line, longint now);
    ewh_home_request request = new();
    ewh_line_state   state = state_of(line);
    request.cache = -1;
    request.line = line;
    request.forced = '0;
    request.forced[cache] = 1;
    request.req = '0;
    request.req.op = ReqReadUnique;
    request.req.addr = line_base(line);
    request.req.age.timestamp = env.current_time;
    request.req.age.core = '1;
    request.received = now;
    request.arrival = arrivals++;
    flushing++;
    state.waiting.push_back(request);
    if (state.active == null) start_next(state, now);
  endfunction

  function bit quiet();
    for (int c = 0; c < Cores; c++) begin
      if (in_req[c].size() > 0 || in_rsp[c].size() > 0 || in_dat[c].size() > 0) return 0;
      if (out_snp[c].size() > 0 || out_rsp[c].size() > 0 || out_dat[c].size() > 0) return 0;
      if (parked[c].size() > 0 || held_acks[c].size() > 0) return 0;
      if (snoops[c].size() > 0 || fills[c].size() > 0 || write_requests[c].size() > 0) return 0;
    end
    foreach (lines[line])
    if (lines[line].active != null || lines[line].waiting.size() > 0) return 0;
    return retry_due.size() == 0 && flush_waiting.size() == 0;
  endfunction

  // a write-back whose request and data were both taken is kept, the rest is forgotten
  function void reset();
    for (int c = 0; c < Cores; c++) begin
      foreach (write_requests[c][txn]) begin
        fab_req_t   req = write_requests[c][txn];
        line_addr_t line = line_of(req.addr);
        if (req.op != ReqWriteDevice && write_beats[c].exists(
                txn
            ) && write_beats[c][txn].beats == 2'b11 && lines.exists(
                line
            ) && lines[line].owner == c)
          store_line(line, write_beats[c][txn].data, write_beats[c][txn].poison);
      end
      in_req[c].delete();
      in_rsp[c].delete();
      in_dat[c].delete();
      out_snp[c].delete();
      out_rsp[c].delete();
      out_dat[c].delete();
      parked[c].delete();
      parked_lines[c].delete();
      held_acks[c].delete();
      wb_acks_held[c] = 0;
      snoops[c].delete();
      fills[c].delete();
      write_requests[c].delete();
      write_received[c].delete();
      write_beats[c].delete();
      snoop_beats[c].delete();
      txn_busy[c].delete();
      txn_cancelled[c].delete();
      device_reads[c].delete();
      device_stores[c][0].delete();
      device_stores[c][1].delete();
      write_back_open[c].delete();
      open_reads[c].delete();
      sent_reqs[c].delete();
      in_flight[c] = 0;
      snp_shown[c] = 0;
      rsp_shown[c] = 0;
      dat_shown[c] = 0;
      req_held[c] = 0;
      rsp_held[c] = 0;
      dat_held[c] = 0;
      second_beat[c] = 0;
    end
    retry_due.delete();
    retry_at.delete();
    lines.delete();
    held_lines.delete();
    flush_waiting.delete();
    flushing = 0;
  endfunction
endclass

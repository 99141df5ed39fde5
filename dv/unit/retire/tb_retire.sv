module tb_retire;
  import ewh_pkg::*;

  localparam int unsigned WbEntries = DefaultCfg.WbEntries;
  localparam int unsigned LoadPorts = 2;
  localparam int unsigned CtrlCopy = LoadPorts;
  localparam int unsigned Cycles = 120000;
  localparam int unsigned CaseCycles = 8;
  localparam int unsigned KeptEntry = ScrubEntries - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // stimulus
  scrub_op_t op;
  logic [ScrubEntryWidth-1:0] op_entry;
  logic grant;
  tag_t [Ways-1:0] tags;
  logic [Ways-1:0] tags_lost;
  tag_t [LoadPorts-1:0] load_tags;
  logic [LoadPorts-1:0] load_tags_lost;
  lookup_result_t probe;
  tx_state_t [Threads-1:0] tx_state;
  logic [Threads-1:0] committing;
  logic room;
  logic known;
  logic [Macros-1:0][ChunkWidth-1:0] rdata;
  chunk_meta_t [Macros-1:0] rmeta;
  logic [WbEntries-1:0] wb_busy;

  // design outputs
  logic take;
  scrub_done_t done;
  scrub_op_t lost_in;
  logic others_busy;
  logic busy_out;
  logic room_out;
  logic fatal;
  ctrl_req_t request;
  logic lookup;
  set_t lookup_set;
  logic [LoadPorts-1:0] load_block;
  logic [LoadPorts-1:0] steal;
  set_t steal_set;
  logic load_read;
  way_t load_way;
  set_t probe_set;
  way_t probe_way;
  set_t table_set;
  way_t table_way;
  logic enter;
  logic refused;
  tag_pin_t pin;
  state_update_t update;
  line_access_t access;
  logic wb_hold;
  logic push_valid;
  wb_push_t push;
  abort_req_t [Threads-1:0] abort;

  ewh_retire u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .op_i(op),
      .op_entry_i(op_entry),
      .take_o(take),
      .done_o(done),
      .lost_i(lost_in),
      .others_busy_i(others_busy),
      .busy_o(busy_out),
      .room_o(room_out),
      .fatal_o(fatal),
      .ctrl_req_o(request),
      .ctrl_gnt_i(grant),
      .ctrl_lookup_o(lookup),
      .ctrl_set_o(lookup_set),
      .ctrl_tags_i(tags),
      .ctrl_tags_lost_i(tags_lost),
      .pin_o(pin),
      .load_block_o(load_block),
      .steal_o(steal),
      .steal_set_o(steal_set),
      .load_read_o(load_read),
      .load_way_o(load_way),
      .load_tags_i(load_tags),
      .load_tags_lost_i(load_tags_lost),
      .probe_set_o(probe_set),
      .probe_way_o(probe_way),
      .probe_i(probe),
      .tx_state_i(tx_state),
      .committing_i(committing),
      .table_set_o(table_set),
      .table_way_o(table_way),
      .table_room_i(room),
      .table_known_i(known),
      .table_enter_o(enter),
      .refused_o(refused),
      .ctrl_update_o(update),
      .access_o(access),
      .macro_rdata_i(rdata),
      .macro_rmeta_i(rmeta),
      .wb_busy_i(wb_busy),
      .wb_hold_o(wb_hold),
      .wb_push_valid_o(push_valid),
      .wb_push_ready_i(1'b1),
      .wb_push_o(push),
      .abort_o(abort)
  );

  int unsigned errors;
  int unsigned passed;
  int unsigned failed;
  int unsigned check_errors[string];
  int unsigned covered[string];

  task automatic fail(string check, string message);
    errors++;
    if (check_errors.exists(check)) check_errors[check]++;
    else check_errors[check] = 1;
    if (errors <= 20) $display("ERROR at %0t: %s: %s", $time, check, message);
  endtask

  function automatic void reached(string name);
    if (covered.exists(name)) covered[name]++;
    else covered[name] = 1;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Hsiao columns of the data code: odd weights from 3, each weight in increasing value
  logic [DataCheckWidth-1:0] columns[DataPayloadWidth];

  function automatic void make_columns();
    int unsigned index;
    index = 0;
    for (int weight = 3; weight <= DataCheckWidth; weight += 2) begin
      for (int value = 0; value < (1 << DataCheckWidth); value++) begin
        if ($countones(value) == weight && index < DataPayloadWidth) begin
          columns[index] = DataCheckWidth'(value);
          index++;
        end
      end
    end
  endfunction

  function automatic logic [DataCheckWidth-1:0] encode(logic [DataPayloadWidth-1:0] payload);
    logic [DataCheckWidth-1:0] check;
    check = '0;
    for (int index = 0; index < DataPayloadWidth; index++) begin
      if (payload[index]) check ^= columns[index];
    end
    return check;
  endfunction

  // reference of one operation through its stages
  typedef struct {
    bit valid;
    bit lost;
    int entry;
    set_t set;
    way_t way;
    line_addr_t line;
  } stage_t;

  stage_t c1;
  stage_t c2;

  // what C3 must show, decided from the C2 inputs
  typedef struct {
    bit valid;
    bit lost;
    int entry;
    logic [1:0] outcome;
    bit push;
    line_addr_t line;
    logic [LineWidth-1:0] data;
    logic [WordsPerLine-1:0] poison;
    set_t set;
    bit [Threads-1:0] aborts;
    line_addr_t abort_line;
    epoch_t [Threads-1:0] epochs;
  } late_t;

  late_t c3;
  late_t late;

  // load port copies of the stolen set
  tag_t copy_tags[LoadPorts][Ways];
  bit copy_lost[LoadPorts][Ways];

  // load-port lookups taken in the last cycle, which the tag array answers in this one
  bit [LoadPorts-1:0] stolen;
  set_t stolen_set;
  logic [LoadPorts-1:0] last_block;

  // load ports held from the cycle after the retire could first ask until its grant
  bit asking;
  bit blocked;
  int unsigned block_run;

  // free write-back entries in the last cycle, which the room flag reports
  int unsigned last_free;
  bit last_room;

  // a way whose tag copies are all lost, waiting for the agent
  stage_t lost_pending;
  bit lost_request;

  // copy the way's tag is taken from, -1 with all three lost
  function automatic int tag_source(way_t way);
    if (!tags_lost[way]) return CtrlCopy;
    for (int port = 0; port < LoadPorts; port++) begin
      if (!copy_lost[port][way]) return port;
    end
    return -1;
  endfunction

  function automatic tag_t tag_of(int source, way_t way);
    if (source == CtrlCopy) return tags[way];
    if (source >= 0) return copy_tags[source][way];
    return '0;
  endfunction

  // directed cases
  typedef enum int {
    WayDirty,
    WayDirtyKeptEntry,
    WayPinned,
    WayDrainData,
    WayReaders,
    WayActiveWriter
  } situation_e;

  typedef struct {
    situation_e situation;
    bit [CtrlCopy:0] lost;
    int thread;
  } case_t;

  bit directed;
  case_t current;
  bit case_seen;

  function automatic string case_name(case_t test);
    string copy;
    if (!test.lost[CtrlCopy]) copy = "control copy correct";
    else if (!test.lost[0]) copy = "tag from load port 0";
    else if (!test.lost[1]) copy = "tag from load port 1";
    else copy = "three copies lost";
    return $sformatf("%s, %s", test.situation.name(), copy);
  endfunction

  // the case's outcome, written apart from the model so that the model is checked too
  function automatic void case_expect(case_t test, output logic [1:0] outcome,
                                      output bit retire, output bit push, output bit pinned,
                                      output bit aborts);
    bit tag_known;
    tag_known = !test.lost[CtrlCopy] || !test.lost[0] || !test.lost[1];
    retire = 0;
    push = 0;
    pinned = 0;
    outcome = ScrubFree;
    case (test.situation)
      WayDirty, WayDirtyKeptEntry: begin
        retire = tag_known;
        push = tag_known;
        outcome = tag_known ? ScrubFree : ScrubDemote;
      end
      WayPinned: begin
        pinned = tag_known;
        outcome = tag_known ? ScrubFree : ScrubDemote;
      end
      WayDrainData: outcome = tag_known ? ScrubAgain : ScrubDemote;
      default: retire = 1;
    endcase
    aborts = retire;
  endfunction

  // C2 inputs of a directed case
  task automatic case_way_state(case_t test, way_t way);
    int thread;
    thread = test.thread;
    probe = '0;
    probe.hit = 1'b1;
    for (int index = 0; index < Threads; index++) begin
      tx_state[index] = '0;
      tx_state[index].epoch = epoch_t'($urandom);
      committing[index] = 1'b0;
    end
    case (test.situation)
      WayDirty, WayDirtyKeptEntry: begin
        probe.state = MesiM;
        probe.read = Threads'(1) << thread;
        tx_state[thread].active = 1'b1;
      end
      WayPinned, WayDrainData: begin
        probe.state = (test.situation == WayPinned) ? MesiM : MesiE;
        probe.write = Threads'(1) << thread;
        if (test.situation == WayPinned) begin
          tx_state[thread].draining = 1'b1;
        end else begin
          tx_state[thread].active = 1'b1;
          committing[thread] = 1'b1;
        end
      end
      WayReaders: begin
        probe.state = MesiS;
        probe.read = '1;
        for (int index = 0; index < Threads; index++) tx_state[index].active = 1'b1;
      end
      default: begin
        probe.state = MesiM;
        probe.write = Threads'(1) << thread;
        tx_state[thread].active = 1'b1;
      end
    endcase
    tags_lost[way] = test.lost[CtrlCopy];
    for (int port = 0; port < LoadPorts; port++) copy_lost[port][way] = test.lost[port];
  endtask

  // C2 inputs for a way, with W only on an owned line and on one thread
  task automatic random_way_state();
    mesi_e state;
    state = mesi_e'($urandom_range(3));
    probe = '0;
    probe.state = state;
    probe.hit = state != MesiI;
    if (state != MesiI) probe.read = Threads'($urandom_range(3));
    if ((state == MesiE || state == MesiM) && chance(50)) begin
      probe.write = Threads'(1) << $urandom_range(1);
    end
  endtask

  // the line in the macros of the set: words with a clean code, one flipped bit or two
  task automatic random_line(set_t set, output logic [LineWidth-1:0] data,
                             output logic [WordsPerLine-1:0] poison);
    for (int macro = 0; macro < Macros; macro++) begin
      rdata[macro] = {$urandom, $urandom, $urandom, $urandom};
      rmeta[macro] = chunk_meta_t'($urandom);
    end
    for (int word = 0; word < WordsPerLine; word++) begin
      logic [DataPayloadWidth-1:0] payload;
      logic [DataCheckWidth-1:0] check;
      logic [DataPayloadWidth+DataCheckWidth-1:0] code;
      int unsigned macro;
      int unsigned first;
      int unsigned second;
      int unsigned kind;
      payload = {chance(10) ? 1'b1 : 1'b0, $urandom, $urandom};
      check = encode(payload);
      code = {check, payload};
      kind = $urandom_range(9);
      first = $urandom_range(DataPayloadWidth + DataCheckWidth - 1);
      second = (first + 1 + $urandom_range(DataPayloadWidth + DataCheckWidth - 2)) %
          (DataPayloadWidth + DataCheckWidth);
      data[word*WordWidth+:WordWidth] = payload[WordWidth-1:0];
      poison[word] = payload[WordWidth];
      if (kind < 2) begin
        code[first] = !code[first];
        reached("corrected words");
      end else if (kind < 3) begin
        code[first] = !code[first];
        code[second] = !code[second];
        poison[word] = 1'b1;
        // the lost word goes out with the bits as read
        data[word*WordWidth+:WordWidth] = code[WordWidth-1:0];
        reached("lost words");
      end
      macro = (word / WordsPerChunk) * MacrosPerBank + int'(set[1:0]);
      rdata[macro][(word%WordsPerChunk)*WordWidth+:WordWidth] = code[WordWidth-1:0];
      rmeta[macro][word%WordsPerChunk].poison = code[WordWidth];
      rmeta[macro][word%WordsPerChunk].check = code[DataPayloadWidth+:DataCheckWidth];
    end
  endtask

  // a stolen lookup is answered in C2 for the way the retire names, anything else is noise
  task automatic answer_load_ports();
    for (int port = 0; port < LoadPorts; port++) begin
      if (stolen[port] && c2.valid && stolen_set == c2.set) begin
        load_tags[port] = copy_tags[port][load_way];
        load_tags_lost[port] = copy_lost[port][load_way];
      end else begin
        load_tags[port] = tag_t'({$urandom, $urandom});
        load_tags_lost[port] = 1'($urandom);
      end
    end
  endtask

  task automatic check_cycle();
    int unsigned free;
    bit expect_request;
    free = 0;
    for (int entry = 0; entry < WbEntries; entry++) free += !wb_busy[entry];
    lost_request = lost_pending.valid && !c1.valid && !c2.valid &&
        !(late.valid && !late.lost) && !others_busy;
    asking = op.valid && op.kind == ScrubRetire && !c1.valid && !c2.valid &&
        !(late.valid && !late.lost) && free >= 4 && !lost_pending.valid;
    expect_request = lost_request || (asking && blocked);
    if (busy_out !== (c1.valid || c2.valid || (late.valid && !late.lost) || lost_pending.valid))
      fail("busy", $sformatf("busy %b", busy_out));
    if (room_out !== (last_free >= 4))
      fail("room flag", $sformatf("room flag %b with %0d entries free in the last cycle", room_out,
                                  last_free));
    if (room_out !== last_room) reached("room flag changes");
    last_room = room_out;
    if (op.valid && op.kind == ScrubRetire && !c1.valid && !c2.valid && !late.valid && free < 4)
      reached("write-back waits");

    // load port block
    if (load_block !== {LoadPorts{blocked}})
      fail("load block", $sformatf("load block %b, expected %b", load_block,
                                   {LoadPorts{blocked}}));
    if (request.valid && !lost_request && load_block !== '1)
      fail("request without block", $sformatf("request of set %0h with load block %b", op.set,
                                               load_block));
    if (expect_request && !lost_request && block_run > 1) reached("block held for the grant");

    // request
    if (request.valid !== expect_request)
      fail("request", $sformatf("request %b, expected %b (free %0d, block %b)", request.valid,
                                expect_request, free, blocked));
    if (lost_request && (request.tag_port || request.macros_first != '0 ||
                         request.macros_second != '0))
      fail("request", "request of a lost way asks the tag port or macros");
    if (expect_request && !lost_request && (!request.tag_port || request.macros_second != '0 ||
                                            request.macros_first != line_macros(op.set)))
      fail("request", $sformatf("request of set %0h asks tag %b macros %h/%h", op.set,
                                request.tag_port, request.macros_first, request.macros_second));
    if (take !== (grant && !lost_request)) fail("take", "take differs from the grant");
    if (wb_hold !== (expect_request || c1.valid || c2.valid))
      fail("write-back hold", $sformatf("write-back hold %b", wb_hold));

    // C1
    if (lookup !== (c1.valid && !c1.lost) || (c1.valid && !c1.lost && lookup_set !== c1.set))
      fail("lookup", $sformatf("C1 lookup %b set %0h", lookup, lookup_set));
    if (c1.valid && (table_set !== c1.set || table_way !== c1.way))
      fail("table query", "C1 table query names another way");
    if (steal !== {LoadPorts{c1.valid && !c1.lost}})
      fail("steal", $sformatf("steal %b in C1 of %s", steal,
                              !c1.valid ? "no pass" : c1.lost ? "a lost way" : "a queued retire"));
    if (steal != '0 && steal_set !== c1.set)
      fail("steal", $sformatf("stolen lookup of set %0h, expected %0h", steal_set, c1.set));
    if (steal != '0 && last_block !== '1)
      fail("steal after block", $sformatf("steal %b after load block %b", steal, last_block));
    if (c1.valid && !c1.lost && steal == '1) reached("steals");
    if (c1.valid && c1.lost && steal == '0) reached("lost ways without steal");

    // C2
    if (load_read !== (c2.valid && !c2.lost) || (c2.valid && !c2.lost && load_way !== c2.way))
      fail("load read", $sformatf("load read %b way %0d", load_read, load_way));
    if (c2.valid) begin
      bit invalid;
      bit dirty;
      bit kept;
      bit pinning;
      bit retire;
      bit tag_known;
      int source;
      tag_t tag;
      bit [Threads-1:0] draining;
      bit [Threads-1:0] abortable;
      late_t next;
      tag_pin_t expect_pin;
      if (probe_set !== c2.set || probe_way !== c2.way || table_set !== c2.set ||
          table_way !== c2.way)
        fail("probe", "C2 probe or table names another way");
      for (int thread = 0; thread < Threads; thread++) begin
        draining[thread] = tx_state[thread].draining || committing[thread];
        abortable[thread] = tx_state[thread].active && !draining[thread];
      end
      invalid = probe.state == MesiI;
      kept = !invalid && (probe.write & draining) != '0;
      dirty = !invalid && probe.state == MesiM && (probe.write & abortable) == '0;
      source = tag_source(c2.way);
      tag_known = source >= 0;
      tag = tag_of(source, c2.way);
      next = '{default: '0};
      next.valid = 1;
      next.entry = c2.entry;
      next.set = c2.set;
      next.line = {tag, c2.set};
      next.abort_line = tag_known ? next.line : c2.line;
      retire = 0;
      next.lost = c2.lost;
      pinning = !c2.lost && kept && c2.entry == KeptEntry && tag_known;
      if (c2.lost) begin
        next.abort_line = c2.line;
        reached("lost ways");
        if (dirty || kept) reached("fatal");
      end else if (known) begin
        next.outcome = ScrubFree;
        reached("already");
      end else if (pinning) begin
        // the pinning pass frees the kept entry, whatever the table says
        next.outcome = ScrubFree;
        reached("pins freed");
      end else if (!room) begin
        next.outcome = ScrubDemote;
        reached("demoted room");
        if (c2.entry == KeptEntry) reached("kept table full");
      end else if ((dirty || kept) && !tag_known) begin
        next.outcome = ScrubDemote;
        reached("demoted tag");
        if (dirty) reached("dirty demoted with three copies lost");
        if (c2.entry == KeptEntry) reached("kept lost tag demoted");
        if (kept) reached("kept demoted for a draining W line");
      end else if (kept) begin
        next.outcome = ScrubAgain;
        reached("again");
        if (c2.entry == KeptEntry) fail("kept entry", "the kept entry was kept again");
      end else begin
        next.outcome = ScrubFree;
        retire = 1;
        if (invalid) reached("retired invalid");
        else if (dirty) reached("retired dirty");
        else reached("retired clean");
        if (dirty && source >= 0 && source < CtrlCopy)
          reached($sformatf("write-back under port %0d tag", source));
        if (c2.entry == KeptEntry) begin
          reached("kept retired");
          if (!tag_known && (probe.read | probe.write) != '0)
            reached("kept lost tag retired with holders");
        end
      end

      // pin of a draining thread's W way, whatever the table says
      expect_pin = '0;
      if (!c2.lost && kept) begin
        if (c2.entry != KeptEntry) begin
          reached("no pin for a data retire");
        end else if (!tag_known) begin
          reached("no pin for a lost tag");
        end else begin
          expect_pin = '{
              valid: 1'b1,
              thread: thread_t'(probe.write[1] && draining[1]),
              set: c2.set,
              way: c2.way,
              tag: tag
          };
          reached("pins given");
          if (source < CtrlCopy) reached($sformatf("pin under port %0d tag", source));
          if (!known && !room) reached("pins table full");
        end
      end
      if (pin !== expect_pin)
        fail("pin", $sformatf("pin %p, expected %p (entry %0d, tag from %0d, outcome %0d)", pin,
                              expect_pin, c2.entry, source, next.outcome));
      if (enter !== retire) fail("table entry", $sformatf("table entry %b, expected %b", enter,
                                                          retire));
      if (refused !== (!c2.lost && !known && !room))
        fail("refused", $sformatf("refused %b", refused));
      if (fatal !== (c2.lost && (dirty || kept))) fail("fatal", $sformatf("fatal %b", fatal));
      if ((retire || c2.lost) && !invalid) begin
        if (!update.valid || update.set != c2.set || update.way != c2.way || update.tag_write ||
            !update.state_write || update.state != MesiI || update.read_clear != '1 ||
            update.write_clear != '1 || update.read_set != '0 || update.write_set != '0 ||
            update.touch)
          fail("invalidation", $sformatf("invalidation of set %0h way %0d: %p", c2.set, c2.way,
                                         update));
      end else if (update !== '0) begin
        fail("invalidation", "state update without a retire");
      end
      if (retire && dirty) begin
        if (!access.valid || access.write || access.banks != '1 ||
            access.set_low != c2.set[1:0] || access.row != row_of(c2.set, c2.way))
          fail("line read", $sformatf("line read of set %0h way %0d: %p", c2.set, c2.way, access));
      end else if (access !== '0) begin
        fail("line read", "macro access without a write-back");
      end
      next.push = retire && dirty;
      for (int thread = 0; thread < Threads; thread++) begin
        next.aborts[thread] = (retire || c2.lost) && abortable[thread] &&
            (probe.read[thread] || probe.write[thread]);
        next.epochs[thread] = tx_state[thread].epoch;
      end
      if (next.aborts != '0 && !c2.lost && source >= 0 && source < CtrlCopy)
        reached($sformatf("abort under port %0d tag", source));

      if (directed) begin
        logic [1:0] outcome;
        bit case_retire;
        bit case_push;
        bit case_pin;
        bit case_aborts;
        case_seen = 1;
        case_expect(current, outcome, case_retire, case_push, case_pin, case_aborts);
        if (next.outcome != outcome || retire != case_retire || next.push != case_push ||
            expect_pin.valid != case_pin || (next.aborts != '0) != case_aborts ||
            (case_aborts && next.abort_line != (tag_known ? {tag, c2.set} : c2.line)))
          fail("case table", $sformatf("%s: model gives outcome %0d retire %b push %b pin %b",
                                       case_name(current), next.outcome, retire, next.push,
                                       expect_pin.valid));
      end
      c3 = next;
    end else begin
      if (update !== '0 || access !== '0 || enter !== 1'b0 || refused !== 1'b0 || fatal !== 1'b0 ||
          pin !== '0)
        fail("idle C2", "C2 outputs without an operation");
    end
  endtask

  // C3 outputs, seen after the edge that ends C2
  task automatic check_late(late_t late, logic [LineWidth-1:0] data,
                            logic [WordsPerLine-1:0] poison);
    if (!late.valid || late.lost) begin
      if (done !== '0 || push_valid !== 1'b0) fail("idle C3", "C3 outputs without an operation");
      return;
    end
    if (!done.valid || int'(done.entry) != late.entry || done.outcome != late.outcome)
      fail("outcome", $sformatf("outcome %p, expected entry %0d outcome %0d", done, late.entry,
                                late.outcome));
    if (push_valid !== late.push) fail("push", $sformatf("push %b, expected %b", push_valid,
                                                         late.push));
    if (late.push) begin
      if (push.write_clean || push.line != late.line)
        fail("write-back line", $sformatf("WriteBack of %h, expected %h", push.line, late.line));
      if (push.data != data) fail("write-back data", "WriteBack data differ from the line");
      if (push.poison != poison)
        fail("write-back data", $sformatf("WriteBack poison %b, expected %b", push.poison,
                                          poison));
    end
  endtask

  task automatic check_aborts(late_t late);
    for (int thread = 0; thread < Threads; thread++) begin
      if (late.valid && late.aborts[thread]) begin
        reached("aborts");
        if (!abort[thread].valid || abort[thread].cause != CauseError ||
            abort[thread].line != late.abort_line || abort[thread].epoch != late.epochs[thread])
          fail("abort", $sformatf("abort of thread %0d: %p, expected line %h", thread,
                                  abort[thread], late.abort_line));
      end else if (abort[thread].valid) begin
        fail("abort", $sformatf("abort of thread %0d without a holder", thread));
      end
    end
  endtask

  function automatic scrub_op_t random_op(scrub_kind_e kind);
    scrub_op_t result = '0;
    result.valid = 1'b1;
    result.kind = kind;
    result.set = set_t'($urandom);
    result.way = way_t'($urandom);
    result.line_known = 1'b1;
    result.line = line_addr_t'({$urandom, $urandom});
    return result;
  endfunction

  // inputs of a random cycle
  task automatic random_inputs(int cycle);
    // the queue's op, kept while it waits and replaced after its grant; a data op goes to
    // the data scrub
    if (!op.valid || grant || op.kind != ScrubRetire) begin
      op = '0;
      if (chance(50)) begin
        op = random_op(chance(85) ? ScrubRetire : ScrubData);
        // a recurring tag error comes from the kept entry, numbered after the data entries
        op_entry = chance(30) ? ScrubEntryWidth'(KeptEntry) :
            ScrubEntryWidth'($urandom_range(ScrubDataEntries - 1));
      end
    end
    // a full buffer for some hundred cycles at a time, so the room flag stays low
    for (int entry = 0; entry < WbEntries; entry++)
      wb_busy[entry] = ((cycle / 300) % 5 == 4) ? chance(90) : chance(35);
    for (int thread = 0; thread < Threads; thread++) begin
      tx_state[thread] = '0;
      tx_state[thread].active = chance(60);
      tx_state[thread].draining = !tx_state[thread].active && chance(40);
      tx_state[thread].epoch = epoch_t'($urandom);
      committing[thread] = tx_state[thread].active && chance(10);
    end
    // copies lost apart
    for (int way = 0; way < Ways; way++) begin
      tags[way] = tag_t'({$urandom, $urandom});
      tags_lost[way] = chance(30);
      for (int port = 0; port < LoadPorts; port++) begin
        copy_tags[port][way] = tag_t'({$urandom, $urandom});
        copy_lost[port][way] = chance(50);
      end
    end
    // the table answers for the way from C1 and keeps its answer through C2
    if (!c2.valid) begin
      room = chance(80);
      known = chance(8);
    end
    others_busy = chance(30);
    lost_in = '0;
    if (chance(3)) lost_in = random_op(ScrubTag);
    random_way_state();
  endtask

  // directed case inputs
  task automatic case_inputs(bit first);
    if (first) begin
      op = random_op(ScrubRetire);
      op_entry = (current.situation inside {WayDirtyKeptEntry, WayPinned, WayActiveWriter}) ?
          ScrubEntryWidth'(KeptEntry) : ScrubEntryWidth'($urandom_range(ScrubDataEntries - 1));
    end else if (grant) begin
      op = '0;
    end
    wb_busy = '0;
    for (int way = 0; way < Ways; way++) begin
      tags[way] = tag_t'({$urandom, $urandom});
      tags_lost[way] = 1'($urandom);
      for (int port = 0; port < LoadPorts; port++) begin
        copy_tags[port][way] = tag_t'({$urandom, $urandom});
        copy_lost[port][way] = 1'($urandom);
      end
    end
    room = 1'b1;
    known = 1'b0;
    others_busy = 1'b0;
    lost_in = '0;
    random_way_state();
    if (c2.valid) case_way_state(current, c2.way);
  endtask

  logic [LineWidth-1:0] line_data;
  logic [WordsPerLine-1:0] line_poison;
  logic [LineWidth-1:0] late_data;
  logic [WordsPerLine-1:0] late_poison;

  // one bench cycle
  task automatic run_cycle(int cycle, bit first);
    logic [LoadPorts-1:0] block_seen;
    logic [LoadPorts-1:0] steal_seen;
    set_t steal_set_seen;

    @(negedge clk);
    check_late(late, late_data, late_poison);
    check_aborts(late);

    if (directed) case_inputs(first);
    else random_inputs(cycle);
    random_line(c2.valid ? c2.set : set_t'($urandom), line_data, line_poison);
    answer_load_ports();
    #1;
    grant = request.valid && (directed || chance(60));
    #1;
    check_cycle();
    block_seen = load_block;
    steal_seen = steal;
    steal_set_seen = steal_set;

    // the line read in this cycle's C2 stays on the macro outputs into C3
    @(posedge clk);
    last_free = 0;
    for (int entry = 0; entry < WbEntries; entry++) last_free += !wb_busy[entry];
    last_block = block_seen;
    stolen = steal_seen;
    stolen_set = steal_set_seen;
    blocked = asking && !grant;
    block_run = blocked ? block_run + 1 : 0;
    late = c2.valid ? c3 : '{default: '0};
    late_data = line_data;
    late_poison = line_poison;
    c2 = c1;
    c1 = '{default: '0};
    if (grant && lost_request) begin
      c1 = lost_pending;
      lost_pending = '{default: '0};
    end else if (grant) begin
      c1.valid = 1;
      c1.entry = int'(op_entry);
      c1.set = op.set;
      c1.way = op.way;
      c1.line = op.line;
    end
    if (lost_in.valid && !lost_pending.valid && !(grant && lost_request)) begin
      lost_pending.valid = 1;
      lost_pending.lost = 1;
      lost_pending.set = lost_in.set;
      lost_pending.way = lost_in.way;
      lost_pending.line = lost_in.line;
    end
  endtask

  initial begin
    case_t cases[$];
    bit [CtrlCopy:0] masks[4];
    int unsigned errors_before;
    string required[$];
    bit missing;

    errors = 0;
    passed = 0;
    failed = 0;
    make_columns();
    op = '0;
    op_entry = '0;
    grant = 1'b0;
    tags = '0;
    tags_lost = '0;
    load_tags = '0;
    load_tags_lost = '0;
    probe = '0;
    tx_state = '0;
    committing = '0;
    room = 1'b0;
    known = 1'b0;
    rdata = '0;
    rmeta = '0;
    wb_busy = '0;
    c1 = '{default: '0};
    c2 = '{default: '0};
    c3 = '{default: '0};
    late = '{default: '0};
    lost_pending = '{default: '0};
    lost_in = '0;
    others_busy = 1'b0;
    late_data = '0;
    late_poison = '0;
    last_free = WbEntries;
    last_room = 1'b1;
    stolen = '0;
    stolen_set = '0;
    last_block = '0;
    asking = 0;
    blocked = 0;
    block_run = 0;

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // way states against tag sources
    masks = '{3'b000, 3'b100, 3'b101, 3'b111};
    for (int situation = WayDirty; situation <= WayActiveWriter; situation++) begin
      foreach (masks[index]) begin
        case_t test;
        test.situation = situation_e'(situation);
        test.lost = masks[index];
        test.thread = (index + situation) % Threads;
        cases.push_back(test);
      end
    end
    directed = 1;
    foreach (cases[index]) begin
      current = cases[index];
      case_seen = 0;
      errors_before = errors;
      for (int cycle = 0; cycle < int'(CaseCycles); cycle++) run_cycle(cycle, cycle == 0);
      if (!case_seen) fail("case reached", $sformatf("%s never reached C2", case_name(current)));
      if (errors == errors_before) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL %s", case_name(current));
      end
    end

    // random passes
    directed = 0;
    covered.delete();
    errors_before = errors;
    for (int cycle = 0; cycle < int'(Cycles); cycle++) run_cycle(cycle, 0);
    if (errors == errors_before) passed++;
    else failed++;

    foreach (covered[name]) $display("covered %s: %0d", name, covered[name]);
    foreach (check_errors[name]) $display("check %s: %0d errors", name, check_errors[name]);
    required = '{
        "retired dirty", "retired clean", "retired invalid", "demoted room", "demoted tag",
        "again", "already", "aborts", "lost words", "corrected words", "write-back waits",
        "lost ways", "fatal", "room flag changes", "kept retired", "kept table full",
        "kept lost tag retired with holders", "kept lost tag demoted",
        "kept demoted for a draining W line", "pins given", "pins table full", "pins freed",
        "no pin for a data retire", "no pin for a lost tag", "steals", "lost ways without steal",
        "block held for the grant", "write-back under port 0 tag", "write-back under port 1 tag",
        "pin under port 0 tag", "pin under port 1 tag", "abort under port 0 tag",
        "abort under port 1 tag", "dirty demoted with three copies lost"
    };
    missing = 0;
    foreach (required[index]) begin
      if (!covered.exists(required[index])) begin
        $display("FAIL coverage: %s not reached", required[index]);
        missing = 1;
      end
    end
    if (missing) failed++;
    else passed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

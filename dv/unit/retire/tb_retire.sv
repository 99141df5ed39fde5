module tb_retire;
  import ewh_pkg::*;

  localparam int unsigned WbEntries = DefaultCfg.WbEntries;
  localparam int unsigned Cycles = 60000;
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

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at %0t: %s", $time, message);
    end
  endtask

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

  // coverage
  int unsigned retired_dirty;
  int unsigned retired_clean;
  int unsigned retired_invalid;
  int unsigned demoted_room;
  int unsigned demoted_tag;
  int unsigned again;
  int unsigned already;
  int unsigned aborts_sent;
  int unsigned lost_words;
  int unsigned corrected_words;
  int unsigned wb_waits;
  int unsigned lost_ways;
  int unsigned fatal_seen;
  int unsigned room_changes;

  // passes of the entry kept for tag scrubs, the retire of a recurring tag error
  int unsigned kept_retired;
  int unsigned kept_full;
  int unsigned kept_tag_lost_retired;
  int unsigned kept_tag_lost_demoted;

  // pins of a way kept for a draining thread, and the passes that must not give one
  int unsigned pins_given;
  int unsigned pins_table_full;
  int unsigned pins_withheld_data;
  int unsigned pins_withheld_lost;
  int unsigned pins_freed;
  int unsigned kept_lost_demoted;

  // free write-back entries in the last cycle, which the room flag reports
  int unsigned last_free;
  bit last_room;

  // a way whose tag copies are all lost, waiting for the agent
  stage_t lost_pending;
  bit lost_request;

  // C2 inputs for a way, with W only on an owned line and on one thread
  task automatic random_way_state();
    mesi_e state;
    state = mesi_e'($urandom_range(3));
    probe = '0;
    probe.state = state;
    probe.hit = state != MesiI;
    if (state != MesiI) probe.read = Threads'($urandom_range(3));
    if ((state == MesiE || state == MesiM) && chance(40)) begin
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
        corrected_words++;
      end else if (kind < 3) begin
        code[first] = !code[first];
        code[second] = !code[second];
        poison[word] = 1'b1;
        // the lost word goes out with the bits as read
        data[word*WordWidth+:WordWidth] = code[WordWidth-1:0];
        lost_words++;
      end
      macro = (word / WordsPerChunk) * MacrosPerBank + int'(set[1:0]);
      rdata[macro][(word%WordsPerChunk)*WordWidth+:WordWidth] = code[WordWidth-1:0];
      rmeta[macro][word%WordsPerChunk].poison = code[WordWidth];
      rmeta[macro][word%WordsPerChunk].check = code[DataPayloadWidth+:DataCheckWidth];
    end
  endtask

  task automatic check_cycle();
    int unsigned free;
    bit expect_request;
    free = 0;
    for (int entry = 0; entry < WbEntries; entry++) free += !wb_busy[entry];
    lost_request = lost_pending.valid && !c1.valid && !c2.valid &&
        !(late.valid && !late.lost) && !others_busy;
    expect_request = lost_request || (op.valid && op.kind == ScrubRetire && !c1.valid &&
        !c2.valid && !(late.valid && !late.lost) && free >= 4 && !lost_pending.valid);
    if (busy_out !== (c1.valid || c2.valid || (late.valid && !late.lost) || lost_pending.valid))
      fail($sformatf("busy %b", busy_out));
    if (room_out !== (last_free >= 4))
      fail($sformatf("room flag %b with %0d entries free in the last cycle", room_out, last_free));
    if (room_out !== last_room) room_changes++;
    last_room = room_out;
    if (op.valid && op.kind == ScrubRetire && !c1.valid && !c2.valid && !late.valid &&
        free < 4)
      wb_waits++;

    // request
    if (request.valid !== expect_request)
      fail($sformatf("request %b, expected %b (free %0d)", request.valid, expect_request, free));
    if (lost_request && (request.tag_port || request.macros_first != '0 ||
                         request.macros_second != '0))
      fail("request of a lost way asks the tag port or macros");
    if (expect_request && !lost_request && (!request.tag_port || request.macros_second != '0 ||
                                            request.macros_first != line_macros(op.set)))
      fail($sformatf("request of set %0h asks tag %b macros %h/%h", op.set, request.tag_port,
                     request.macros_first, request.macros_second));
    if (take !== (grant && !lost_request)) fail("take differs from the grant");
    if (wb_hold !== (expect_request || c1.valid || c2.valid))
      fail($sformatf("write-back hold %b", wb_hold));

    // C1
    if (lookup !== (c1.valid && !c1.lost) || (c1.valid && !c1.lost && lookup_set !== c1.set))
      fail($sformatf("C1 lookup %b set %0h", lookup, lookup_set));
    if (c1.valid && (table_set !== c1.set || table_way !== c1.way))
      fail("C1 table query names another way");

    // C2
    if (c2.valid) begin
      bit invalid;
      bit dirty;
      bit kept;
      bit pinning;
      bit retire;
      bit [Threads-1:0] late;
      bit [Threads-1:0] abortable;
      late_t next;
      if (probe_set !== c2.set || probe_way !== c2.way || table_set !== c2.set ||
          table_way !== c2.way)
        fail("C2 probe or table names another way");
      for (int thread = 0; thread < Threads; thread++) begin
        late[thread] = tx_state[thread].draining || committing[thread];
        abortable[thread] = tx_state[thread].active && !late[thread];
      end
      invalid = probe.state == MesiI;
      kept = !invalid && (probe.write & late) != '0;
      dirty = !invalid && probe.state == MesiM && (probe.write & abortable) == '0;
      next = '{default: '0};
      next.valid = 1;
      next.entry = c2.entry;
      next.set = c2.set;
      next.line = {tags[c2.way], c2.set};
      next.abort_line = tags_lost[c2.way] ? c2.line : next.line;
      retire = 0;
      next.lost = c2.lost;
      pinning = !c2.lost && kept && c2.entry == KeptEntry && !tags_lost[c2.way];
      if (c2.lost) begin
        next.abort_line = c2.line;
        lost_ways++;
        if (dirty || kept) fatal_seen++;
      end else if (known) begin
        next.outcome = ScrubFree;
        already++;
      end else if (pinning) begin
        // the pinning pass frees the kept entry, whatever the table says
        next.outcome = ScrubFree;
        pins_freed++;
      end else if (!room) begin
        next.outcome = ScrubDemote;
        demoted_room++;
        if (c2.entry == KeptEntry) kept_full++;
      end else if ((dirty || kept) && tags_lost[c2.way]) begin
        next.outcome = ScrubDemote;
        demoted_tag++;
        if (c2.entry == KeptEntry) kept_tag_lost_demoted++;
        if (kept) kept_lost_demoted++;
      end else if (kept) begin
        next.outcome = ScrubAgain;
        again++;
        if (c2.entry == KeptEntry) fail("the kept entry was kept again");
      end else begin
        next.outcome = ScrubFree;
        retire = 1;
        if (invalid) retired_invalid++;
        else if (dirty) retired_dirty++;
        else retired_clean++;
        if (c2.entry == KeptEntry) begin
          kept_retired++;
          if (tags_lost[c2.way] && (probe.read | probe.write) != '0) kept_tag_lost_retired++;
        end
      end
      // A tag retire that finds the W bit of a draining thread pins the way under the corrected
      // control tag, whatever the table says. A data retire and an uncorrectable tag do not.
      if (!c2.lost && kept) begin
        tag_pin_t expect_pin;
        expect_pin = '0;
        if (c2.entry != KeptEntry) begin
          pins_withheld_data++;
        end else if (tags_lost[c2.way]) begin
          pins_withheld_lost++;
        end else begin
          expect_pin = '{
              valid: 1'b1,
              thread: thread_t'(probe.write[1] && late[1]),
              set: c2.set,
              way: c2.way,
              tag: tags[c2.way]
          };
          pins_given++;
          if (!known && !room) pins_table_full++;
        end
        if (pin !== expect_pin)
          fail($sformatf("pin %p, expected %p (entry %0d, lost tag %b, outcome %0d)", pin,
                         expect_pin, c2.entry, tags_lost[c2.way], next.outcome));
      end else if (pin !== '0) begin
        fail($sformatf("pin %p without a kept W line", pin));
      end
      if (enter !== retire) fail($sformatf("table entry %b, expected %b", enter, retire));
      if (refused !== (!c2.lost && !known && !room)) fail($sformatf("refused %b", refused));
      if (fatal !== (c2.lost && (dirty || kept))) fail($sformatf("fatal %b", fatal));
      if ((retire || c2.lost) && !invalid) begin
        if (!update.valid || update.set != c2.set || update.way != c2.way || update.tag_write ||
            !update.state_write || update.state != MesiI || update.read_clear != '1 ||
            update.write_clear != '1 || update.read_set != '0 || update.write_set != '0 ||
            update.touch)
          fail($sformatf("invalidation of set %0h way %0d: %p", c2.set, c2.way, update));
      end else if (update !== '0) begin
        fail("state update without a retire");
      end
      if (retire && dirty) begin
        if (!access.valid || access.write || access.banks != '1 ||
            access.set_low != c2.set[1:0] || access.row != row_of(c2.set, c2.way))
          fail($sformatf("line read of set %0h way %0d: %p", c2.set, c2.way, access));
      end else if (access !== '0) begin
        fail("macro access without a write-back");
      end
      next.push = retire && dirty;
      for (int thread = 0; thread < Threads; thread++) begin
        next.aborts[thread] = (retire || c2.lost) && abortable[thread] &&
            (probe.read[thread] || probe.write[thread]);
        next.epochs[thread] = tx_state[thread].epoch;
      end
      c3 = next;
    end else begin
      if (update !== '0 || access !== '0 || enter !== 1'b0 || refused !== 1'b0 || fatal !== 1'b0 ||
          pin !== '0)
        fail("C2 outputs without an operation");
    end
  endtask

  // C3 outputs, seen after the edge that ends C2
  task automatic check_late(late_t late, logic [LineWidth-1:0] data,
                            logic [WordsPerLine-1:0] poison);
    if (!late.valid || late.lost) begin
      if (done !== '0 || push_valid !== 1'b0) fail("C3 outputs without an operation");
      return;
    end
    if (!done.valid || int'(done.entry) != late.entry || done.outcome != late.outcome)
      fail($sformatf("outcome %p, expected entry %0d outcome %0d", done, late.entry,
                     late.outcome));
    if (push_valid !== late.push) fail($sformatf("push %b, expected %b", push_valid, late.push));
    if (late.push) begin
      if (push.write_clean || push.line != late.line)
        fail($sformatf("WriteBack of %h, expected %h", push.line, late.line));
      if (push.data != data) fail("WriteBack data differ from the corrected line");
      if (push.poison != poison)
        fail($sformatf("WriteBack poison %b, expected %b", push.poison, poison));
    end
  endtask

  task automatic check_aborts(late_t late);
    for (int thread = 0; thread < Threads; thread++) begin
      if (late.valid && late.aborts[thread]) begin
        aborts_sent++;
        if (!abort[thread].valid || abort[thread].cause != CauseError ||
            abort[thread].line != late.abort_line || abort[thread].epoch != late.epochs[thread])
          fail($sformatf("abort of thread %0d: %p, expected line %h", thread, abort[thread],
                         late.abort_line));
      end else if (abort[thread].valid) begin
        fail($sformatf("abort of thread %0d without a holder", thread));
      end
    end
  endtask

  initial begin
    logic [LineWidth-1:0] line_data;
    logic [WordsPerLine-1:0] line_poison;
    logic [LineWidth-1:0] late_data;
    logic [WordsPerLine-1:0] late_poison;
    errors = 0;
    passed = 0;
    failed = 0;
    make_columns();
    op = '0;
    op_entry = '0;
    grant = 1'b0;
    tags = '0;
    tags_lost = '0;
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

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      // C3 of the operation whose C2 was the last cycle, on the macro outputs of that C2
      check_late(late, late_data, late_poison);
      check_aborts(late);

      // the queue's op, kept while it waits and replaced after its grant; a data op goes to
      // the data scrub
      if (!op.valid || grant || op.kind != ScrubRetire) begin
        op = '0;
        if (chance(50)) begin
          op.valid = 1'b1;
          op.kind = chance(85) ? ScrubRetire : ScrubData;
          op.set = set_t'($urandom);
          op.way = way_t'($urandom);
          op.line_known = 1'b1;
          op.line = line_addr_t'({$urandom, $urandom});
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
        tx_state[thread].draining = !tx_state[thread].active && chance(30);
        tx_state[thread].epoch = epoch_t'($urandom);
        committing[thread] = tx_state[thread].active && chance(10);
      end
      for (int way = 0; way < Ways; way++) begin
        tags[way] = tag_t'({$urandom, $urandom});
        tags_lost[way] = chance(8);
      end
      // the table answers for the way from C1 and keeps its answer through C2
      if (!c2.valid) begin
        room = chance(80);
        known = chance(8);
      end
      others_busy = chance(30);
      lost_in = '0;
      if (chance(3)) begin
        lost_in.valid = 1'b1;
        lost_in.kind = ScrubTag;
        lost_in.set = set_t'($urandom);
        lost_in.way = way_t'($urandom);
        lost_in.line_known = 1'b1;
        lost_in.line = line_addr_t'({$urandom, $urandom});
      end
      random_way_state();
      random_line(c2.valid ? c2.set : set_t'($urandom), line_data, line_poison);
      #1;
      grant = request.valid && chance(60);
      #1;
      check_cycle();

      // the line read in this cycle's C2 stays on the macro outputs into C3
      @(posedge clk);
      last_free = 0;
      for (int entry = 0; entry < WbEntries; entry++) last_free += !wb_busy[entry];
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
    end

    $display(
        "covered: retired dirty %0d, clean %0d, invalid %0d, demoted room %0d, demoted tag %0d, again %0d, already %0d, aborts %0d, lost words %0d, corrected words %0d, write-back waits %0d",
        retired_dirty, retired_clean, retired_invalid, demoted_room, demoted_tag, again,
        already, aborts_sent, lost_words, corrected_words, wb_waits);
    $display("covered: lost ways %0d, fatal %0d, room flag changes %0d", lost_ways, fatal_seen,
             room_changes);
    $display(
        "covered kept entry: retired %0d, table full %0d, uncorrectable control tag retired with holders %0d, demoted %0d, demoted for a draining W line %0d",
        kept_retired, kept_full, kept_tag_lost_retired, kept_tag_lost_demoted, kept_lost_demoted);
    $display("covered pins: given %0d, table full %0d, entry freed %0d, none for a data retire %0d, none for a lost tag %0d",
             pins_given, pins_table_full, pins_freed, pins_withheld_data, pins_withheld_lost);
    if (kept_retired == 0 || kept_full == 0 || kept_tag_lost_retired == 0 ||
        kept_tag_lost_demoted == 0 || kept_lost_demoted == 0 || room_changes == 0 || pins_given == 0 ||
        pins_table_full == 0 || pins_freed == 0 || pins_withheld_data == 0 || pins_withheld_lost == 0) begin
      $display("FAIL coverage: a pass of the kept entry or a room change was not reached");
      failed++;
    end else begin
      passed++;
    end
    if (errors == 0) passed++;
    else failed++;
    if (retired_dirty == 0 || retired_clean == 0 || retired_invalid == 0 || demoted_room == 0 ||
        demoted_tag == 0 || again == 0 || already == 0 || aborts_sent == 0 || lost_words == 0 ||
        corrected_words == 0 || wb_waits == 0 || lost_ways == 0 || fatal_seen == 0) begin
      $display("FAIL coverage: a case was not reached");
      failed++;
    end else begin
      passed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

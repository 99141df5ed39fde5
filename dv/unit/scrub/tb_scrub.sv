module tb_scrub;
  import ewh_pkg::*;

  localparam int unsigned NumThreads = Threads;
  localparam int unsigned WatchCycles = 6;

  // codeword bits of a planted single and double flip of word 0
  localparam int unsigned SingleBit = 9;
  localparam int unsigned FirstBit = 3;
  localparam int unsigned SecondBit = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // stimulus
  scrub_op_t op;
  logic op_lost;
  logic [ScrubEntryWidth-1:0] op_entry;
  logic grant_enable;
  lookup_result_t way_state;
  state_update_t install;
  tx_state_t [NumThreads-1:0] tx_state;
  logic [NumThreads-1:0] committing;
  logic [Macros-1:0][ChunkWidth-1:0] macro_rdata;
  chunk_meta_t [Macros-1:0] macro_rmeta;

  // design outputs
  logic take;
  scrub_done_t done;
  ctrl_req_t ctrl_req;
  set_t probe_set;
  way_t probe_way;
  lookup_result_t probe;
  state_update_t update;
  line_access_t access;
  abort_req_t [NumThreads-1:0] abort;

  // the op's row, kept past its grant for the probe and the checks
  set_t op_set_q;
  way_t op_way_q;
  logic [1:0] op_chunk_q;

  always_ff @(posedge clk) begin
    if (take) begin
      op_set_q   <= op.set;
      op_way_q   <= op.way;
      op_chunk_q <= op.chunk;
    end
  end

  // the way's state flops answer the probe of the scrubbed set and way only
  always_comb begin
    probe = '0;
    if (probe_set == op_set_q && probe_way == op_way_q) begin
      probe = way_state;
    end
  end

  ewh_scrub u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .op_i(op),
      .op_lost_i(op_lost),
      .op_entry_i(op_entry),
      .take_o(take),
      .done_o(done),
      .ctrl_req_o(ctrl_req),
      .ctrl_gnt_i(ctrl_req.valid && grant_enable),
      .probe_set_o(probe_set),
      .probe_way_o(probe_way),
      .probe_i(probe),
      .install_i(install),
      .tx_state_i(tx_state),
      .committing_i(committing),
      .ctrl_update_o(update),
      .access_o(access),
      .macro_rdata_i(macro_rdata),
      .macro_rmeta_i(macro_rmeta),
      .abort_o(abort)
  );

  int unsigned errors;
  int unsigned passed;
  int unsigned failed;

  task automatic fail(string message);
    errors++;
    if (errors <= 30) begin
      $display("ERROR at %0t: %s", $time, message);
    end
  endtask

  // one scrub pass as the table of scrub outcomes gives it
  typedef enum int {
    DataClean,
    DataSingle,
    DataDouble
  } data_e;

  typedef struct {
    mesi_e                 state;
    logic [NumThreads-1:0] read;
    logic [NumThreads-1:0] write;
    logic [NumThreads-1:0] active;
    logic [NumThreads-1:0] draining;
    logic [NumThreads-1:0] committing;
    bit                    lost;
    bit                    cancel;
    data_e                 data;
  } case_t;

  typedef struct {
    bit                    invalidate;
    bit                    read_row;
    bit                    write_row;
    logic [NumThreads-1:0] aborts;
    scrub_outcome_e        outcome;
  } expect_t;

  function automatic expect_t reference(case_t item);
    expect_t result;
    bit active_write;
    bit clean;
    result.invalidate = 1'b0;
    result.read_row = 1'b0;
    result.write_row = 1'b0;
    result.aborts = '0;
    result.outcome = ScrubFree;
    if (item.cancel || item.state == MesiI) return result;
    active_write = (item.write & item.active) != '0;
    clean = !active_write && item.write == '0 && item.state inside {MesiS, MesiE};
    if (item.lost && clean) begin
      result.invalidate = 1'b1;
      // a thread at its commit point counts as committed
      result.aborts = item.read & item.active & ~item.committing;
      return result;
    end
    if (item.lost && active_write) return result;
    result.read_row = 1'b1;
    if (item.data == DataSingle) begin
      result.write_row = 1'b1;
    end else if (item.data == DataDouble) begin
      // a word lost since the report: a clean line goes round again, a kept line is poisoned
      if (clean) begin
        result.outcome = ScrubAgain;
      end else if (!active_write) begin
        result.write_row = 1'b1;
      end
    end
    return result;
  endfunction

  // The written codeword: a single flip is corrected back to zero, and a lost word goes back
  // with its data bits as read, poisoned, under the check bits of the code's columns.
  function automatic logic [DataCodeWidth-1:0] written(data_e data);
    data_columns_t columns;
    logic [DataCodeWidth-1:0] code;
    code = '0;
    if (data == DataDouble) begin
      columns = data_code_columns();
      code[FirstBit] = 1'b1;
      code[SecondBit] = 1'b1;
      code[WordWidth] = 1'b1;
      for (int bit_index = 0; bit_index < DataPayloadWidth; bit_index++) begin
        if (code[bit_index]) begin
          code[DataCodeWidth-1:DataPayloadWidth] ^= columns[bit_index];
        end
      end
    end
    return code;
  endfunction

  // word 0 of every row holds zero, whose code is zero, with the planted flips
  function automatic logic [DataCodeWidth-1:0] planted(data_e data);
    logic [DataCodeWidth-1:0] code;
    code = '0;
    if (data == DataSingle) begin
      code[SingleBit] = 1'b1;
    end else if (data == DataDouble) begin
      code[FirstBit]  = 1'b1;
      code[SecondBit] = 1'b1;
    end
    return code;
  endfunction

  int unsigned cases_run;
  int unsigned drops_with_holders;
  int unsigned holders_aborted;
  int unsigned second_passes;

  task automatic run_case(case_t item, string name);
    expect_t want;
    logic [DataCodeWidth-1:0] code;
    line_addr_t line;
    int updates;
    int reads;
    int writes;
    int dones;
    logic [NumThreads-1:0] aborted;
    bit wrong_write;
    int unsigned errors_before;

    errors_before = errors;
    want = reference(item);
    line = line_addr_t'({$urandom, $urandom});
    code = planted(item.data);

    @(negedge clk);
    op = '0;
    op.valid = 1'b1;
    op.kind = ScrubData;
    op.set = set_t'($urandom);
    op.way = way_t'($urandom);
    op.chunk = 2'($urandom);
    op.line_known = 1'b1;
    op.line = line;
    op_lost = item.lost;
    op_entry = ScrubEntryWidth'($urandom_range(ScrubDataEntries - 1));
    way_state = '0;
    way_state.state = item.state;
    way_state.read = item.read;
    way_state.write = item.write;
    committing = item.committing;
    for (int thread = 0; thread < NumThreads; thread++) begin
      tx_state[thread] = '0;
      tx_state[thread].active = item.active[thread];
      tx_state[thread].draining = item.draining[thread];
      tx_state[thread].epoch = epoch_t'($urandom);
      tx_state[thread].depth = item.active[thread] ? 1 : 0;
    end
    for (int macro = 0; macro < Macros; macro++) begin
      macro_rdata[macro] = '0;
      macro_rmeta[macro] = '0;
      macro_rdata[macro][WordWidth-1:0] = code[WordWidth-1:0];
      macro_rmeta[macro][0].poison = code[WordWidth];
      macro_rmeta[macro][0].check = code[DataCodeWidth-1:WordWidth+1];
    end
    install = '0;
    if (item.cancel) begin
      install.valid = 1'b1;
      install.set = op.set;
      install.way = op.way;
      install.tag_write = 1'b1;
      install.state_write = 1'b1;
      install.state = MesiE;
    end
    grant_enable = 1'b1;
    #1;
    if (!ctrl_req.valid || !take) fail($sformatf("%s: the idle scrub did not take its op", name));

    updates = 0;
    reads = 0;
    writes = 0;
    dones = 0;
    aborted = '0;
    wrong_write = 0;
    @(negedge clk);
    op = '0;
    install = '0;
    repeat (WatchCycles) begin
      if (update.valid) begin
        updates++;
        if (update.set != op_set_q || update.way != op_way_q || !update.state_write ||
            update.state != MesiI || update.tag_write || update.read_set != '0 ||
            update.write_set != '0) begin
          fail($sformatf("%s: state write other than the invalidation of the way", name));
        end
        if ((update.read_clear & ~item.read) != '0) begin
          fail($sformatf("%s: R cleared for a thread without R", name));
        end
      end
      if (access.valid && !access.write) reads++;
      if (access.valid && access.write) begin
        writes++;
        if ({access.meta[op_chunk_q][0].check, access.meta[op_chunk_q][0].poison,
             access.data[op_chunk_q][WordWidth-1:0]} != written(item.data) ||
            access.data[op_chunk_q][ChunkWidth-1:WordWidth] != '0 ||
            access.meta[op_chunk_q][1] != '0 || access.banks != 4'(1) << op_chunk_q) begin
          wrong_write = 1;
        end
      end
      for (int thread = 0; thread < NumThreads; thread++) begin
        if (abort[thread].valid) begin
          aborted[thread] = 1'b1;
          if (abort[thread].cause != CauseError || abort[thread].line != line ||
              abort[thread].epoch != tx_state[thread].epoch || abort[thread].winner_tx) begin
            fail($sformatf("%s: thread %0d abort cause %0d line %h epoch %0d", name, thread,
                           abort[thread].cause, abort[thread].line, abort[thread].epoch));
          end
        end
      end
      if (done.valid) begin
        dones++;
        if (done.outcome != want.outcome) begin
          fail($sformatf("%s: outcome %s, expected %s", name, done.outcome.name(),
                         want.outcome.name()));
        end
      end
      @(negedge clk);
    end

    if (updates != int'(want.invalidate)) begin
      fail($sformatf("%s: %0d state writes, expected %0d", name, updates, want.invalidate));
    end
    if (reads != int'(want.read_row)) begin
      fail($sformatf("%s: %0d row reads, expected %0d", name, reads, want.read_row));
    end
    if (writes != int'(want.write_row)) begin
      fail($sformatf("%s: %0d row writes, expected %0d", name, writes, want.write_row));
    end
    if (wrong_write) begin
      fail($sformatf("%s: row written with another value or bank", name));
    end
    if (aborted != want.aborts) begin
      fail($sformatf("%s: aborted threads %b, expected %b", name, aborted, want.aborts));
    end
    if (dones != 1) fail($sformatf("%s: %0d pass ends, expected one", name, dones));

    cases_run++;
    if (want.invalidate && want.aborts != '0) drops_with_holders++;
    holders_aborted += $countones(aborted);
    if (errors != errors_before) $display("  case %s failed", name);
  endtask

  task automatic finish_group(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s: %0d errors", name, errors - errors_before);
      failed++;
    end
  endtask

  function automatic case_t item_of(mesi_e state, logic [NumThreads-1:0] read,
                                    logic [NumThreads-1:0] write,
                                    logic [NumThreads-1:0] active,
                                    logic [NumThreads-1:0] draining, bit lost, bit cancel,
                                    data_e data);
    case_t item;
    item.state = state;
    item.read = read;
    item.write = write;
    item.active = active;
    item.draining = draining;
    item.lost = lost;
    item.cancel = cancel;
    item.data = data;
    item.committing = '0;
    return item;
  endfunction

  initial begin
    int unsigned errors_before;
    case_t item;

    errors = 0;
    passed = 0;
    failed = 0;
    op = '0;
    op_lost = 1'b0;
    op_entry = '0;
    grant_enable = 1'b0;
    way_state = '0;
    install = '0;
    tx_state = '0;
    committing = '0;
    macro_rdata = '0;
    macro_rmeta = '0;

    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // a known lost word of a clean line with R of active transactions
    errors_before = errors;
    run_case(item_of(MesiS, 2'b11, 2'b00, 2'b11, 2'b00, 1, 0, DataDouble), "S, both R");
    run_case(item_of(MesiE, 2'b01, 2'b00, 2'b11, 2'b00, 1, 0, DataDouble), "E, R of thread 0");
    run_case(item_of(MesiS, 2'b10, 2'b00, 2'b10, 2'b01, 1, 0, DataDouble), "S, R of thread 1");
    run_case(item_of(MesiS, 2'b11, 2'b00, 2'b01, 2'b00, 1, 0, DataDouble),
             "S, R of an inactive thread");
    run_case(item_of(MesiS, 2'b00, 2'b00, 2'b11, 2'b00, 1, 0, DataDouble), "S, no R");
    run_case(item_of(MesiE, 2'b11, 2'b00, 2'b11, 2'b00, 1, 1, DataDouble),
             "E, both R, cancelled by an install");
    item = item_of(MesiS, 2'b11, 2'b00, 2'b11, 2'b00, 1, 0, DataDouble);
    item.committing = 2'b10;
    run_case(item, "S, both R, thread 1 at its commit point");
    finish_group("clean line with a known lost word", errors_before);

    // lines that are not clean keep their holders
    errors_before = errors;
    run_case(item_of(MesiM, 2'b11, 2'b00, 2'b11, 2'b00, 1, 0, DataDouble), "M, both R");
    run_case(item_of(MesiM, 2'b01, 2'b10, 2'b11, 2'b00, 1, 0, DataDouble), "M, W active");
    run_case(item_of(MesiE, 2'b01, 2'b10, 2'b11, 2'b00, 1, 0, DataDouble), "E, W active");
    run_case(item_of(MesiE, 2'b01, 2'b10, 2'b01, 2'b10, 1, 0, DataDouble), "E, W draining");
    run_case(item_of(MesiI, 2'b11, 2'b00, 2'b11, 2'b00, 1, 0, DataDouble), "invalid");
    finish_group("lines kept or left to their transaction", errors_before);

    // correctable rows and a word lost since its report, then the second pass
    errors_before = errors;
    run_case(item_of(MesiS, 2'b11, 2'b00, 2'b11, 2'b00, 0, 0, DataSingle), "S, both R, single");
    run_case(item_of(MesiS, 2'b11, 2'b00, 2'b11, 2'b00, 0, 0, DataClean), "S, both R, clean");
    run_case(item_of(MesiS, 2'b11, 2'b00, 2'b11, 2'b00, 0, 0, DataDouble), "S, both R, new loss");
    second_passes++;
    run_case(item_of(MesiS, 2'b11, 2'b00, 2'b11, 2'b00, 1, 0, DataDouble), "S, second pass");
    finish_group("correctable rows and a second pass", errors_before);

    // every combination against the reference
    errors_before = errors;
    for (int state = 0; state < 4; state++) begin
      for (int read = 0; read < 4; read++) begin
        for (int write = 0; write < 4; write++) begin
          for (int active = 0; active < 4; active++) begin
            for (int lost = 0; lost < 2; lost++) begin
              for (int data = 0; data < 3; data++) begin
                // a W bit belongs to an active or a draining transaction, never both
                item = item_of(mesi_e'(state), 2'(read), 2'(write), 2'(active),
                               2'(write) & ~2'(active), bit'(lost), bit'($urandom_range(9) == 0),
                               data_e'(data));
                item.committing = 2'(active) & 2'($urandom_range(3));
                run_case(item, $sformatf("state %0d R %b W %b active %b lost %0d data %0d",
                                         state, item.read, item.write, item.active, lost, data));
              end
            end
          end
        end
      end
    end
    finish_group("every state, R, W, activity and data", errors_before);

    $display("covered: cases %0d, drops with holders %0d, holders aborted %0d, second passes %0d",
             cases_run, drops_with_holders, holders_aborted, second_passes);
    if (drops_with_holders == 0 || holders_aborted == 0 || second_passes == 0) begin
      $display("FAIL coverage: a case was not reached");
      failed++;
    end else begin
      passed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

// The tag array, the kept entry of the scrub queue and the tag scrub together, as ewh_l1d wires
// them. Check bits are flipped through the register-file backdoor, lookups find the errors, and
// the scrub must leave all three copies clean, reading the load ports' copies when the control
// copy is uncorrectable.
module tb_tag_scrub_array;
  import ewh_pkg::*;

  localparam int unsigned LoadPorts = 2;
  localparam int unsigned Ports = 3;
  localparam int unsigned CtrlPort = 2;
  localparam int unsigned Settle = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // bench side of the array: loads, the bench's own control lookups and installs
  logic [LoadPorts-1:0] load_lookup;
  set_t [LoadPorts-1:0] load_set;
  tag_t [LoadPorts-1:0] load_tag;
  lookup_result_t [LoadPorts-1:0] load_result;
  logic bench_lookup;
  set_t bench_set;
  tag_t ctrl_tag;
  lookup_result_t ctrl_result;
  state_update_t bench_update;
  ecc_report_t [Ports-1:0] report;

  // tag scrub
  scrub_op_t tag_op;
  logic take;
  logic done;
  scrub_op_t lost_op;
  ctrl_req_t req;
  logic scrub_lookup;
  set_t scrub_set;
  logic quiet;
  state_update_t scrub_update;
  logic [LoadPorts-1:0] block;
  logic [LoadPorts-1:0] steal;
  set_t steal_set;
  way_t scrub_way;
  tag_t [Ports-1:0] scrub_tag;
  logic [Ports-1:0] scrub_lost;
  logic [Ports-1:0] scrub_present;

  ewh_tag_array u_array (
      .clk_i(clk),
      .rst_ni(rst_n),
      .load_lookup_i(load_lookup),
      .load_set_i(load_set),
      .load_tag_i(load_tag),
      .load_result_o(load_result),
      .load_read_set_i('0),
      .load_thread_i('0),
      .load_touch_i('0),
      .ctrl_lookup_i(bench_lookup | scrub_lookup),
      .ctrl_set_i(bench_set | scrub_set),
      .ctrl_tag_i(ctrl_tag),
      .ctrl_result_o(ctrl_result),
      .ctrl_tags_o(),
      .ctrl_tags_lost_o(),
      .pin_i('0),
      .victim_thread_i('0),
      .victim_mask_i('1),
      .retired_i('0),
      .victim_o(),
      .candidate_write_o(),
      .ctrl_update_i(bench_update | scrub_update),
      .probe_set_i('0),
      .probe_way_i('0),
      .probe_o(),
      .scrub_steal_i(steal),
      .scrub_set_i(steal_set),
      .scrub_quiet_i(quiet),
      .scrub_way_i(scrub_way),
      .scrub_tag_o(scrub_tag),
      .scrub_lost_o(scrub_lost),
      .scrub_present_o(scrub_present),
      .commit_i('0),
      .abort_i('0),
      .release_i('0),
      .inject_i('0),
      .inject_done_o(),
      .report_o(report)
  );

  ewh_scrub_queue #(
      .Sources(ScrubSources)
  ) u_queue (
      .clk_i(clk),
      .rst_ni(rst_n),
      .report_i('0),
      .install_i(bench_update),
      .retire_room_i(1'b0),
      .op_o(),
      .op_lost_o(),
      .op_entry_o(),
      .op_busy_o(),
      .take_i(1'b0),
      .done_i('0),
      .tag_report_i(report),
      .tag_o(tag_op),
      .tag_take_i(take),
      .tag_done_i(done),
      .tag_lost_i(lost_op.valid)
  );

  // the scrub is the only agent that asks, so it is granted at once
  ewh_tag_scrub u_scrub (
      .clk_i(clk),
      .rst_ni(rst_n),
      .op_i(tag_op),
      .take_o(take),
      .done_o(done),
      .lost_o(lost_op),
      .ctrl_req_o(req),
      .ctrl_gnt_i(req.valid && !bench_lookup),
      .ctrl_lookup_o(scrub_lookup),
      .ctrl_set_o(scrub_set),
      .ctrl_quiet_o(quiet),
      .ctrl_update_o(scrub_update),
      .load_block_o(block),
      .steal_o(steal),
      .steal_set_o(steal_set),
      .way_o(scrub_way),
      .tag_i(scrub_tag),
      .lost_i(scrub_lost),
      .present_i(scrub_present),
      .install_i(bench_update)
  );

  int unsigned errors;
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;

  // what the scrub did, counted by the monitor below
  int unsigned writes;
  tag_t written_tag;
  int unsigned blocks[LoadPorts];
  int unsigned steals[LoadPorts];
  int unsigned losts;
  int unsigned dones;

  task automatic fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (scrub_update.valid) begin
        writes++;
        written_tag = scrub_update.tag;
      end
      for (int port = 0; port < LoadPorts; port++) begin
        if (block[port]) blocks[port]++;
        if (steal[port]) steals[port]++;
        // the bench never looks up on a port in the cycle after its ready was low
        if (steal[port] && load_lookup[port]) fail("a load lookup met the scrub's lookup");
      end
      if (lost_op.valid) losts++;
      if (done) dones++;
    end
  end

  function automatic int check_bit(way_t way, int index);
    return int'(way) * int'(TagCheckWidth) + index;
  endfunction

  // flips a check bit of one way in one copy; the constant paths follow the generate names
  task automatic flip_check(int copy, set_t set, way_t way, int index);
    case (copy)
      0: u_array.g_check_copy[0].u_checks.g_model.backdoor_flip(set, 6'(check_bit(way, index)));
      1: u_array.g_check_copy[1].u_checks.g_model.backdoor_flip(set, 6'(check_bit(way, index)));
      default:
      u_array.g_check_copy[2].u_checks.g_model.backdoor_flip(set, 6'(check_bit(way, index)));
    endcase
  endtask

  task automatic idle(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // A fill's install is a control-port C2 like the scrub's passes, so it never lands in the C2
  // cycle of a scrub pass.
  task automatic install(set_t set, way_t way, tag_t tag);
    @(negedge clk);
    while (u_scrub.c2_q.valid) @(negedge clk);
    bench_update = '0;
    bench_update.valid = 1'b1;
    bench_update.set = set;
    bench_update.way = way;
    bench_update.tag_write = 1'b1;
    bench_update.tag = tag;
    bench_update.state_write = 1'b1;
    bench_update.state = MesiE;
    bench_update.read_clear = '1;
    bench_update.write_clear = '1;
    @(negedge clk);
    bench_update = '0;
  endtask

  // One lookup on a port, the result taken in its C2. A load port is looked up only in a cycle
  // after one in which the scrub did not hold its ready low, as the scheduler would.
  task automatic lookup(int port, set_t set, tag_t tag, output lookup_result_t result);
    @(negedge clk);
    if (port < int'(LoadPorts)) begin
      while (steal[port]) @(negedge clk);
      load_lookup[port] = 1'b1;
      load_set[port] = set;
    end else begin
      while (req.valid) @(negedge clk);
      bench_lookup = 1'b1;
      bench_set = set;
    end
    @(negedge clk);
    load_lookup = '0;
    load_set = '0;
    bench_lookup = 1'b0;
    bench_set = '0;
    if (port < int'(LoadPorts)) load_tag[port] = tag;
    else ctrl_tag = tag;
    #1;
    result = (port < int'(LoadPorts)) ? load_result[port] : ctrl_result;
    @(negedge clk);
    load_tag = '0;
    ctrl_tag = '0;
  endtask

  task automatic expect_clean(string name, set_t set, way_t way, tag_t tag);
    lookup_result_t result;
    for (int port = 0; port < int'(Ports); port++) begin
      lookup(port, set, tag, result);
      if (!result.hit || result.way != way || result.tag_error) begin
        fail($sformatf("%s: copy %0d hit %0d way %0d tag error %0d after the scrub", name, port,
                       result.hit, result.way, result.tag_error));
      end
    end
  endtask

  task automatic clear_counts();
    writes = 0;
    losts = 0;
    dones = 0;
    for (int port = 0; port < LoadPorts; port++) begin
      blocks[port] = 0;
      steals[port] = 0;
    end
  endtask

  // Copies whose check bits get two flips (uncorrectable) or one, the port whose lookup finds
  // the error, and the reads the scrub must make.
  task automatic run_case(string name, bit [Ports-1:0] doubled, bit [Ports-1:0] single,
                          int finder);
    int unsigned errors_before;
    set_t set;
    way_t way;
    tag_t tag;
    lookup_result_t result;
    int first_good;
    errors_before = errors;
    set = set_t'($urandom_range(0, 127));
    way = way_t'($urandom_range(0, 7));
    tag = tag_t'({$urandom, $urandom});
    install(set, way, tag);
    idle(2);
    for (int copy = 0; copy < int'(Ports); copy++) begin
      if (doubled[copy]) begin
        flip_check(copy, set, way, 1);
        flip_check(copy, set, way, 5);
      end else if (single[copy]) begin
        flip_check(copy, set, way, copy + 2);
      end
    end
    clear_counts();
    lookup(finder, set, tag, result);
    if (!result.tag_error) fail($sformatf("%s: the finding lookup saw no tag error", name));
    idle(Settle);

    first_good = -1;
    for (int step = 0; step < int'(Ports); step++) begin
      int copy;
      copy = (step == 0) ? CtrlPort : step - 1;
      if (first_good < 0 && !doubled[copy]) first_good = copy;
    end
    if (dones != 1) fail($sformatf("%s: %0d scrubs ended", name, dones));
    if (blocks[0] != ((doubled[CtrlPort]) ? 1 : 0) || steals[0] != blocks[0]) begin
      fail($sformatf("%s: port 0 blocked %0d times, read %0d times", name, blocks[0], steals[0]));
    end
    if (blocks[1] != ((doubled[CtrlPort] && doubled[0]) ? 1 : 0) || steals[1] != blocks[1]) begin
      fail($sformatf("%s: port 1 blocked %0d times, read %0d times", name, blocks[1], steals[1]));
    end
    if (first_good < 0) begin
      if (writes != 0 || losts != 1) begin
        fail($sformatf("%s: all copies lost, %0d writes and %0d lost pulses", name, writes,
                       losts));
      end
      install(set, way, tag);
      idle(2);
    end else begin
      if (writes != 1 || written_tag != tag || losts != 0) begin
        fail($sformatf("%s: %0d writes of tag %h, expected one of %h", name, writes, written_tag,
                       tag));
      end
    end
    idle(2);
    expect_clean(name, set, way, tag);
    idle(4);
    if (tag_op.valid) fail($sformatf("%s: a scrub was queued by the clean lookups", name));
    if (errors == errors_before) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // An install of a new tag into the way at each offset from the finding lookup: the way ends
  // with the new tag in all three copies, whatever the scrub did.
  task automatic run_install(int offset);
    int unsigned errors_before;
    set_t set;
    way_t way;
    tag_t tag;
    tag_t new_tag;
    lookup_result_t result;
    errors_before = errors;
    set = set_t'($urandom_range(0, 127));
    way = way_t'($urandom_range(0, 7));
    tag = tag_t'({$urandom, $urandom});
    new_tag = tag ^ tag_t'(1);
    install(set, way, tag);
    idle(2);
    flip_check(0, set, way, 3);
    clear_counts();
    fork
      lookup(0, set, tag, result);
      begin
        idle(offset);
        install(set, way, new_tag);
      end
    join
    idle(Settle);
    if (writes > 0 && written_tag != tag) fail("the scrub wrote another tag");
    expect_clean($sformatf("install at %0d", offset), set, way, new_tag);
    lookup(CtrlPort, set, tag, result);
    if (result.hit) fail($sformatf("install at %0d: the old tag still hits", offset));
    if (errors == errors_before) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL install at %0d", offset);
    end
  endtask

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    load_lookup = '0;
    load_set = '0;
    load_tag = '0;
    bench_lookup = 1'b0;
    bench_set = '0;
    ctrl_tag = '0;
    bench_update = '0;
    clear_counts();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    idle(2);

    for (int round = 0; round < 4; round++) begin
      run_case("single flip in copy 0, found by port 0", 3'b000, 3'b001, 0);
      run_case("single flip in copy 1, found by port 1", 3'b000, 3'b010, 1);
      run_case("single flip in the control copy, found there", 3'b000, 3'b100, CtrlPort);
      run_case("control copy lost, found there", 3'b100, 3'b000, CtrlPort);
      run_case("control copy lost, copy 0 with one flip", 3'b100, 3'b001, 0);
      run_case("control copy and copy 0 lost", 3'b101, 3'b000, CtrlPort);
      run_case("control copy and copy 0 lost, copy 1 with one flip", 3'b101, 3'b010, 0);
      run_case("all three copies lost", 3'b111, 3'b000, 0);
    end
    for (int offset = 0; offset < 16; offset++) run_install(offset);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

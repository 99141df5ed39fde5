module tb_tag_scrub;
  import ewh_pkg::*;

  localparam int unsigned LoadPorts = 2;
  localparam int unsigned Ports = 3;
  localparam int unsigned CtrlCopy = 2;
  localparam int unsigned CaseCycles = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // stimulus
  scrub_op_t op;
  logic gnt;
  tag_t [Ports-1:0] tag;
  logic [Ports-1:0] lost;
  logic [Ports-1:0] present;
  state_update_t install;

  // design outputs
  logic take;
  logic done;
  logic busy;
  scrub_op_t lost_op;
  ctrl_req_t req;
  logic lookup;
  set_t lookup_set;
  logic quiet;
  state_update_t update;
  logic [LoadPorts-1:0] block;
  logic [LoadPorts-1:0] steal;
  set_t steal_set;
  way_t way;

  ewh_tag_scrub u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .op_i(op),
      .take_o(take),
      .done_o(done),
      .busy_o(busy),
      .lost_o(lost_op),
      .ctrl_req_o(req),
      .ctrl_gnt_i(gnt),
      .ctrl_lookup_o(lookup),
      .ctrl_set_o(lookup_set),
      .ctrl_quiet_o(quiet),
      .ctrl_update_o(update),
      .load_block_o(block),
      .steal_o(steal),
      .steal_set_o(steal_set),
      .way_o(way),
      .tag_i(tag),
      .lost_i(lost),
      .present_i(present),
      .install_i(install)
  );

  int unsigned errors;
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;

  task automatic fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // the way in the three copies: its tag, whether each copy is uncorrectable, and the state
  tag_t copy_tag[Ports];
  bit copy_lost[Ports];
  bit way_valid;
  bit way_valid_write;

  // copies read in the cycle before, so their C2 is now
  bit read_q[Ports];

  // One case. The read pass is granted at once, the write pass after write_delay cycles, and an
  // install of the way (or of another way of the set) lands at install_at, counted from the
  // read grant; -1 means none.
  task automatic run_case(string name, bit [Ports-1:0] lost_mask, bit valid, bit valid_at_write,
                          int write_delay, int install_at, bit install_other);
    int unsigned errors_before;
    set_t set;
    way_t target;
    line_addr_t line;
    int take_at;
    int read_c2;
    int write_grant;
    int write_at;
    int done_at;
    int lost_at;
    int first_good;
    int request_wait;
    bit write_granted;
    int blocks[LoadPorts];
    int steals[LoadPorts];
    bit busy_seen[CaseCycles];

    errors_before = errors;
    set = set_t'($urandom_range(0, 127));
    target = way_t'($urandom_range(0, 7));
    line = {tag_t'({$urandom, $urandom}), set};
    for (int copy = 0; copy < Ports; copy++) begin
      copy_lost[copy] = lost_mask[copy];
      copy_tag[copy] = tag_t'({$urandom, $urandom});
    end
    way_valid = valid;
    way_valid_write = valid_at_write;
    first_good = -1;
    for (int step = 0; step < Ports; step++) begin
      int copy;
      copy = (step == 0) ? CtrlCopy : step - 1;
      if (first_good < 0 && !lost_mask[copy]) first_good = copy;
    end

    take_at = -1;
    write_grant = -1;
    write_at = -1;
    done_at = -1;
    lost_at = -1;
    write_granted = 0;
    request_wait = 0;
    for (int port = 0; port < LoadPorts; port++) begin
      blocks[port] = -1;
      steals[port] = -1;
    end

    @(negedge clk);
    op = '0;
    op.valid = 1'b1;
    op.kind = ScrubTag;
    op.set = set;
    op.way = target;
    op.line_known = 1'b1;
    op.line = line;

    for (int step = 0; step < int'(CaseCycles); step++) begin
      int now;
      now = (take_at < 0) ? -1 : step - take_at;

      // the array's answer: the way's value from each copy in its C2, noise otherwise
      for (int copy = 0; copy < Ports; copy++) begin
        if (read_q[copy]) begin
          tag[copy] = copy_tag[copy];
          lost[copy] = copy_lost[copy];
          present[copy] = write_granted ? way_valid_write : way_valid;
        end else begin
          tag[copy] = tag_t'({$urandom, $urandom});
          lost[copy] = 1'($urandom);
          present[copy] = 1'($urandom);
        end
      end

      // an install in this cycle
      install = '0;
      if ((take_at >= 0 && now == install_at) || (take_at < 0 && install_at == 0)) begin
        install.valid = 1'b1;
        install.set = set;
        install.way = install_other ? target ^ way_t'(1) : target;
        install.tag_write = 1'b1;
        install.state_write = 1'b1;
        install.state = MesiE;
      end

      // grants: the read pass at once, the write pass after its delay
      gnt = 1'b0;
      #1;
      if (req.valid) begin
        if (!req.tag_port || req.macros_first != '0 || req.macros_second != '0) begin
          fail("the tag scrub asks for a macro or no tag port");
        end
        if (take_at < 0) begin
          gnt = 1'b1;
        end else begin
          if (request_wait == write_delay) gnt = 1'b1;
          request_wait++;
        end
      end
      #1;

      if (take !== (gnt && take_at < 0)) fail($sformatf("take %b", take));
      if ($isunknown(busy)) fail("busy unknown");
      busy_seen[step] = busy;
      if (gnt && take_at >= 0) begin
        write_grant = step - take_at;
        write_granted = 1;
      end
      if (update.valid) begin
        if (write_at >= 0) fail("second tag write");
        write_at = (take_at < 0) ? -100 : step - take_at;
        if (!update.tag_write || update.state_write || update.touch || update.set != set ||
            update.way != target || update.read_set != '0 || update.read_clear != '0 ||
            update.write_set != '0 || update.write_clear != '0) begin
          fail($sformatf("tag write %p", update));
        end
        if (first_good >= 0 && update.tag != copy_tag[first_good]) begin
          fail($sformatf("tag write %h, expected %h from copy %0d", update.tag,
                         copy_tag[first_good], first_good));
        end
      end
      if (lookup) begin
        if (lookup_set != set || !quiet) begin
          fail($sformatf("control lookup of set %0d quiet %b, expected set %0d", lookup_set, quiet,
                         set));
        end
      end else if (lookup_set != '0) begin
        fail("control set driven without a lookup");
      end
      for (int port = 0; port < LoadPorts; port++) begin
        if (block[port]) begin
          if (blocks[port] >= 0) fail($sformatf("port %0d blocked twice", port));
          blocks[port] = step - take_at;
        end
        if (steal[port]) begin
          if (steals[port] >= 0) fail($sformatf("port %0d stolen twice", port));
          steals[port] = step - take_at;
          if (steal_set != set) fail("stolen lookup of another set");
        end
      end
      if (steal != '0 && way != target) fail("way of the read is not the target");
      if (done) begin
        if (done_at >= 0) fail("second done");
        done_at = step - take_at;
      end
      if (lost_op.valid) begin
        lost_at = step - take_at;
        if (lost_op.set != set || lost_op.way != target || lost_op.line != line ||
            lost_op.kind != ScrubTag || !lost_op.line_known) begin
          fail($sformatf("lost way %p", lost_op));
        end
      end

      // the outputs of this cycle are taken before the edge, and the inputs change after it
      begin
        bit taken;
        bit next_read[Ports];
        taken = take;
        next_read[CtrlCopy] = lookup;
        for (int port = 0; port < LoadPorts; port++) next_read[port] = steal[port];
        @(posedge clk);
        cycle++;
        @(negedge clk);
        if (taken) begin
          take_at = step;
          op = '0;
        end
        for (int copy = 0; copy < Ports; copy++) read_q[copy] = next_read[copy];
      end
    end

    // The expected timeline, stepped through the cycles of the operation: the read pass, the
    // load-port copies in order while the copy read is uncorrectable, and the write pass. An
    // install of the way from the read grant to the write pass's C1 cancels the operation,
    // which then ends at its next decision.
    begin
      bit cancel;
      bit ended;
      int at;
      int copy;
      int exp_blocks[LoadPorts];
      int exp_steals[LoadPorts];
      int exp_grant;
      int exp_write;
      int exp_lost;
      int exp_done;
      for (int port = 0; port < LoadPorts; port++) begin
        exp_blocks[port] = -1;
        exp_steals[port] = -1;
      end
      read_c2 = 2;
      exp_grant = -1;
      exp_write = -1;
      exp_lost = -1;
      exp_done = -1;
      cancel = 0;
      ended = 0;
      for (at = 0; at < read_c2; at++) if (install_at == at && !install_other) cancel = 1;
      at = read_c2;
      copy = CtrlCopy;
      if (cancel || !valid) begin
        exp_done = at + 1;
        ended = 1;
      end
      if (install_at == at && !install_other) cancel = 1;
      while (!ended && copy_lost[copy]) begin
        int port;
        port = (copy == CtrlCopy) ? 0 : copy + 1;
        if (port >= int'(LoadPorts)) begin
          exp_lost = at + 1;
          exp_done = at + 1;
          ended = 1;
        end else begin
          exp_blocks[port] = at + 1;
          exp_steals[port] = at + 2;
          if (install_at == at + 1 && !install_other) cancel = 1;
          if (install_at == at + 2 && !install_other) cancel = 1;
          at = at + 3;
          copy = port;
          if (cancel || !valid) begin
            exp_done = at + 1;
            ended = 1;
          end
          if (install_at == at && !install_other) cancel = 1;
        end
      end
      if (!ended) begin
        exp_grant = at + 1 + write_delay;
        for (int cancel_at = at + 1; cancel_at <= exp_grant + 1; cancel_at++) begin
          if (install_at == cancel_at && !install_other) cancel = 1;
        end
        if (!cancel && valid_at_write) exp_write = exp_grant + 2;
        exp_done = exp_grant + 3;
      end
      if (take_at != 0) fail($sformatf("read pass taken in cycle %0d of the case", take_at));
      for (int port = 0; port < LoadPorts; port++) begin
        if (blocks[port] != exp_blocks[port] || steals[port] != exp_steals[port]) begin
          fail($sformatf("port %0d blocked in %0d and read in %0d, expected %0d and %0d", port,
                         blocks[port], steals[port], exp_blocks[port], exp_steals[port]));
        end
      end
      if (write_grant != exp_grant) begin
        fail($sformatf("write pass granted in %0d, expected %0d", write_grant, exp_grant));
      end
      if (write_at != exp_write) begin
        fail($sformatf("tag write in %0d, expected %0d (install %0d)", write_at, exp_write,
                       install_at));
      end
      if (lost_at != exp_lost) fail($sformatf("lost in %0d, expected %0d", lost_at, exp_lost));
      if (done_at != exp_done) fail($sformatf("done in %0d, expected %0d", done_at, exp_done));

      // busy from the cycle after the take to the cycle of the done or lost decision
      for (int step = 0; step < int'(CaseCycles); step++) begin
        bit expect_busy;
        expect_busy = step - take_at >= 1 && step - take_at < exp_done;
        if (busy_seen[step] != expect_busy) begin
          fail($sformatf("busy %b in %0d, expected %b (done in %0d)", busy_seen[step],
                         step - take_at, expect_busy, exp_done));
        end
      end
    end

    if (errors == errors_before) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    op = '0;
    gnt = 1'b0;
    tag = '0;
    lost = '0;
    present = '0;
    install = '0;
    for (int copy = 0; copy < Ports; copy++) read_q[copy] = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // every combination of lost copies, with and without a valid way
    for (int mask = 0; mask < 8; mask++) begin
      for (int delay = 0; delay < 3; delay++) begin
        run_case($sformatf("copies lost %b, write delay %0d", mask, delay), 3'(mask), 1, 1, delay,
                 -1, 0);
      end
      run_case($sformatf("copies lost %b, way invalid", mask), 3'(mask), 0, 0, 0, -1, 0);
      run_case($sformatf("copies lost %b, way invalid by the write", mask), 3'(mask), 1, 0, 1,
               -1, 0);
    end

    // an install of the way in every cycle of the operation, and of another way
    for (int mask = 0; mask < 8; mask++) begin
      for (int at = 0; at < 20; at++) begin
        run_case($sformatf("copies lost %b, install in %0d", mask, at), 3'(mask), 1, 1, 2, at, 0);
        run_case($sformatf("copies lost %b, other way installed in %0d", mask, at), 3'(mask), 1,
                 1, 2, at, 1);
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

module tb_tag_array_props;
  import ewh_pkg::*;

  localparam int unsigned LoadPorts = 2;
  localparam int unsigned NumWays = 8;
  localparam int unsigned HotSets = 2;

  typedef logic [Threads-1:0] threads_t;

  int unsigned cycles = 200000;
  int unsigned seed = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic           [LoadPorts-1:0] load_lookup;
  set_t           [LoadPorts-1:0] load_set;
  tag_t           [LoadPorts-1:0] load_tag;
  lookup_result_t [LoadPorts-1:0] load_result;
  logic           [LoadPorts-1:0] load_read_set;
  thread_t        [LoadPorts-1:0] load_thread;
  logic           [LoadPorts-1:0] load_touch;
  logic                           ctrl_lookup;
  set_t                           ctrl_set;
  tag_t                           ctrl_tag;
  lookup_result_t                 ctrl_result;
  thread_t                        victim_thread;
  logic           [  NumWays-1:0] victim_mask;
  victim_t                        victim;
  state_update_t                  ctrl_update;
  threads_t                       commit;
  threads_t                       abort;
  threads_t                       write_release;

  ewh_tag_array u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .load_lookup_i  (load_lookup),
      .load_set_i     (load_set),
      .load_tag_i     (load_tag),
      .load_result_o  (load_result),
      .load_read_set_i(load_read_set),
      .load_thread_i  (load_thread),
      .load_touch_i   (load_touch),
      .ctrl_lookup_i  (ctrl_lookup),
      .ctrl_set_i     (ctrl_set),
      .ctrl_tag_i     (ctrl_tag),
      .ctrl_result_o  (ctrl_result),
      .pin_i          ('0),
      .victim_thread_i(victim_thread),
      .victim_mask_i  (victim_mask),
      .victim_o       (victim),
      .ctrl_update_i  (ctrl_update),
      .commit_i       (commit),
      .abort_i        (abort),
      .release_i      (write_release),
      .inject_i       ('0)
  );

  // every line of the hot sets is followed
  function automatic set_t hot_set(int unsigned index);
    return set_t'(7 + 64 * index);
  endfunction

  for (genvar index = 0; index < HotSets; index++) begin : g_set
    localparam set_t Set = set_t'(7 + 64 * index);
    for (genvar way = 0; way < NumWays; way++) begin : g_way
      ewh_tag_array_props u_props (
          .clk_i        (clk),
          .rst_ni       (rst_n),
          .select_set_i (Set),
          .select_way_i (way_t'(way)),
          .line_state_i (u_dut.lines_q[Set][way].state),
          .line_read_i  (u_dut.lines_q[Set][way].read),
          .line_write_i (u_dut.lines_q[Set][way].write),
          .ctrl_update_i(ctrl_update),
          .commit_i     (commit),
          .abort_i      (abort),
          .release_i    (write_release)
      );
    end
  end

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic tag_t way_tag(way_t way);
    return tag_t'(32'h155 + 32'(way));
  endfunction

  // an update that keeps the agents' rules: one writer, W only on an owned line unless its
  // thread aborts in this cycle
  function automatic state_update_t legal_update(threads_t aborting);
    state_update_t update;
    mesi_e         state;
    threads_t      write;
    threads_t      write_after;
    mesi_e         state_after;
    update = '0;
    update.valid = 1'b1;
    update.set = hot_set($urandom % HotSets);
    update.way = way_t'($urandom);
    // each way keeps its own tag, so a set never holds one tag twice
    update.tag_write = 1'b1;
    update.tag = way_tag(update.way);
    update.state_write = chance(60);
    update.state = mesi_e'($urandom);
    update.read_set = threads_t'($urandom) & threads_t'($urandom);
    update.read_clear = threads_t'($urandom) & threads_t'($urandom);
    update.write_clear = threads_t'($urandom) & threads_t'($urandom);
    update.touch = chance(50);
    if (chance(40)) begin
      update.write_set = threads_t'(1) << ($urandom % Threads);
    end

    state = u_dut.lines_q[update.set][update.way].state;
    write = u_dut.lines_q[update.set][update.way].write;
    write_after = (write & ~update.write_clear) | update.write_set;
    if ($countones(write_after) > 1) begin
      update.write_set = '0;
      write_after = write & ~update.write_clear;
    end
    state_after = update.state_write ? update.state : state;
    if ((write_after & ~aborting) != '0 && (state_after != MesiE) && (state_after != MesiM)) begin
      if (chance(50)) begin
        update.state_write = 1'b1;
        update.state = chance(50) ? MesiE : MesiM;
      end else begin
        update.write_clear = update.write_clear | (write_after & ~aborting);
        update.write_set   = update.write_set & aborting;
      end
    end
    return update;
  endfunction

  int unsigned same_cycle_aborts;
  int unsigned aborts;
  int unsigned commits;
  int unsigned releases;
  int unsigned write_lines;

  task automatic drive();
    threads_t aborting;
    for (int port = 0; port < LoadPorts; port++) begin
      load_lookup[port] = chance(50);
      load_set[port] = hot_set($urandom % HotSets);
      load_tag[port] = way_tag(way_t'($urandom));
      load_read_set[port] = chance(60);
      load_thread[port] = thread_t'($urandom);
      load_touch[port] = chance(50);
    end
    ctrl_lookup = chance(50);
    ctrl_set = hot_set($urandom % HotSets);
    ctrl_tag = way_tag(way_t'($urandom));
    victim_thread = thread_t'($urandom);
    victim_mask = NumWays'($urandom);

    aborting = '0;
    commit = '0;
    write_release = '0;
    for (int thread = 0; thread < Threads; thread++) begin
      aborting[thread] = chance(4);
      commit[thread] = chance(3);
      write_release[thread] = chance(3);
    end
    abort = aborting;
    ctrl_update = chance(70) ? legal_update(aborting) : '0;

    // a load whose line is updated in its C2 replays and sets no R bit
    #1;
    for (int port = 0; port < LoadPorts; port++) begin
      if (ctrl_update.valid && (ctrl_update.set == u_dut.c2_set_q[port]) &&
          (ctrl_update.way == load_result[port].way)) begin
        load_read_set[port] = 1'b0;
      end
    end

    if (ctrl_update.valid && ((ctrl_update.write_set & aborting) != '0)) begin
      same_cycle_aborts++;
    end
    aborts += $countones(abort);
    commits += $countones(commit);
    releases += $countones(write_release);
  endtask

  task automatic idle();
    load_lookup = '0;
    load_set = '0;
    load_tag = '0;
    load_read_set = '0;
    load_thread = '0;
    load_touch = '0;
    ctrl_lookup = 1'b0;
    ctrl_set = '0;
    ctrl_tag = '0;
    victim_thread = '0;
    victim_mask = '0;
    ctrl_update = '0;
    commit = '0;
    abort = '0;
    write_release = '0;
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    idle();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      drive();
      for (int index = 0; index < HotSets; index++) begin
        for (int way = 0; way < NumWays; way++) begin
          if (u_dut.lines_q[hot_set(index)][way].write != '0) begin
            write_lines++;
          end
        end
      end
    end
    @(negedge clk);
    idle();
    @(negedge clk);

    $display(
        "tag_array: %0d cycles, %0d aborts, %0d with a W set in the abort cycle, %0d commits, %0d releases",
        cycles, aborts, same_cycle_aborts, commits, releases);
    if (same_cycle_aborts == 0 || commits == 0 || releases == 0 || write_lines == 0) begin
      $display("tag_array: stimulus missed a case");
      $fatal(1);
    end
    $finish;
  end

endmodule

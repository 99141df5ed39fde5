module tb_retire_table;
  import ewh_pkg::*;

  localparam int unsigned Entries = RetiredWays;
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned LifeCycles = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // stimulus
  set_t set;
  way_t way;
  logic enter;
  logic lookup;
  set_t lookup_set;

  // design outputs
  logic room;
  logic known;
  logic [Ways-1:0] retired;
  logic full;
  logic [CountWidth-1:0] count;
  retired_way_t [Entries-1:0] entries;

  ewh_retire_table u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .set_i(set),
      .way_i(way),
      .room_o(room),
      .known_o(known),
      .enter_i(enter),
      .lookup_i(lookup),
      .lookup_set_i(lookup_set),
      .retired_o(retired),
      .full_o(full),
      .count_o(count),
      .entries_o(entries)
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

  // Reference: the entries in the order they were made, and the victim view expected in the
  // cycle after a lookup.
  int model_set[$];
  int model_way[$];
  bit [Ways-1:0] expect_retired;
  bit expect_known;

  // coverage
  int unsigned entered;
  int unsigned refused_full;
  int unsigned refused_twice;
  int unsigned refused_last;
  int unsigned same_cycle_view;
  int unsigned lives_full;
  int unsigned sets_seven;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit [Ways-1:0] model_ways(int query_set);
    bit [Ways-1:0] ways;
    ways = '0;
    foreach (model_set[index]) begin
      if (model_set[index] == query_set) ways[model_way[index]] = 1'b1;
    end
    return ways;
  endfunction

  // room: a free entry, the way not yet in, and another way of its set left in service
  function automatic bit model_room(int query_set, int query_way, output int reason);
    bit [Ways-1:0] ways;
    ways = model_ways(query_set);
    reason = 0;
    if (model_set.size() == Entries) reason = 1;
    else if (ways[query_way]) reason = 2;
    else if ((ways | (Ways'(1) << query_way)) == '1) reason = 3;
    return reason == 0;
  endfunction

  task automatic check_outputs();
    if (count !== CountWidth'(model_set.size()))
      fail($sformatf("count %0d, expected %0d", count, model_set.size()));
    if (full !== (model_set.size() == Entries))
      fail($sformatf("full %0b with %0d entries", full, model_set.size()));
    for (int index = 0; index < Entries; index++) begin
      if (index < model_set.size()) begin
        if (entries[index].valid !== 1'b1 || int'(entries[index].set) != model_set[index] ||
            int'(entries[index].way) != model_way[index])
          fail($sformatf("entry %0d reads %0b/%0h/%0d, expected set %0h way %0d", index,
                         entries[index].valid, entries[index].set, entries[index].way,
                         model_set[index], model_way[index]));
      end else if (entries[index] !== '0) begin
        fail($sformatf("entry %0d reads %0h before it is filled", index, entries[index]));
      end
    end
    if (expect_known && retired !== expect_retired)
      fail($sformatf("retired ways %08b, expected %08b", retired, expect_retired));
  endtask

  // One life from reset. Sets are drawn from a pool of the given size, so that small pools
  // retire the ways of one set and large ones fill the table.
  task automatic run_life(int unsigned pool, int unsigned enter_chance);
    int reason;
    int base;
    rst_n = 1'b0;
    set = '0;
    way = '0;
    enter = 1'b0;
    lookup = 1'b0;
    lookup_set = '0;
    model_set.delete();
    model_way.delete();
    expect_known = 0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    base = $urandom % Sets;

    for (int cycle = 0; cycle < LifeCycles; cycle++) begin
      bit model_ok;
      @(negedge clk);
      check_outputs();

      set = set_t'((base + ($urandom % pool)) % Sets);
      way = way_t'($urandom % Ways);
      model_ok = model_room(int'(set), int'(way), reason);
      lookup = chance(70);
      lookup_set = chance(50) ? set : set_t'((base + ($urandom % pool)) % Sets);
      enter = model_ok && chance(enter_chance);
      #1;
      if (known !== model_ways(int'(set))[way])
        fail($sformatf("known %0b for set %0h way %0d", known, set, way));
      if (room !== model_ok)
        fail($sformatf("room %0b for set %0h way %0d, expected %0b (reason %0d)", room, set,
                       way, model_ok, reason));
      case (reason)
        1: refused_full++;
        2: refused_twice++;
        3: refused_last++;
        default: ;
      endcase

      @(posedge clk);
      if (enter) begin
        model_set.push_back(int'(set));
        model_way.push_back(int'(way));
        entered++;
        if (lookup && lookup_set == set) same_cycle_view++;
      end
      if (lookup) begin
        expect_retired = model_ways(int'(lookup_set));
        expect_known = 1;
      end
    end

    @(negedge clk);
    check_outputs();
    if (model_set.size() == Entries) lives_full++;
    for (int index = 0; index < Sets; index++) begin
      if ($countones(model_ways(index)) == Ways - 1) sets_seven++;
    end
  endtask

  task automatic settle(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
    end else begin
      $display("FAIL %s", name);
      failed++;
    end
  endtask

  initial begin
    int unsigned errors_before;
    errors = 0;
    passed = 0;
    failed = 0;
    set = '0;
    way = '0;
    enter = 1'b0;
    lookup = 1'b0;
    lookup_set = '0;

    repeat (3) @(posedge clk);
    @(negedge clk);
    if (count !== '0 || full !== 1'b0 || entries !== '0 || retired !== '0) begin
      $display("FAIL reset: the table is not empty");
      failed++;
    end else begin
      passed++;
    end

    errors_before = errors;
    for (int life = 0; life < 20; life++) run_life(1, 30);
    settle("one set", errors_before);

    errors_before = errors;
    for (int life = 0; life < 20; life++) run_life(2, 10);
    settle("two sets", errors_before);

    errors_before = errors;
    for (int life = 0; life < 20; life++) run_life(Sets, 5);
    settle("every set", errors_before);

    $display("covered: entered %0d, full %0d, twice %0d, last way %0d, same cycle %0d, full lives %0d, sets of seven %0d",
             entered, refused_full, refused_twice, refused_last, same_cycle_view, lives_full,
             sets_seven);
    if (entered == 0 || refused_full == 0 || refused_twice == 0 || refused_last == 0 ||
        same_cycle_view == 0 || lives_full == 0 || sets_seven == 0) begin
      $display("FAIL coverage: a case was not reached");
      failed++;
    end else begin
      passed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

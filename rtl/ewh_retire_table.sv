module ewh_retire_table
  import ewh_pkg::*;
#(
    localparam int unsigned Entries = RetiredWays,
    localparam int unsigned CountWidth = $clog2(Entries + 1),
    localparam int unsigned NumWays = Ways
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  set_t set_i,
    input  way_t way_i,
    output logic room_o,
    output logic known_o,
    input  logic enter_i,

    input  logic               lookup_i,
    input  set_t               lookup_set_i,
    output logic [NumWays-1:0] retired_o,

    output logic                          full_o,
    output logic         [CountWidth-1:0] count_o,
    output retired_way_t [   Entries-1:0] entries_o
);

  typedef logic [NumWays-1:0] ways_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam count_t FullCount = count_t'(Entries);

  retired_way_t [Entries-1:0] entries_q;
  count_t count_q;
  ways_t entered_ways;
  logic enter;

  function automatic ways_t set_ways(retired_way_t [Entries-1:0] entries, set_t set);
    ways_t ways;
    ways = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entries[entry].valid && entries[entry].set == set) begin
        ways[entries[entry].way] = 1'b1;
      end
    end
    return ways;
  endfunction

  // A set keeps one way in service, so that a fill always finds a candidate way.
  always_comb begin
    entered_ways = set_ways(entries_q, set_i);
    known_o = entered_ways[way_i];
    room_o = (count_q != FullCount) && !entered_ways[way_i] &&
        ((entered_ways | (ways_t'(1) << way_i)) != '1);
  end

  assign enter = enter_i && room_o;

  // filled in order from entry 0, cleared by reset only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      count_q   <= '0;
    end else if (enter) begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (count_t'(entry) == count_q) begin
          entries_q[entry].valid <= 1'b1;
          entries_q[entry].set   <= set_i;
          entries_q[entry].way   <= way_i;
        end
      end
      count_q <= count_q + count_t'(1);
    end
  end

  assign full_o = count_q == FullCount;
  assign count_o = count_q;
  assign entries_o = entries_q;


  // victim view: the set is looked up a cycle ahead, and an entry made in that cycle is added
  ways_t lookup_ways;
  ways_t retired_q;

  always_comb begin
    lookup_ways = set_ways(entries_q, lookup_set_i);
    if (enter && set_i == lookup_set_i) begin
      lookup_ways[way_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
    end else if (lookup_i) begin
      retired_q <= lookup_ways;
    end
  end

  assign retired_o = retired_q;

  if (Entries < 1 || Entries >= 2 ** CountWidth) begin : g_size_check
    $error("the retired-way table count does not fit its width");
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) enter_i |-> room_o);

  // entries below the count are filled and the rest are empty
  for (genvar entry = 0; entry < Entries; entry++) begin : g_order_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     entries_q[entry].valid == (count_t'(entry) < count_q));
  end

  // no way is entered twice, and every set keeps a way in service
  for (genvar first = 0; first < Entries; first++) begin : g_unique_check
    for (genvar second = first + 1; second < Entries; second++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(entries_q[first].valid && entries_q[second].valid &&
                         entries_q[first].set == entries_q[second].set &&
                         entries_q[first].way == entries_q[second].way));
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) retired_o != '1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount);
`endif

endmodule

module ewh_plru
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter int unsigned Touches = 3,
    localparam int unsigned NumSets = Sets,
    localparam int unsigned NumWays = Ways,
    localparam int unsigned Levels = $clog2(NumWays),
    localparam int unsigned Nodes = NumWays - 1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic [Touches-1:0] touch_i,
    input set_t [Touches-1:0] touch_set_i,
    input way_t [Touches-1:0] touch_way_i,

    input  logic               lookup_i,
    input  set_t               lookup_set_i,
    input  logic [NumWays-1:0] allowed_i,
    input  logic [NumWays-1:0] invalid_i,
    output way_t               victim_way_o,
    output logic               no_victim_o
);

  // node n has children 2n+1 and 2n+2, and a set bit sends the victim to the upper half
  typedef logic [Nodes-1:0] tree_t;
  typedef logic [2*NumWays-2:0] heap_t;

  tree_t [NumSets-1:0] tree_q;
  tree_t [NumSets-1:0] tree_d;

  function automatic tree_t tree_touch(tree_t tree, way_t way);
    tree_t next;
    next = tree;
    for (int level = 0; level < Levels; level++) begin
      next[(2**level)-1+(int'(way)>>(Levels-level))] = !way[Levels-1-level];
    end
    return next;
  endfunction

  // state update, touches applied in port order
  always_comb begin
    for (int set = 0; set < NumSets; set++) begin
      tree_d[set] = tree_q[set];
      for (int port = 0; port < Touches; port++) begin
        if (touch_i[port] && (touch_set_i[port] == set_t'(set))) begin
          tree_d[set] = tree_touch(tree_d[set], touch_way_i[port]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_q <= '0;
    end else begin
      tree_q <= tree_d;
    end
  end

  // the set's bits are read in the lookup cycle and the touches of that cycle are replayed on them
  // in the next, which gives the live value without a set multiplexer in the victim path
  tree_t               read_q;
  logic  [Touches-1:0] touch_match_q;
  way_t  [Touches-1:0] touch_way_q;
  tree_t               tree_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      touch_match_q <= '0;
      touch_way_q <= '0;
    end else begin
      if (lookup_i) begin
        read_q <= tree_q[lookup_set_i];
      end
      for (int port = 0; port < Touches; port++) begin
        touch_match_q[port] <= touch_i[port] && (touch_set_i[port] == lookup_set_i);
      end
      touch_way_q <= touch_way_i;
    end
  end

  always_comb begin
    tree_live = read_q;
    for (int port = 0; port < Touches; port++) begin
      if (touch_match_q[port]) begin
        tree_live = tree_touch(tree_live, touch_way_q[port]);
      end
    end
  end

  // victim: invalid allowed ways first, the tree walk skips subtrees with no candidate
  logic  [NumWays-1:0] candidate;
  heap_t               any;

  assign candidate   = ((allowed_i & invalid_i) != '0) ? (allowed_i & invalid_i) : allowed_i;
  assign no_victim_o = (allowed_i == '0);

  always_comb begin
    int unsigned node;
    logic        upper;
    any = '0;
    for (int way = 0; way < NumWays; way++) begin
      any[Nodes+way] = candidate[way];
    end
    for (int index = Nodes - 1; index >= 0; index--) begin
      any[index] = any[2*index+1] | any[2*index+2];
    end
    node = 0;
    for (int level = 0; level < Levels; level++) begin
      upper = any[2*node+2] && (tree_live[node] || !any[2*node+1]);
      node  = 2 * node + 1 + int'(upper);
    end
    victim_way_o = way_t'(node - Nodes);
  end

  if ((NumWays != 2 ** Levels) || (Levels > WayWidth)) begin : g_ways_check
    $error("tree PLRU needs a power-of-two way count that fits way_t");
  end

`ifndef SYNTHESIS
  logic lookup_q;
  set_t lookup_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= 1'b0;
      lookup_set_q <= '0;
    end else begin
      lookup_q <= lookup_i;
      lookup_set_q <= lookup_set_i;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_q |-> tree_live == tree_q[lookup_set_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !no_victim_o |-> allowed_i[victim_way_o]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (allowed_i & invalid_i) != '0 |-> invalid_i[victim_way_o]);
`endif

endmodule

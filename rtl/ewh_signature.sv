module ewh_signature
  import ewh_pkg::*;
#(
    parameter ewh_cfg_t Cfg = DefaultCfg,
    parameter int unsigned Queries = 2,
    localparam int unsigned Filters = Cfg.SigFilters,
    localparam int unsigned FilterBits = Cfg.SigBits,
    localparam int unsigned IndexWidth = $clog2(FilterBits)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic       insert_i,
    input line_addr_t insert_line_i,
    input logic       clear_i,

    // a query line is presented one cycle before its answer is used
    input  line_addr_t [Queries-1:0] query_line_i,
    output logic       [Queries-1:0] query_hit_o
);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [FilterBits-1:0] filter_t;

  localparam logic [63:0] SeedBase = 64'h5349_4746_0000_0000;

  // an insert is held for one cycle and hashed from the register, because the line comes
  // late from the victim choice. Queries compare it whole while it waits.
  logic       pending_q;
  line_addr_t pending_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_line_q <= '0;
    end else begin
      pending_q <= insert_i && !clear_i;
      if (insert_i) begin
        pending_line_q <= insert_line_i;
      end
    end
  end

  // filters
  filter_t [Filters-1:0] filter_q;
  index_t [Filters-1:0] pending_index;
  index_t [Queries-1:0][Filters-1:0] query_index;

  for (genvar filter = 0; filter < Filters; filter++) begin : g_filter
    ewh_h3_hash #(
        .Cfg     (Cfg),
        .InWidth (LineAddrWidth),
        .OutWidth(IndexWidth),
        .Seed    (SeedBase + 64'(filter))
    ) u_pending_hash (
        .data_i(pending_line_q),
        .hash_o(pending_index[filter])
    );

    for (genvar query = 0; query < Queries; query++) begin : g_query
      ewh_h3_hash #(
          .Cfg     (Cfg),
          .InWidth (LineAddrWidth),
          .OutWidth(IndexWidth),
          .Seed    (SeedBase + 64'(filter))
      ) u_query_hash (
          .data_i(query_line_i[query]),
          .hash_o(query_index[query][filter])
      );
    end

    // a clear in the cycle of an insert wins, the insert belongs to the ending read set
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        filter_q[filter] <= '0;
      end else if (clear_i) begin
        filter_q[filter] <= '0;
      end else if (pending_q) begin
        filter_q[filter][pending_index[filter]] <= 1'b1;
      end
    end
  end

  // Queries are hashed and looked up in the cycle before the answer, so the hash never sits in
  // a decision cycle. The held line is compared in the answer cycle from flops, because an
  // insert of the query cycle comes late from the victim choice.
  logic       [Queries-1:0] member;
  logic       [Queries-1:0] member_q;
  line_addr_t [Queries-1:0] query_line_q;

  always_comb begin
    for (int query = 0; query < Queries; query++) begin
      member[query] = 1'b1;
      for (int filter = 0; filter < Filters; filter++) begin
        member[query] = member[query] & (filter_q[filter][query_index[query][filter]] ||
            (pending_q && (pending_index[filter] == query_index[query][filter])));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q     <= '0;
      query_line_q <= '0;
    end else begin
      member_q     <= clear_i ? '0 : member;
      query_line_q <= query_line_i;
    end
  end

  always_comb begin
    for (int query = 0; query < Queries; query++) begin
      query_hit_o[query] = member_q[query] ||
          (pending_q && (pending_line_q == query_line_q[query]));
    end
  end

  if (FilterBits != 2 ** IndexWidth) begin : g_size_check
    $error("the filter size must be a power of two");
  end

`ifndef SYNTHESIS
  // an inserted line is written one cycle later, and bits fall only at a clear
  for (genvar filter = 0; filter < Filters; filter++) begin : g_filter_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pending_q && !clear_i |=> filter_q[filter][$past(
        pending_index[filter]
    )]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> (($past(
        filter_q[filter]
    ) & ~filter_q[filter]) == '0));
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> filter_q == '0 && !pending_q);

  // the last inserted line is checked directly through its own hashes, from the cycle after
  // the insert
  logic                     tracked_q;
  line_addr_t               tracked_line_q;
  index_t     [Filters-1:0] tracked_index;
  logic                     tracked_member;
  logic       [Queries-1:0] tracked_staged;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      tracked_line_q <= '0;
    end else if (clear_i) begin
      tracked_q <= 1'b0;
    end else if (insert_i) begin
      tracked_q <= 1'b1;
      tracked_line_q <= insert_line_i;
    end
  end

  for (genvar filter = 0; filter < Filters; filter++) begin : g_tracked_hash
    ewh_h3_hash #(
        .Cfg     (Cfg),
        .InWidth (LineAddrWidth),
        .OutWidth(IndexWidth),
        .Seed    (SeedBase + 64'(filter))
    ) u_tracked_hash (
        .data_i(tracked_line_q),
        .hash_o(tracked_index[filter])
    );
  end

  always_comb begin
    tracked_member = 1'b1;
    for (int filter = 0; filter < Filters; filter++) begin
      tracked_member = tracked_member & filter_q[filter][tracked_index[filter]];
    end
    tracked_member = tracked_member || (pending_q && (pending_line_q == tracked_line_q));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_q |-> tracked_member);

  // a query of a member hits unless a clear meets it, and so does one of a new insert
  for (genvar query = 0; query < Queries; query++) begin : g_query_check
    assign tracked_staged[query] = tracked_q && (query_line_i[query] == tracked_line_q);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     tracked_staged[query] && !clear_i |=> query_hit_o[query]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     insert_i && (query_line_i[query] == insert_line_i) && !clear_i
                     |=> query_hit_o[query]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> !query_hit_o[query]);
  end
`endif

endmodule

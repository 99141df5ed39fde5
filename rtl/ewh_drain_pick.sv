module ewh_drain_pick
  import ewh_pkg::*;
#(
    localparam int unsigned NumThreads = Threads,
    localparam int unsigned ChunkAddrWidth = PaddrWidth - $clog2(ChunkBytes)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion's disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // verilator lint_off UNUSEDSIGNAL
    // the head's data and the lookup's data, mask and flags belong to other stages
    input sb_entry_t [NumThreads-1:0] sb_head_i,
    input sb_entry_t [NumThreads-1:0] sb_lookup_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [NumThreads-1:0] write_busy_i,
    input logic                       read_merge_i,

    input  logic                         ctrl_gnt_i,
    input  logic                         advance_i,
    output logic                         valid_o,
    output logic                         write_o,
    output thread_t                      thread_o,
    output logic    [  SbIndexWidth-1:0] index_o,
    output logic    [ChunkAddrWidth-1:0] chunk_o,
    output logic                         tx_o,
    output logic                         full_o
);

  localparam int unsigned ChunkOffset = $clog2(ChunkBytes);
  localparam int unsigned Candidates = 2 * NumThreads;
  localparam int unsigned CandidateWidth = $clog2(Candidates);

  typedef logic [CandidateWidth-1:0] candidate_t;

  typedef struct packed {
    logic                      write;
    thread_t                   thread;
    logic [SbIndexWidth-1:0]   index;
    logic [ChunkAddrWidth-1:0] chunk;
    logic                      tx;
    logic                      full;
  } candidate_op_t;

  // request candidates: head writes first, then ownership lookups
  candidate_op_t [Candidates-1:0] candidate;
  logic [Candidates-1:0] eligible;
  logic [Candidates-1:0] committed;
  logic [Candidates-1:0] pool;
  candidate_t pointer_q;
  candidate_t pick;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      candidate[thread].write = 1'b1;
      candidate[thread].thread = thread_t'(thread);
      candidate[thread].index = sb_head_i[thread].index;
      candidate[thread].chunk = sb_head_i[thread].addr[PaddrWidth-1:ChunkOffset];
      candidate[thread].tx = sb_head_i[thread].tx;
      candidate[thread].full = &sb_head_i[thread].mask;
      eligible[thread] = sb_head_i[thread].valid && sb_head_i[thread].owned &&
          !sb_head_i[thread].device && !write_busy_i[thread] && !read_merge_i;
      committed[thread] = sb_head_i[thread].committed;

      candidate[NumThreads+thread].write = 1'b0;
      candidate[NumThreads+thread].thread = thread_t'(thread);
      candidate[NumThreads+thread].index = sb_lookup_i[thread].index;
      candidate[NumThreads+thread].chunk = sb_lookup_i[thread].addr[PaddrWidth-1:ChunkOffset];
      candidate[NumThreads+thread].tx = sb_lookup_i[thread].tx;
      candidate[NumThreads+thread].full = 1'b0;
      eligible[NumThreads+thread] = sb_lookup_i[thread].valid;
      committed[NumThreads+thread] = 1'b0;
    end
  end

  // committed writes go ahead of the other candidates
  assign pool = |(eligible & committed) ? (eligible & committed) : eligible;

  always_comb begin
    valid_o = 1'b0;
    pick = pointer_q;
    for (int offset = Candidates - 1; offset >= 0; offset--) begin
      if (pool[pointer_q+candidate_t'(offset)]) begin
        valid_o = 1'b1;
        pick = pointer_q + candidate_t'(offset);
      end
    end
  end

  assign write_o  = candidate[pick].write;
  assign thread_o = candidate[pick].thread;
  assign index_o  = candidate[pick].index;
  assign chunk_o  = candidate[pick].chunk;
  assign tx_o     = candidate[pick].tx;
  assign full_o   = candidate[pick].full;

  // round-robin pointer, held while a copy request goes first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (advance_i) begin
      pointer_q <= ctrl_gnt_i ? pick + candidate_t'(1) : pick;
    end
  end

`ifndef SYNTHESIS
  // a write is picked only with no write of its thread and no read-merge ahead of it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && write_o |-> !write_busy_i[thread_o] && !read_merge_i);
`endif

endmodule

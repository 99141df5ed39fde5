module ewh_drain_keep
  import ewh_pkg::*;
#(
    localparam int unsigned NumThreads = Threads
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion's disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  thread_t                       thread_i,
    input  logic       [SbIndexWidth-1:0] index_i,
    input  line_addr_t                    line_i,
    input  logic                          tx_i,
    input  epoch_t                        epoch_i,
    input  logic                          take_i,
    output logic                          same_o,
    output logic                          busy_o,

    input logic   [NumThreads-1:0][SbIndexWidth-1:0] head_index_i,
    input logic   [NumThreads-1:0]                   pop_i,
    input epoch_t [NumThreads-1:0]                   tx_epoch_i,
    input logic   [NumThreads-1:0]                   tx_abort_i,

    output reserve_t [NumThreads-1:0] reserve_o
);

  // kept line by aborted thread
  typedef struct packed {
    logic                    valid;
    logic [SbIndexWidth-1:0] index;
    line_addr_t              line;
    logic                    tx;
    epoch_t                  epoch;
  } win_t;

  thread_t other;
  logic ahead_of_kept;
  win_t [NumThreads-1:0] win_q;
  win_t [NumThreads-1:0] win_d;

  assign other = ~thread_i;

  // The retry of an operation that aborted the other thread ignores that thread's signature
  // on the kept line. The thread has not read the line since its abort, so a hit there is a
  // false positive.
  assign same_o = win_q[other].valid && (win_q[other].index == index_i) &&
      (win_q[other].line == line_i);

  // One kept line per aborted thread. Another operation that would abort the same thread is
  // retried without a decision until the kept entry is written, unless its entry is older than
  // the kept one. Stores are written in order, so the kept entry waits for that older entry,
  // and the older operation decides the abort and takes the register over.
  assign ahead_of_kept = (index_i - head_index_i[thread_i]) <
      (win_q[other].index - head_index_i[thread_i]);
  assign busy_o = win_q[other].valid && !same_o && !ahead_of_kept;

  // A line stays kept until its entry is popped with the data write, because an ownership
  // mark or request ahead of the write would let the holder read the line again and meet the
  // write or the install. It also ends when the winner's transaction aborts and discards the
  // entry.
  always_comb begin
    win_d = win_q;
    for (int thread = 0; thread < NumThreads; thread++) begin
      if ((pop_i[~thread_t'(thread)] &&
           (head_index_i[~thread_t'(thread)] == win_q[thread].index)) ||
          (win_q[thread].tx && (tx_abort_i[~thread_t'(thread)] ||
                                tx_epoch_i[~thread_t'(thread)] != win_q[thread].epoch))) begin
        win_d[thread] = '0;
      end
    end
    if (take_i) begin
      win_d[other].valid = 1'b1;
      win_d[other].index = index_i;
      win_d[other].line = line_i;
      win_d[other].tx = tx_i;
      win_d[other].epoch = epoch_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
    end else begin
      win_q <= win_d;
    end
  end

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      reserve_o[thread].valid = win_q[thread].valid;
      reserve_o[thread].line  = win_q[thread].line;
    end
  end

`ifndef SYNTHESIS
  // one retried operation aborts a holder at most once
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> !same_o);
`endif

endmodule

module ewh_fifo
  import ewh_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // taken for a uniform parameter list, the size comes from Depth
    parameter ewh_cfg_t Cfg = DefaultCfg,
    // verilator lint_on UNUSEDPARAM
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic flush_i,

    input  logic push_valid_i,
    output logic push_ready_o,
    input  T     push_data_i,

    output logic pop_valid_o,
    input  logic pop_ready_i,
    output T     pop_data_o,

    output logic [CountWidth-1:0] count_o
);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam ptr_t LastPtr = ptr_t'(Depth - 1);
  localparam count_t FullCount = count_t'(Depth);

  T       [Depth-1:0] entries_q;
  ptr_t               write_ptr_q;
  ptr_t               read_ptr_q;
  count_t             count_q;
  logic               push;
  logic               pop;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == LastPtr) ? '0 : ptr + 1'b1;
  endfunction

  // a flush empties the queue and takes no transfer in its cycle
  assign push_ready_o = !flush_i && (count_q != FullCount);
  assign pop_valid_o = !flush_i && (count_q != '0);
  assign pop_data_o = entries_q[read_ptr_q];
  assign count_o = count_q;

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // payload
  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[write_ptr_q] <= push_data_i;
    end
  end

  if (Depth < 1) begin : g_depth_check
    $error("a FIFO needs at least one entry");
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount);
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> count_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_valid_o && !pop_ready_i && !flush_i |=>
                   flush_i || (pop_valid_o && $stable(
      pop_data_o
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push && !pop && !flush_i |=> count_q == $past(
      count_q
  ) + 1'b1);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop && !push && !flush_i |=> count_q == $past(
      count_q
  ) - 1'b1);
`endif

endmodule

`timescale 1ns / 10ps

module gate_reset_tb;
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned errors = 0;

  always #5 clk_i = ~clk_i;

  // inputs held at zero, outputs and the instance
  `include "gate_ports.svh"

  initial begin
    repeat (8) @(posedge clk_i);
    #1 rst_ni = 1'b1;

    // every output known a few cycles after reset with quiet inputs
    repeat (4) @(posedge clk_i);
    #4;
    `include "gate_checks.svh"

    if (errors == 0) $display("gate reset check: every output known after reset");
    else $display("gate reset check: %0d outputs unknown after reset", errors);
    $finish;
  end
endmodule

// Clock, reset and the testbench cycle count
interface nk_sys_if (
    input logic clk
);

  logic rst_n;
  longint unsigned cycle;

  // Count on the falling edge, so every process woken by a rising edge reads a settled
  // value: the number of that rising edge.
  initial cycle = 0;
  always @(negedge clk) cycle <= cycle + 1;

endinterface

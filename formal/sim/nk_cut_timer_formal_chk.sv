// Simulation twin of the cut timer's compare proof
module nk_cut_timer_formal_chk
  import nk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cmp_write,
    input logic [TIME_W-1:0] cmp_value,
    input logic fire,
    input logic [31:0] period,
    input logic [TIME_W-1:0] cmp
);

  logic [TIME_W-1:0] cmp_expected;

  always_comb begin
    cmp_expected = cmp;
    if (cmp_write) cmp_expected = cmp_value;
    else if (fire && period != '0) cmp_expected = cmp + TIME_W'(period);
  end

  a_compare_advances :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> cmp == $past(cmp_expected));

endmodule

bind nk_cut_timer nk_cut_timer_formal_chk u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmp_write(cmp_write),
    .cmp_value(cmp_value),
    .fire(fire),
    .period(period),
    .cmp(cmp)
);

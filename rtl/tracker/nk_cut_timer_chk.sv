// Cut timer assertions
module nk_cut_timer_chk
  import nk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic [TIME_W-1:0] load_value,
    input logic cmp_enable_next,
    input logic [TIME_W-1:0] timer,
    input logic [TIME_W-1:0] cmp,
    input logic fire,
    input logic [31:0] timer_lo,
    input logic [31:0] timer_hi,
    input logic [31:0] timer_lo_inc,
    input logic [31:0] timer_hi_inc,
    input logic low_at_max,
    input logic [31:0] period,
    input logic [TIME_W-1:0] cmp_plus_period,
    input logic [3:0][7:0] part_sum,
    input logic [3:0] part_carry,
    input logic [3:1][7:0] part_sum_inc,
    input logic [3:1] part_carry_inc,
    input logic [15:0] hi_inc_low,
    input logic hi_low_max,
    input logic [15:0] hi_inc_up
);

  logic enabled;

  always_ff @(posedge clk) begin
    if (!rst_n) enabled <= 1'b0;
    else enabled <= cmp_enable_next;
  end

  // the pipelined compare fires in exactly the cycle of equality
  a_fire_exact :
  assert property (@(posedge clk) disable iff (!rst_n) fire == (enabled && timer == cmp));

  a_timer_counts :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !load |=> timer == $past(
      timer
  ) + 1'b1);

  a_timer_loads :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && load |=> timer == $past(
      load_value
  ));

  a_increments_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      timer_lo_inc == timer_lo + 1'b1 && timer_hi_inc == timer_hi + 1'b1
      && low_at_max == (timer_lo == '1));

  a_advance_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_plus_period == cmp + TIME_W'(period));

  // the parts not picked this cycle are ready as well
  logic parts_ready;

  always_comb begin
    parts_ready = hi_inc_low == cmp[47:32] + 1'b1 && hi_low_max == (cmp[47:32] == '1)
        && hi_inc_up == cmp[63:48] + 1'b1;
    for (int part = 1; part < 4; part++) begin
      if ({part_carry_inc[part], part_sum_inc[part]} != {part_carry[part], part_sum[part]} + 1'b1)
        parts_ready = 1'b0;
    end
  end

  a_parts_ready :
  assert property (@(posedge clk) disable iff (!rst_n) parts_ready);

endmodule

bind nk_cut_timer nk_cut_timer_chk u_chk (.*);

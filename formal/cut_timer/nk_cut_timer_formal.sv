// Proof harness of the cut timer
module nk_cut_timer_formal
  import nk_pkg::*;
(
    input logic clk,
    input logic load,
    input logic [TIME_W-1:0] load_value,
    input logic cmp_write,
    input logic [TIME_W-1:0] cmp_value,
    input logic cmp_enable_next,
    input logic [31:0] period_next
);

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic [TIME_W-1:0] timer;
  logic [TIME_W-1:0] cmp;
  logic fire;

  // Every register write is legal in any cycle, so the inputs are left free.
  nk_cut_timer u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .load(load),
      .load_value(load_value),
      .cmp_write(cmp_write),
      .cmp_value(cmp_value),
      .cmp_enable_next(cmp_enable_next),
      .period_next(period_next),
      .timer(timer),
      .cmp(cmp),
      .fire(fire)
  );

  // Reference: a plain counter and compare, with the enable and period taking effect from
  // the cycle after they are written.
  logic [TIME_W-1:0] ref_timer;
  logic [TIME_W-1:0] ref_cmp;
  logic [31:0] ref_period;
  logic ref_enabled;
  logic ref_fire;

  assign ref_fire = ref_enabled && ref_timer == ref_cmp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_timer <= '0;
      ref_cmp <= '0;
      ref_period <= '0;
      ref_enabled <= 1'b0;
    end else begin
      ref_timer <= load ? load_value : ref_timer + 1'b1;
      if (cmp_write) begin
        ref_cmp <= cmp_value;
      end else if (ref_fire && ref_period != '0) begin
        ref_cmp <= ref_cmp + TIME_W'(ref_period);
      end
      ref_period  <= period_next;
      ref_enabled <= cmp_enable_next;
    end
  end

  always_comb begin
    if (rst_n) begin
      fire_on_exact_cycle : assert (fire == ref_fire);
      timer_counts : assert (timer == ref_timer);
      compare_advances : assert (cmp == ref_cmp);
      sums_ahead :
      assert (u_dut.timer_lo_inc == u_dut.timer_lo + 1'b1 &&
          u_dut.timer_hi_inc == u_dut.timer_hi + 1'b1 &&
          u_dut.low_at_max == (u_dut.timer_lo == '1) && u_dut.period == ref_period &&
          u_dut.cmp_plus_period == cmp + TIME_W'(u_dut.period));
    end
  end

  logic load_q;

  always_ff @(posedge clk) load_q <= load;

  always_comb begin
    if (rst_n) begin
      cover_periodic_fire : cover (fire && ref_period != '0);
      cover_load_hits_compare : cover (fire && load_q);
    end
  end

endmodule

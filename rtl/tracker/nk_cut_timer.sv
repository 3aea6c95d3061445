// Cut timer. A loadable 64-bit cycle counter and a compare that fires in exactly the cycle
// in which the counter equals the compare value. Nothing in the fire path adds: we keep the
// counter plus one as two precomputed halves and the compare plus the period as a
// precomputed sum, so the next-cycle match is an equality of muxed registers.
module nk_cut_timer
  import nk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register writes, already merged in the order host then chassis
    input logic load,
    input logic [TIME_W-1:0] load_value,
    input logic cmp_write,
    input logic [TIME_W-1:0] cmp_value,
    input logic cmp_enable_next,
    input logic [31:0] period_next,

    output logic [TIME_W-1:0] timer,
    output logic [TIME_W-1:0] cmp,
    output logic fire
);

  localparam int unsigned HALF_W = TIME_W / 2;

  // counter halves, with the low half's increment and the high half's increment kept ahead
  logic [HALF_W-1:0] timer_lo;
  logic [HALF_W-1:0] timer_hi;
  logic [HALF_W-1:0] timer_lo_inc;
  logic [HALF_W-1:0] timer_hi_inc;
  logic low_at_max;

  // compare plus period, low half with its carry and high half both ways
  logic [HALF_W-1:0] sum_lo;
  logic sum_carry;
  logic [HALF_W-1:0] cmp_hi_inc;
  logic [TIME_W-1:0] cmp_plus_period;
  logic [31:0] period;

  logic advance;
  logic [TIME_W-1:0] timer_next;
  logic [TIME_W-1:0] timer_step;
  logic [TIME_W-1:0] cmp_next;

  assign timer = {timer_hi, timer_lo};
  assign timer_step = {low_at_max ? timer_hi_inc : timer_hi, timer_lo_inc};
  assign timer_next = load ? load_value : timer_step;

  assign cmp_plus_period = {sum_carry ? cmp_hi_inc : cmp[TIME_W-1:HALF_W], sum_lo};

  // a register write beats the advance of the same cycle
  assign advance = fire && (period != '0);

  always_comb begin
    cmp_next = cmp;
    if (advance) cmp_next = cmp_plus_period;
    if (cmp_write) cmp_next = cmp_value;
  end

  // counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_lo <= '0;
      timer_hi <= '0;
      timer_lo_inc <= 1;
      timer_hi_inc <= 1;
      low_at_max <= 1'b0;
    end else if (load) begin
      timer_lo <= load_value[HALF_W-1:0];
      timer_hi <= load_value[TIME_W-1:HALF_W];
      timer_lo_inc <= load_value[HALF_W-1:0] + 1'b1;
      timer_hi_inc <= load_value[TIME_W-1:HALF_W] + 1'b1;
      low_at_max <= (load_value[HALF_W-1:0] == '1);
    end else begin
      timer_lo <= timer_lo_inc;
      timer_lo_inc <= timer_lo_inc + 1'b1;
      low_at_max <= (timer_lo_inc == '1);
      if (low_at_max) begin
        timer_hi <= timer_hi_inc;
        timer_hi_inc <= timer_hi_inc + 1'b1;
      end
    end
  end

  // compare and its advanced value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp <= '0;
      period <= '0;
      sum_lo <= '0;
      sum_carry <= 1'b0;
      cmp_hi_inc <= 1;
      fire <= 1'b0;
    end else begin
      cmp <= cmp_next;
      period <= period_next;
      {sum_carry, sum_lo} <= {1'b0, cmp_next[HALF_W-1:0]} + {1'b0, period_next};
      cmp_hi_inc <= cmp_next[TIME_W-1:HALF_W] + 1'b1;
      fire <= cmp_enable_next && (timer_next == cmp_next);
    end
  end

endmodule

// Cut timer. A loadable 64-bit cycle counter and a compare that fires in exactly the cycle
// in which the counter equals the compare value. Nothing in the fire path adds: we keep the
// counter plus one as two precomputed halves and the compare plus the period as precomputed
// parts, so the next-cycle match is an equality of muxed registers.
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
  localparam int unsigned QUARTER_W = HALF_W / 2;
  localparam int unsigned PART_W = 8;
  localparam int unsigned PARTS = HALF_W / PART_W;

  // counter halves, with the low half's increment and the high half's increment kept ahead
  logic [HALF_W-1:0] timer_lo;
  logic [HALF_W-1:0] timer_hi;
  logic [HALF_W-1:0] timer_lo_inc;
  logic [HALF_W-1:0] timer_hi_inc;
  logic low_at_max;

  // The low half of the compare plus period is added in 8-bit parts, every part above the
  // first for both carries in, and the high half is incremented in two 16-bit parts. The
  // carries are picked where the sum is used. The compare's select of write, advance or
  // hold leaves no room for a longer add in the same cycle, and synthesis turns any
  // one-cycle form of the add into a ripple.
  logic [PARTS-1:0][PART_W-1:0] part_sum;
  logic [PARTS-1:0] part_carry;
  logic [PARTS-1:1][PART_W-1:0] part_sum_inc;
  logic [PARTS-1:1] part_carry_inc;
  logic [QUARTER_W-1:0] hi_inc_low;
  logic hi_low_max;
  logic [QUARTER_W-1:0] hi_inc_up;

  // compare plus period with the carries picked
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

  // carry picks
  always_comb begin
    sum_carry = part_carry[0];
    sum_lo[PART_W-1:0] = part_sum[0];
    for (int part = 1; part < PARTS; part++) begin
      sum_lo[part*PART_W+:PART_W] = sum_carry ? part_sum_inc[part] : part_sum[part];
      sum_carry = sum_carry ? part_carry_inc[part] : part_carry[part];
    end
  end

  assign cmp_hi_inc = {hi_low_max ? hi_inc_up : cmp[TIME_W-1-:QUARTER_W], hi_inc_low};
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
      part_sum <= '0;
      part_carry <= '0;
      part_sum_inc <= {(PARTS - 1) {PART_W'(1)}};
      part_carry_inc <= '0;
      hi_inc_low <= 1;
      hi_low_max <= 1'b0;
      hi_inc_up <= 1;
      fire <= 1'b0;
    end else begin
      cmp <= cmp_next;
      period <= period_next;
      {part_carry[0], part_sum[0]} <= {1'b0, cmp_next[PART_W-1:0]}
          + {1'b0, period_next[PART_W-1:0]};
      for (int part = 1; part < PARTS; part++) begin
        {part_carry[part], part_sum[part]} <= {1'b0, cmp_next[part*PART_W+:PART_W]}
            + {1'b0, period_next[part*PART_W+:PART_W]};
        {part_carry_inc[part], part_sum_inc[part]} <= {1'b0, cmp_next[part*PART_W+:PART_W]}
            + {1'b0, period_next[part*PART_W+:PART_W]} + 1'b1;
      end
      hi_inc_low <= cmp_next[HALF_W+:QUARTER_W] + 1'b1;
      hi_low_max <= (cmp_next[HALF_W+:QUARTER_W] == '1);
      hi_inc_up <= cmp_next[TIME_W-1-:QUARTER_W] + 1'b1;
      fire <= cmp_enable_next && (timer_next == cmp_next);
    end
  end

endmodule

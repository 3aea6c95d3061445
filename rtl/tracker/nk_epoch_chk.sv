// Epoch control assertions, per guest
module nk_epoch_chk
  import nk_pkg::*;
#(
    parameter int unsigned GUESTS = MAX_GUESTS,
    parameter int unsigned PEND_W = 8,
    parameter int unsigned LANES  = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [MAX_GUESTS-1:0] cut_fire,
    input logic [LANES-1:0] pend_inc,
    input logic [LANES-1:0][GUEST_W-1:0] pend_inc_guest,
    input logic [LANES-1:0] pend_inc_parity,
    input logic [LANES-1:0] pend_drop,
    input logic [LANES-1:0][GUEST_W-1:0] pend_drop_guest,
    input logic [LANES-1:0] pend_drop_parity,
    input logic bit_set,
    input logic [GUEST_W-1:0] bit_set_guest,
    input logic bit_set_parity,
    input logic discard,
    input logic [GUEST_W-1:0] discard_guest,
    input logic discard_parity,
    input logic [MAX_GUESTS-1:0] cut,
    input logic [MAX_GUESTS-1:0] draining,
    input logic [MAX_GUESTS-1:0] epoch_done,
    input logic [MAX_GUESTS-1:0] drain_done,
    input logic [MAX_GUESTS-1:0] pipe_clear,
    input logic [MAX_GUESTS-1:0] overrun,
    input logic [MAX_GUESTS-1:0] parity,
    input logic [MAX_GUESTS-1:0] old_parity,
    input logic [MAX_GUESTS-1:0] old_clear,
    input logic [MAX_GUESTS-1:0] work_idle,
    input logic [MAX_GUESTS-1:0] rec_busy,
    input logic [TIME_W-1:0] timer,
    input logic [MAX_GUESTS-1:0][EPOCH_W-1:0] epoch,
    input logic [MAX_GUESTS-1:0][EPOCH_W-1:0] closing_epoch,
    input logic [MAX_GUESTS-1:0][TIME_W-1:0] cut_time,
    input logic [MAX_GUESTS-1:0][1:0][PEND_W-1:0] pending
);

  for (genvar g = 0; g < GUESTS; g++) begin : g_guest
    logic old_pending_zero;
    logic cut_seen;

    assign old_pending_zero = pending[g][old_parity[g]] == '0;

    always_ff @(posedge clk) begin
      if (!rst_n) cut_seen <= 1'b0;
      else if (cut[g]) cut_seen <= 1'b1;
    end

    // the closing epoch and cut time of the last cut, and zero before the first
    a_closing_epoch :
    assert property (@(posedge clk) disable iff (!rst_n)
        closing_epoch[g] == (cut_seen ? epoch[g] - 1'b1 : '0));

    a_cut_time_taken :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && cut[g] |=> cut_time[g] == $past(
        timer
    ));

    a_cut_time_before_cut :
    assert property (@(posedge clk) disable iff (!rst_n) !cut_seen |-> cut_time[g] == '0);

    a_parity_follows_epoch :
    assert property (@(posedge clk) disable iff (!rst_n) parity[g] == epoch[g][0]);

    a_cut_advances :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && cut[g] |=> epoch[g] == $past(
        epoch[g]
    ) + 1'b1 && draining[g] && old_parity[g] == !parity[g]);

    // also covers a cut of another guest in the same cycle
    a_epoch_holds :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && !cut[g] |=> epoch[g] == $past(
        epoch[g]
    ));

    a_refused_cut :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && cut_fire[g] && draining[g] |=> overrun[g] && parity[g] == $past(
        parity[g]
    ) && epoch[g] == $past(
        epoch[g]
    ));

    a_overrun_only_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !(cut_fire[g] && draining[g]) |=> !overrun[g]);

    a_done_while_draining :
    assert property (@(posedge clk) disable iff (!rst_n)
        (drain_done[g] || pipe_clear[g] || epoch_done[g]) |-> draining[g]);

    // completion only with every condition of this guest, registered twice on the way
    a_done_conditions :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && drain_done[g] |-> $past(
        old_clear[g] && old_pending_zero && work_idle[g] && !rec_busy[g], 2
    ) && $past(
        pipe_clear[g]
    ));

    a_old_parity_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && draining[g] && !cut[g] |=> old_parity[g] == $past(
        old_parity[g]
    ));

    // Pending counts against a wide shadow that sums every lane's events in the cycle, so
    // two increments or two drops of one guest and parity must both count. A negative
    // shadow means a drop or bit set without its increment.
    for (genvar p = 0; p < 2; p++) begin : g_pending
      int shadow;
      int step;

      always_comb begin
        step = 0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (pend_inc[lane] && pend_inc_guest[lane] == GUEST_W'(g) && pend_inc_parity[lane] == p[0])
            step++;
          if (pend_drop[lane] && pend_drop_guest[lane] == GUEST_W'(g)
              && pend_drop_parity[lane] == p[0])
            step--;
        end
        if (bit_set && bit_set_guest == GUEST_W'(g) && bit_set_parity == p[0]) step--;
        if (discard && discard_guest == GUEST_W'(g) && discard_parity == p[0]) step--;
      end

      always_ff @(posedge clk) begin
        if (!rst_n) shadow <= 0;
        else shadow <= shadow + step;
      end

      a_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n) !(pending[g][p] == '1 && $past(
          pending[g][p]
      ) == '0));

      a_pending_shadow :
      assert property (@(posedge clk) disable iff (!rst_n)
          shadow >= 0 && shadow < (1 << PEND_W) && 32'(pending[g][p]) == shadow)
      else
        $error("guest %0d parity %0d pending %0d, events sum to %0d", g, p, pending[g][p], shadow);
    end
  end

endmodule

bind nk_epoch nk_epoch_chk #(
    .GUESTS(GUESTS),
    .PEND_W(PEND_W),
    .LANES (LANES)
) u_chk (.*);

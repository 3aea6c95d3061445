// Simulation twins of the epoch proofs, per guest
module nk_epoch_formal_chk
  import nk_pkg::*;
#(
    parameter int unsigned GUESTS = MAX_GUESTS,
    parameter int unsigned PEND_W = 8,
    parameter int unsigned SETTLE_CYCLES = 3,
    parameter int unsigned LANES = 1,
    localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [MAX_GUESTS-1:0] cut,
    input logic [MAX_GUESTS-1:0] parity,
    input logic [MAX_GUESTS-1:0] draining,
    input logic [MAX_GUESTS-1:0] old_parity,
    input logic [MAX_GUESTS-1:0] drain_done,
    input logic [MAX_GUESTS-1:0][SETTLE_W-1:0] settle,
    input logic [MAX_GUESTS-1:0][1:0][PEND_W-1:0] pending,
    input logic [MAX_GUESTS-1:0][1:0] pipe_busy,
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
    input logic discard_parity
);

  // one pending event per lane and two from the core, so a count moves by at most this much
  localparam int unsigned STEP_W = $clog2(LANES + 3);

  for (genvar g = 0; g < GUESTS; g++) begin : g_guest
    logic [1:0][STEP_W-1:0] up;
    logic [1:0][STEP_W-1:0] down;
    logic [1:0] no_underflow;

    always_comb begin
      for (int p = 0; p < 2; p++) begin
        up[p] = '0;
        down[p] = STEP_W'(bit_set && bit_set_guest == GUEST_W'(g) && bit_set_parity == 1'(p))
            + STEP_W'(discard && discard_guest == GUEST_W'(g) && discard_parity == 1'(p));
        for (int lane = 0; lane < LANES; lane++) begin
          up[p] += STEP_W'(pend_inc[lane] && pend_inc_guest[lane] == GUEST_W'(g)
                           && pend_inc_parity[lane] == 1'(p));
          down[p] += STEP_W'(pend_drop[lane] && pend_drop_guest[lane] == GUEST_W'(g)
                             && pend_drop_parity[lane] == 1'(p));
        end
        no_underflow[p] = (PEND_W + 1)'(down[p])
            <= (PEND_W + 1)'(pending[g][p]) + (PEND_W + 1)'(up[p]);
      end
    end

    a_pending_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) no_underflow == 2'b11);

    a_drain_done_when_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        !drain_done[g] || (pending[g][old_parity[g]] == '0 && !pipe_busy[g][old_parity[g]]));

    a_new_writes_new_parity :
    assert property (@(posedge clk) disable iff (!rst_n) !draining[g] || parity[g] != old_parity[g]);

    a_parity_free_at_cut :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cut[g] || (pending[g][!parity[g]] == '0 && !pipe_busy[g][!parity[g]]));

    // a cut of another guest never moves this guest's parity
    a_parity_moves_only_with_own_cut :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && !cut[g] |=> parity[g] == $past(
        parity[g]
    ));

    // Only the ingress barrier holds the drain. The checker cannot tell whose TLP sets it,
    // which the proof's cover does.
    c_drain_held_by_barrier :
    cover property (@(posedge clk) disable iff (!rst_n)
        draining[g] && settle[g] == SETTLE_W'(SETTLE_CYCLES) && pending[g][old_parity[g]] == '0
        && pipe_busy[g][old_parity[g]]);
  end

endmodule

bind nk_epoch nk_epoch_formal_chk #(
    .GUESTS(GUESTS),
    .PEND_W(PEND_W),
    .SETTLE_CYCLES(SETTLE_CYCLES),
    .LANES(LANES)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cut(cut),
    .parity(parity),
    .draining(draining),
    .old_parity(old_parity),
    .drain_done(drain_done),
    .settle(settle),
    .pending(pending),
    .pipe_busy(pipe_busy),
    .pend_inc(pend_inc),
    .pend_inc_guest(pend_inc_guest),
    .pend_inc_parity(pend_inc_parity),
    .pend_drop(pend_drop),
    .pend_drop_guest(pend_drop_guest),
    .pend_drop_parity(pend_drop_parity),
    .bit_set(bit_set),
    .bit_set_guest(bit_set_guest),
    .bit_set_parity(bit_set_parity),
    .discard(discard),
    .discard_guest(discard_guest),
    .discard_parity(discard_parity)
);

// Simulation twins of the epoch proofs
module nk_epoch_formal_chk #(
    parameter int unsigned PEND_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic cut,
    input logic parity,
    input logic draining,
    input logic old_parity,
    input logic drain_done,
    input logic [1:0][PEND_W-1:0] pending,
    input logic [1:0] pipe_busy,
    input logic pend_inc,
    input logic pend_inc_parity,
    input logic pend_drop,
    input logic pend_drop_parity,
    input logic bit_set,
    input logic bit_set_parity,
    input logic discard,
    input logic discard_parity
);

  logic [1:0] up;
  logic [1:0][1:0] down;
  logic [1:0] no_underflow;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      up[p] = pend_inc && pend_inc_parity == 1'(p);
      down[p] = 2'(pend_drop && pend_drop_parity == 1'(p)) +
          2'(bit_set && bit_set_parity == 1'(p)) + 2'(discard && discard_parity == 1'(p));
      no_underflow[p] = (PEND_W + 1)'(down[p]) <= (PEND_W + 1)'(pending[p]) + (PEND_W + 1)'(up[p]);
    end
  end

  a_pending_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) no_underflow == 2'b11);

  a_drain_done_when_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !drain_done || (pending[old_parity] == '0 && !pipe_busy[old_parity]));

  a_new_writes_new_parity :
  assert property (@(posedge clk) disable iff (!rst_n) !draining || parity != old_parity);

  a_parity_free_at_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cut || (pending[!parity] == '0 && !pipe_busy[!parity]));

endmodule

bind nk_epoch nk_epoch_formal_chk #(
    .PEND_W(PEND_W)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cut(cut),
    .parity(parity),
    .draining(draining),
    .old_parity(old_parity),
    .drain_done(drain_done),
    .pending(pending),
    .pipe_busy(pipe_busy),
    .pend_inc(pend_inc),
    .pend_inc_parity(pend_inc_parity),
    .pend_drop(pend_drop),
    .pend_drop_parity(pend_drop_parity),
    .bit_set(bit_set),
    .bit_set_parity(bit_set_parity),
    .discard(discard),
    .discard_parity(discard_parity)
);

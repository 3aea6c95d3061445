// Epoch control assertions
module nk_epoch_chk
  import nk_pkg::*;
#(
    parameter int unsigned PEND_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic cut_fire,
    input logic cut,
    input logic draining,
    input logic epoch_done,
    input logic drain_done,
    input logic pipe_clear,
    input logic overrun,
    input logic parity,
    input logic old_parity,
    input logic [EPOCH_W-1:0] epoch,
    input logic [1:0][PEND_W-1:0] pending
);

  a_parity_follows_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) parity == epoch[0]);

  a_cut_advances :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && cut |=> epoch == $past(
      epoch
  ) + 1'b1 && draining && old_parity == !parity);

  a_epoch_holds :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !cut |=> epoch == $past(epoch));

  a_refused_cut :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && cut_fire && draining |=> overrun);

  a_done_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
      (drain_done || pipe_clear || epoch_done) |-> draining);

  a_old_parity_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && draining && !cut |=> old_parity == $past(
      old_parity
  ));

  // a wrap means a lost or doubled pending event
  for (genvar p = 0; p < 2; p++) begin : g_pending
    a_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) !(pending[p] == '1 && $past(
        pending[p]
    ) == '0));
  end

endmodule

bind nk_epoch nk_epoch_chk #(.PEND_W(PEND_W)) u_chk (.*);

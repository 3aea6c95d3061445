// Assertions for nk_trk_core
module nk_trk_core_chk (
    input logic clk,
    input logic rst_n,
    input logic desc_left,
    input logic bit_set,
    input logic discard,
    input logic init_done,
    input logic rd_valid,
    input logic free_valid
);

  // every descriptor leaves with exactly one outcome
  a_left_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) desc_left == (bit_set || discard))
  else $error("descriptor left without exactly one outcome");

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(bit_set && discard))
  else $error("bit set and discard in one cycle");

  a_init_rises_once :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("init done fell without a reset");

  // the drain waits for the initialization sweep
  a_drain_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid || free_valid |-> init_done)
  else $error("drain request before init done");

endmodule

bind nk_trk_core nk_trk_core_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .desc_left(desc_left),
    .bit_set(trk.bit_set),
    .discard(trk.discard),
    .init_done(trk.init_done),
    .rd_valid(trk.rd_valid),
    .free_valid(trk.free_valid)
);

// Assertions for nk_msix
module nk_msix_chk
  import nk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_VEC-1:0] taken,
    input logic [NUM_VEC-1:0] owed,
    input logic [NUM_VEC-1:0] vec_mask,
    input logic function_open,
    input logic lp_valid,
    input logic lp_ready,
    input logic [HDR_W+31:0] lp_beat
);

  // at most one vector leaves per cycle, and only an owed, open one
  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken));

  a_taken_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken != '0 |-> (taken & ~(owed & ~vec_mask)) == '0 && function_open);

  // the message holds until LP takes it
  a_lp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp_valid && !lp_ready |=> lp_valid && $stable(
      lp_beat
  ));

endmodule

bind nk_msix nk_msix_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .taken(taken),
    .owed(owed),
    .vec_mask(vec_mask),
    .function_open(function_open),
    .lp_valid(lp.valid),
    .lp_ready(lp.ready),
    .lp_beat(lp.data[HDR_W+31:0])
);

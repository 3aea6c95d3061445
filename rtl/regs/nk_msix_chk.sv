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
    input logic pick_valid,
    input logic [VEC_W-1:0] pick_vec,
    input logic [VEC_W-1:0] out_vec,
    input logic lp_valid,
    input logic lp_ready,
    input logic [HDR_W+31:0] lp_beat,
    input logic table_write
);

  logic out_masked;
  logic pick_masked;

  assign out_masked  = vec_mask[out_vec] || !function_open;
  assign pick_masked = vec_mask[pick_vec] || !function_open;

  // at most one vector leaves per cycle, and only an owed, open one
  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken));

  a_taken_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken != '0 |-> (taken & ~(owed & ~vec_mask)) == '0 && function_open);

  // no message leaves for a masked vector, and none is even offered
  a_lp_open :
  assert property (@(posedge clk) disable iff (!rst_n) lp_valid && lp_ready |-> !out_masked);

  a_lp_offer_open :
  assert property (@(posedge clk) disable iff (!rst_n) lp_valid |-> !out_masked);

  // An offered message holds its vector until LP takes it, or is withdrawn because its vector
  // is masked. Its beat changes only two cycles after a table write, when it is rebuilt.
  a_lp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) lp_valid && !lp_ready |=> lp_valid ? $stable(
      out_vec
  ) && ($stable(
      lp_beat
  ) || $past(
      table_write, 2
  )) : out_masked);

  // a withdrawn message is owed again two cycles after its withdrawal
  a_out_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp_valid && !lp_ready ##1 !lp_valid |=> owed[$past(
      out_vec
  )]);

  a_pick_owed :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid && pick_masked |=> ##1 owed[$past(
      pick_vec, 2
  )]);

endmodule

bind nk_msix nk_msix_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .taken(taken),
    .owed(owed),
    .vec_mask(vec_mask),
    .function_open(function_open),
    .pick_valid(pick_valid_q),
    .pick_vec(pick_vec_q),
    .out_vec(out_vec_q),
    .lp_valid(lp.valid[0]),
    .lp_ready(lp.ready),
    .lp_beat(lp.data[0][HDR_W+31:0]),
    .table_write(table_write)
);

// Round-robin pick checks: the pointer's mask follows its index
module nk_npt_pick_chk #(
    parameter  int unsigned TAGS  = 256,
    localparam int unsigned IDX_W = $clog2(TAGS)
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic [IDX_W-1:0] index,
    input logic [TAGS-1:0] onehot,
    input logic [TAGS-1:0] after
);

  logic [TAGS-1:0] after_expected;

  always_comb begin
    for (int i = 0; i < TAGS; i++) after_expected[i] = IDX_W'(i) > index;
  end

  a_pointer_mask :
  assert property (@(posedge clk) disable iff (!rst_n) after == after_expected)
  else $error("pick pointer mask out of step with the pointer");

  a_onehot_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      onehot == (valid ? TAGS'(1) << index : '0))
  else $error("pick one-hot word out of step with its index");

endmodule

bind nk_npt_pick nk_npt_pick_chk #(.TAGS(TAGS)) u_chk (.*);

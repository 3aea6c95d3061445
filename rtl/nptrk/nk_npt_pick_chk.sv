// Round-robin pick checks: the pointer's registered group and masks follow its index
module nk_npt_pick_chk #(
    parameter  int unsigned TAGS    = 256,
    localparam int unsigned IDX_W   = $clog2(TAGS),
    localparam int unsigned SLOT_W  = IDX_W / 2,
    localparam int unsigned GROUP_W = IDX_W - SLOT_W,
    localparam int unsigned SLOTS   = 2 ** SLOT_W,
    localparam int unsigned GROUPS  = 2 ** GROUP_W
) (
    input logic clk,
    input logic rst_n,
    input logic [IDX_W-1:0] index,
    input logic [GROUPS-1:0] pointer_group,
    input logic [GROUPS-1:0] groups_after,
    input logic [SLOTS-1:0] slots_after
);

  logic [GROUPS-1:0] group_expected;
  logic [GROUPS-1:0] groups_after_expected;
  logic [SLOTS-1:0] slots_after_expected;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_expected[g] = index[IDX_W-1:SLOT_W] == GROUP_W'(g);
      groups_after_expected[g] = GROUP_W'(g) > index[IDX_W-1:SLOT_W];
    end
    for (int i = 0; i < SLOTS; i++) slots_after_expected[i] = SLOT_W'(i) > index[SLOT_W-1:0];
  end

  a_pointer_masks :
  assert property (@(posedge clk) disable iff (!rst_n)
      pointer_group == group_expected && groups_after == groups_after_expected &&
      slots_after == slots_after_expected)
  else $error("pick pointer masks out of step with the pointer");

endmodule

bind nk_npt_pick nk_npt_pick_chk #(.TAGS(TAGS)) u_chk (.*);

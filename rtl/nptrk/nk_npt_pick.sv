// Registered round-robin pick of one tag from a request word. The search starts after the last
// pick and wraps, so a tag that keeps requesting is picked before any other tag is picked twice.
// The tags are split into groups that find their lowest request on their own, and the group
// level only chooses among them, so no tag index is decoded on the way to the pick. A hold
// keeps the pick and the pointer for another cycle.
module nk_npt_pick #(
    parameter  int unsigned TAGS    = 256,
    localparam int unsigned IDX_W   = $clog2(TAGS),
    localparam int unsigned SLOT_W  = IDX_W / 2,
    localparam int unsigned GROUP_W = IDX_W - SLOT_W,
    localparam int unsigned SLOTS   = 2 ** SLOT_W,
    localparam int unsigned GROUPS  = 2 ** GROUP_W
) (
    input logic clk,
    input logic rst_n,
    input logic [TAGS-1:0] req,
    input logic hold,
    output logic valid,
    output logic [IDX_W-1:0] index,
    output logic [TAGS-1:0] onehot
);

  // Bits below each position that are set, as one OR tree per position.
  function automatic logic [SLOTS-1:0] slots_below(input logic [SLOTS-1:0] bits);
    logic [SLOTS-1:0] seen;
    for (int i = 0; i < SLOTS; i++) seen[i] = |(bits & ((SLOTS'(1) << i) - 1'b1));
    return seen;
  endfunction

  function automatic logic [GROUPS-1:0] groups_below(input logic [GROUPS-1:0] bits);
    logic [GROUPS-1:0] seen;
    for (int i = 0; i < GROUPS; i++) seen[i] = |(bits & ((GROUPS'(1) << i) - 1'b1));
    return seen;
  endfunction

  function automatic logic [SLOT_W-1:0] slot_index(input logic [SLOTS-1:0] onehot_slot);
    logic [SLOT_W-1:0] result;
    result = '0;
    for (int i = 0; i < SLOTS; i++) result |= onehot_slot[i] ? SLOT_W'(i) : '0;
    return result;
  endfunction

  function automatic logic [GROUP_W-1:0] group_index(input logic [GROUPS-1:0] onehot_group);
    logic [GROUP_W-1:0] result;
    result = '0;
    for (int i = 0; i < GROUPS; i++) result |= onehot_group[i] ? GROUP_W'(i) : '0;
    return result;
  endfunction

  // The index of the last pick is the pointer, and it stays when nothing is picked. Its masks
  // come straight from registers, so they are ready long before the requests.
  logic [GROUP_W-1:0] last_group;
  logic [ SLOT_W-1:0] last_slot;
  logic [ GROUPS-1:0] groups_after;
  logic [  SLOTS-1:0] slots_after;

  assign {last_group, last_slot} = index;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) groups_after[g] = GROUP_W'(g) > last_group;
    for (int i = 0; i < SLOTS; i++) slots_after[i] = SLOT_W'(i) > last_slot;
  end

  // each group on its own, all of it and the part after the pointer
  logic [GROUPS-1:0][SLOTS-1:0] word;
  logic [GROUPS-1:0][SLOTS-1:0] below;
  logic [GROUPS-1:0][SLOTS-1:0] first;
  logic [GROUPS-1:0][SLOT_W-1:0] first_slot;
  logic [GROUPS-1:0] any;
  logic [GROUPS-1:0][SLOTS-1:0] upper;
  logic [GROUPS-1:0][SLOTS-1:0] upper_first;
  logic [GROUPS-1:0][SLOT_W-1:0] upper_slot;
  logic [GROUPS-1:0] upper_any;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      word[g] = req[g*SLOTS+:SLOTS];
      below[g] = slots_below(word[g]);
      first[g] = word[g] & ~below[g];
      first_slot[g] = slot_index(first[g]);
      any[g] = |word[g];
      upper[g] = (last_group == GROUP_W'(g)) ? word[g] & slots_after : '0;
      upper_first[g] = upper[g] & ~slots_below(upper[g]);
      upper_slot[g] = slot_index(upper_first[g]);
      upper_any[g] = |upper[g];
    end
  end

  // Group level. A request after the pointer in its own group goes first, then the groups
  // above, then from the lowest group up, which ends at the pointer itself.
  logic stay;
  logic [GROUPS-1:0] ahead;
  logic [GROUPS-1:0] ahead_pick;
  logic [GROUPS-1:0] wrap_pick;
  logic [GROUPS-1:0] other_pick;
  logic [GROUPS-1:0] gate;

  assign stay = upper_any != '0;
  assign ahead = any & groups_after;
  assign ahead_pick = ahead & ~groups_below(ahead);
  assign wrap_pick = any & ~groups_below(any);
  assign other_pick = (ahead != '0) ? ahead_pick : wrap_pick;
  assign gate = stay ? '0 : other_pick;

  // Only the pointer's group can have an upper request, so the two halves of the pick are
  // simply joined, and stay selects only the index.
  logic [GROUPS-1:0][SLOTS-1:0] next_onehot;
  logic [SLOT_W-1:0] stay_slot;
  logic [SLOT_W-1:0] other_slot;

  always_comb begin
    stay_slot  = '0;
    other_slot = '0;
    for (int g = 0; g < GROUPS; g++) begin
      next_onehot[g] = upper_first[g] | (gate[g] ? first[g] : '0);
      stay_slot |= upper_slot[g];
      other_slot |= other_pick[g] ? first_slot[g] : '0;
    end
  end

  // The pointer starts at the last tag, so the first search starts at tag 0.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid  <= 1'b0;
      index  <= '1;
      onehot <= '0;
    end else if (!hold) begin
      valid  <= any != '0;
      onehot <= next_onehot;
      if (any != '0) begin
        index <= stay ? {last_group, stay_slot} : {group_index(other_pick), other_slot};
      end
    end
  end

endmodule

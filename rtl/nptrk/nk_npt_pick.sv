// Registered round-robin pick of one tag from a request word. The search starts after the last
// pick and wraps, so a tag that keeps requesting is picked before any other tag is picked twice.
// The tags are split into groups that find their lowest request on their own, and the group
// level only chooses among them, so no tag index is decoded on the way to the pick. A hold
// keeps the pick and the pointer for another cycle. The pick is formed for two request words
// and the late select only chooses between the results, so a select with a large fan-out
// does not reach the search.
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
    input logic [TAGS-1:0] req_alt,
    input logic use_alt,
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

  // The index of the last pick is the pointer, and it stays when nothing is picked. Its group
  // as a one-hot word and the masks of the groups and slots after it are registers of their
  // own, loaded with the pick, so no compare against the index lies on the way to the next
  // pick. Each mask is the set of positions above a one-hot pick, which is exactly the set
  // of positions with a request below them, so it comes from the searches themselves.
  logic [GROUPS-1:0] pointer_group;
  logic [GROUPS-1:0] groups_after;
  logic [ SLOTS-1:0] slots_after;

  // one search per request word
  logic [1:0][TAGS-1:0] words;
  logic [1:0] found;
  logic [1:0] stay;
  logic [1:0][SLOT_W-1:0] stay_slot;
  logic [1:0][SLOTS-1:0] stay_after;
  logic [1:0][GROUPS-1:0] other_group;
  logic [1:0][GROUPS-1:0] other_after;
  logic [1:0][SLOT_W-1:0] other_slot;
  logic [1:0][SLOTS-1:0] other_slots_after;
  logic [1:0][TAGS-1:0] next_onehot;

  assign words = {req_alt, req};

  for (genvar v = 0; v < 2; v++) begin : g_search
    // each group on its own
    logic [GROUPS-1:0][SLOTS-1:0] word;
    logic [GROUPS-1:0][SLOTS-1:0] below;
    logic [GROUPS-1:0][SLOTS-1:0] first;
    logic [GROUPS-1:0][SLOT_W-1:0] first_slot;
    logic [GROUPS-1:0] any;

    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        word[g] = words[v][g*SLOTS+:SLOTS];
        below[g] = slots_below(word[g]);
        first[g] = word[g] & ~below[g];
        first_slot[g] = slot_index(first[g]);
        any[g] = |word[g];
      end
    end

    // the pointer's group after the pointer
    logic [SLOTS-1:0] pointer_word;
    logic [SLOTS-1:0] upper;
    logic [SLOTS-1:0] upper_first;

    always_comb begin
      pointer_word = '0;
      for (int g = 0; g < GROUPS; g++) pointer_word |= pointer_group[g] ? word[g] : '0;
    end

    assign upper = pointer_word & slots_after;
    assign stay_after[v] = slots_below(upper);
    assign upper_first = upper & ~stay_after[v];
    assign stay_slot[v] = slot_index(upper_first);
    assign stay[v] = upper != '0;
    assign found[v] = any != '0;

    // Group level. A request after the pointer in its own group goes first, then the groups
    // above, then from the lowest group up, which ends at the pointer itself.
    logic [GROUPS-1:0] ahead;
    logic [GROUPS-1:0] ahead_below;
    logic [GROUPS-1:0] any_below;
    logic [GROUPS-1:0] other_pick;
    logic [GROUPS-1:0] gate;

    assign ahead = any & groups_after;
    assign ahead_below = groups_below(ahead);
    assign any_below = groups_below(any);
    assign other_pick = (ahead != '0) ? ahead & ~ahead_below : any & ~any_below;
    assign other_group[v] = other_pick;
    assign other_after[v] = (ahead != '0) ? ahead_below : any_below;
    assign gate = stay[v] ? '0 : other_pick;

    // Only the pointer's group can have an upper request, so the two halves of the pick are
    // simply joined, and stay selects only the index and the masks.
    always_comb begin
      other_slot[v] = '0;
      other_slots_after[v] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        next_onehot[v][g*SLOTS+:SLOTS] = (pointer_group[g] ? upper_first : '0) |
            (gate[g] ? first[g] : '0);
        other_slot[v] |= other_pick[g] ? first_slot[g] : '0;
        other_slots_after[v] |= other_pick[g] ? below[g] : '0;
      end
    end
  end

  // The pointer starts at the last tag, so the first search starts at tag 0.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= 1'b0;
      index <= '1;
      onehot <= '0;
      pointer_group <= GROUPS'(1) << (GROUPS - 1);
      groups_after <= '0;
      slots_after <= '0;
    end else if (!hold) begin
      valid  <= found[use_alt];
      onehot <= next_onehot[use_alt];
      if (stay[use_alt]) begin
        index[SLOT_W-1:0] <= stay_slot[use_alt];
        slots_after <= stay_after[use_alt];
      end else if (found[use_alt]) begin
        index <= {group_index(other_group[use_alt]), other_slot[use_alt]};
        pointer_group <= other_group[use_alt];
        groups_after <= other_after[use_alt];
        slots_after <= other_slots_after[use_alt];
      end
    end
  end

endmodule

// Lowest set bit of a word, as a one-hot word and an index, and the positions above it. Every
// group finds its own lowest bit while the group level finds the lowest group, and the two
// are joined by one AND per bit. A position lies above the lowest set bit exactly when some
// bit below it is set, so the mask comes from the same prefix terms.
module nk_npt_pick_first #(
    parameter  int unsigned TAGS    = 256,
    localparam int unsigned IDX_W   = $clog2(TAGS),
    localparam int unsigned SLOT_W  = IDX_W / 2,
    localparam int unsigned GROUP_W = IDX_W - SLOT_W,
    localparam int unsigned SLOTS   = 2 ** SLOT_W,
    localparam int unsigned GROUPS  = 2 ** GROUP_W
) (
    input logic [TAGS-1:0] word,
    output logic found,
    output logic [TAGS-1:0] first,
    output logic [TAGS-1:0] above,
    output logic [IDX_W-1:0] index
);

  logic [GROUPS-1:0][SLOTS-1:0] slots;
  logic [GROUPS-1:0][SLOTS-1:0] slots_below;
  logic [GROUPS-1:0][SLOT_W-1:0] slot_first;
  logic [GROUPS-1:0] any;
  logic [GROUPS-1:0] groups_below;
  logic [GROUPS-1:0] group_first;

  // within each group
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      slots[g] = word[g*SLOTS+:SLOTS];
      any[g] = |slots[g];
      for (int s = 0; s < SLOTS; s++) begin
        slots_below[g][s] = |(slots[g] & ((SLOTS'(1) << s) - 1'b1));
      end
      slot_first[g] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        slot_first[g] |= (slots[g][s] && !slots_below[g][s]) ? SLOT_W'(s) : '0;
      end
    end
  end

  // group level
  always_comb begin
    for (int g = 0; g < GROUPS; g++) groups_below[g] = |(any & ((GROUPS'(1) << g) - 1'b1));
  end

  assign group_first = any & ~groups_below;
  assign found = |any;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int s = 0; s < SLOTS; s++) begin
        first[g*SLOTS+s] = slots[g][s] && !slots_below[g][s] && !groups_below[g];
        above[g*SLOTS+s] = groups_below[g] || slots_below[g][s];
      end
    end
  end

  // index
  always_comb begin
    index = '0;
    for (int g = 0; g < GROUPS; g++) begin
      index |= group_first[g] ? {GROUP_W'(g), slot_first[g]} : '0;
    end
  end

endmodule

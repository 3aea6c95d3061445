// Record builder for one drained bin: a short record per nonzero word when fewer than five
// words are nonzero, else one full record of five slots. Which word goes to which short record
// is planned ahead by the drain, as a one-hot pick per record.
module nk_compact
  import nk_pkg::*;
#(
    localparam int unsigned SHORT_MAX = 4
) (
    input logic [BITMAP_WORDS-1:0][63:0] words,
    input logic [KEY_W-1:0] key,
    input logic [7:0] epoch_tag,
    input logic [SHORT_MAX-1:0][BITMAP_WORDS-1:0] pick,
    input logic full,

    output logic [4:0][127:0] slots
);

  localparam logic [1:0] TYPE_SHORT = 2'd1;
  localparam logic [1:0] TYPE_FULL = 2'd2;

  logic [WIN_IDX_W-1:0] window;
  logic [REGION_W-1:0] region;
  logic [4:0][127:0] short_slots;

  assign window = key[KEY_W-1:REGION_W];
  assign region = key[REGION_W-1:0];

  // short records, packed to the low slots
  always_comb begin
    short_slots = '0;
    for (int s = 0; s < SHORT_MAX; s++) begin
      for (int w = 0; w < BITMAP_WORDS; w++) begin
        if (pick[s][w]) begin
          short_slots[s] |= {words[w], 5'd0, region, epoch_tag, window, 3'(w), TYPE_SHORT};
        end
      end
    end
  end

  always_comb begin
    if (full) begin
      slots[0] = {64'd0, 5'd0, region, epoch_tag, window, 3'd0, TYPE_FULL};
      for (int s = 1; s < 5; s++) begin
        slots[s] = {words[2*s-1], words[2*s-2]};
      end
    end else begin
      slots = short_slots;
    end
  end

endmodule

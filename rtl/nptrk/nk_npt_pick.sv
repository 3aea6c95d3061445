// Registered round-robin pick of one tag from a request word. The search starts after the last
// pick and wraps, so a tag that keeps requesting is picked before any other tag is picked twice.
// We keep the pointer as a mask of the tags after it and search the word twice, once under
// the mask and once whole, and take the first search if it finds anything. Each search finds
// the lowest request of every group and of the group level side by side, so no pointer mux
// or index compare lies ahead of it. A hold keeps the pick and the pointer for another cycle.
module nk_npt_pick #(
    parameter  int unsigned TAGS  = 256,
    localparam int unsigned IDX_W = $clog2(TAGS)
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

  // tags after the last pick
  logic [TAGS-1:0] after;

  // Four searches: each request word under the pointer's mask and whole. The late select
  // between the two words only chooses among finished results, so its fan-out stays off the
  // searches.
  logic [3:0][TAGS-1:0] words;
  logic [3:0] found;
  logic [3:0][TAGS-1:0] first;
  logic [3:0][TAGS-1:0] above;
  logic [3:0][IDX_W-1:0] first_index;

  assign words = {req_alt, req_alt & after, req, req & after};

  for (genvar w = 0; w < 4; w++) begin : g_search
    nk_npt_pick_first #(
        .TAGS(TAGS)
    ) u_first (
        .word(words[w]),
        .found(found[w]),
        .first(first[w]),
        .above(above[w]),
        .index(first_index[w])
    );
  end

  // per request word: after the pointer if anything is there, else from tag 0
  logic [1:0] pick_found;
  logic [1:0][TAGS-1:0] pick_first;
  logic [1:0][TAGS-1:0] pick_above;
  logic [1:0][IDX_W-1:0] pick_index;

  for (genvar v = 0; v < 2; v++) begin : g_word
    logic upper;

    assign upper = found[2*v];
    assign pick_found[v] = found[2*v+1];
    assign pick_first[v] = upper ? first[2*v] : first[2*v+1];
    assign pick_above[v] = upper ? above[2*v] : above[2*v+1];
    assign pick_index[v] = upper ? first_index[2*v] : first_index[2*v+1];
  end

  // The pointer starts at the last tag, so the first search starts at tag 0. With nothing
  // found the pointer stays where it was.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= 1'b0;
      index <= '1;
      onehot <= '0;
      after <= '0;
    end else if (!hold) begin
      valid  <= pick_found[use_alt];
      onehot <= pick_first[use_alt];
      if (pick_found[use_alt]) begin
        index <= pick_index[use_alt];
        after <= pick_above[use_alt];
      end
    end
  end

endmodule

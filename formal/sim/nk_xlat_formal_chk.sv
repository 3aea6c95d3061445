// Simulation twins of the epoch attribution proof, for every guest
module nk_xlat_formal_chk
  import nk_pkg::*;
#(
    parameter bit TRACK_EN = 1'b0,
    localparam int unsigned STAGES = 5
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_sop,
    input logic in_eop,
    input logic [MAX_GUESTS-1:0] in_parity,
    input logic in_mwr,
    input logic desc_valid,
    input logic [GUEST_W-1:0] desc_guest,
    input logic desc_parity,
    input logic pend_inc,
    input logic [GUEST_W-1:0] pend_inc_guest,
    input logic pend_inc_parity,
    input logic pend_drop,
    input logic [GUEST_W-1:0] pend_drop_guest,
    input logic pend_drop_parity,
    input logic [MAX_GUESTS-1:0][1:0] pipe_busy
);

  // each beat's TLP parity snapshot, carried from the translation input to the FP write
  logic [MAX_GUESTS-1:0] held_parity;
  logic held_mwr;
  logic [MAX_GUESTS-1:0] beat_parity;
  logic beat_mwr;
  logic [STAGES:1] line_valid;
  logic [STAGES:1] line_sop;
  logic [STAGES:1] line_eop;
  logic [STAGES:1][MAX_GUESTS-1:0] line_parity;
  logic [STAGES:1] line_mwr;
  logic [MAX_GUESTS-1:0][1:0] busy_expected;

  assign beat_parity = in_sop ? in_parity : held_parity;
  assign beat_mwr = in_sop ? in_mwr : held_mwr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_parity <= '0;
      held_mwr <= 1'b0;
      line_valid <= '0;
    end else begin
      if (in_valid && in_sop) begin
        held_parity <= in_parity;
        held_mwr <= in_mwr;
      end
      line_valid <= {line_valid[STAGES-1:1], in_valid};
    end
    line_sop <= {line_sop[STAGES-1:1], in_sop};
    line_eop <= {line_eop[STAGES-1:1], in_eop};
    line_parity <= {line_parity[STAGES-1:1], beat_parity};
    line_mwr <= {line_mwr[STAGES-1:1], beat_mwr};
  end

  always_comb begin
    busy_expected = '0;
    for (int g = 0; g < MAX_GUESTS; g++) begin
      if (in_valid && beat_mwr) busy_expected[g][beat_parity[g]] = 1'b1;
      for (int k = 1; k <= STAGES; k++) begin
        if (line_valid[k] && line_mwr[k]) busy_expected[g][line_parity[k][g]] = 1'b1;
      end
    end
  end

  if (TRACK_EN) begin : g_track
    a_descriptor_parity_attributed :
    assert property (@(posedge clk) disable iff (!rst_n)
        !desc_valid || (line_valid[STAGES] && line_eop[STAGES] &&
        desc_parity == line_parity[STAGES][desc_guest]));

    a_pending_parity_attributed :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!pend_inc || (line_valid[STAGES] && line_sop[STAGES] &&
        pend_inc_parity == line_parity[STAGES][pend_inc_guest])) &&
        (!pend_drop || (line_valid[STAGES] && line_eop[STAGES] &&
        pend_drop_parity == line_parity[STAGES][pend_drop_guest])));

    a_pipe_busy_covers_writes :
    assert property (@(posedge clk) disable iff (!rst_n) pipe_busy == busy_expected);
  end

endmodule

bind nk_xlat nk_xlat_formal_chk #(
    .TRACK_EN(TRACK_EN)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(ing.valid[0]),
    .in_sop(ing.sop[0]),
    .in_eop(ing.eop[0]),
    .in_parity(ing.parity),
    .in_mwr(ing.hdr[0].kind == TK_MWR),
    .desc_valid(desc.valid[0]),
    .desc_guest(desc.guest[0]),
    .desc_parity(desc.parity[0]),
    .pend_inc(desc.pend_inc[0]),
    .pend_inc_guest(desc.pend_inc_guest[0]),
    .pend_inc_parity(desc.pend_inc_parity[0]),
    .pend_drop(desc.pend_drop[0]),
    .pend_drop_guest(desc.pend_drop_guest[0]),
    .pend_drop_parity(desc.pend_drop_parity[0]),
    .pipe_busy(desc.pipe_busy)
);

// Write side of a forwarded queue (FP or FC). Beats are stored as they come, with the TLP's
// data credits on every beat. A TLP with more beats than its Length field allows is closed
// at the last beat that the Length allows, marked bad so that it leaves with nullify, and
// its extra beats are dropped. RX framing finds such a TLP only at its real last beat, and
// without the trim it could hold more beats than the returned credits pay for. In the x16
// build the lanes of a beat are trimmed in order, so lane 1 sees the count lane 0 leaves.
module nk_egress_trim
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] valid,
    input logic [LANES-1:0] sop,
    input logic [LANES-1:0] eop,
    input logic [LANES-1:0][DATA_W-1:0] data,
    input logic [LANES-1:0][DW_CNT_W-1:0] dw_count,
    input logic [LANES-1:0][10:0] payload_dw,
    input logic [LANES-1:0] bad,
    input logic [LANES-1:0] tracked,
    output logic [LANES-1:0] write,
    output beat_t [LANES-1:0] beat
);

  // beats the Length still allows, data credits and drop state of the open TLP
  typedef struct packed {
    logic [6:0] beats_left;
    logic [CR_DATA_W-1:0] need;
    logic dropping;
  } trim_t;

  trim_t state;
  trim_t [LANES-1:0] seen;
  trim_t after_beat;
  logic [LANES-1:0][6:0] allowed;
  logic [LANES-1:0] at_limit;
  logic [LANES-1:0] cut;

  // beats the Length allows, counted down from the first beat
  always_comb begin
    after_beat = state;
    for (int l = 0; l < LANES; l++) begin
      seen[l] = after_beat;
      allowed[l] = tlp_beats(payload_dw[l]);
      at_limit[l] = sop[l] ? (allowed[l] == 7'd1) : (seen[l].beats_left == 7'd1);
      cut[l] = at_limit[l] && !eop[l];
      write[l] = valid[l] && (sop[l] || !seen[l].dropping);

      if (valid[l]) begin
        if (sop[l]) begin
          after_beat.beats_left = allowed[l] - 7'd1;
          after_beat.need = data_credits(payload_dw[l]);
          after_beat.dropping = cut[l];
        end else begin
          after_beat.beats_left = seen[l].beats_left - 7'(!seen[l].dropping);
          after_beat.dropping   = (seen[l].dropping || cut[l]) && !eop[l];
        end
      end

      beat[l].sop = sop[l];
      beat[l].eop = eop[l] || cut[l];
      beat[l].bad = (eop[l] && bad[l]) || cut[l];
      beat[l].tracked = eop[l] && tracked[l];
      beat[l].need = sop[l] ? data_credits(payload_dw[l]) : seen[l].need;
      beat[l].dw_count = dw_count[l];
      beat[l].data = data[l];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '0;
    end else begin
      state <= after_beat;
    end
  end

endmodule

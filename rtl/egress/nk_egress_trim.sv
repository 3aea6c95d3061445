// Write side of a forwarded queue (FP or FC). Beats are stored as they come, with the TLP's
// data credits on every beat. A TLP with more beats than its Length field allows is closed
// at the last beat that the Length allows, marked bad so that it leaves with nullify, and
// its extra beats are dropped. RX framing finds such a TLP only at its real last beat, and
// without the trim it could hold more beats than the returned credits pay for.
module nk_egress_trim
  import nk_pkg::*;
  import nk_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic sop,
    input logic eop,
    input logic [DATA_W-1:0] data,
    input logic [DW_CNT_W-1:0] dw_count,
    input logic [10:0] payload_dw,
    input logic bad,
    input logic tracked,
    output logic write,
    output beat_t beat
);

  logic [6:0] beats_left;
  logic [CR_DATA_W-1:0] need;
  logic dropping;
  logic [6:0] allowed;
  logic at_limit;
  logic cut;

  // beats the Length allows, counted down from the first beat
  assign allowed = tlp_beats(payload_dw);
  assign at_limit = sop ? (allowed == 7'd1) : (beats_left == 7'd1);
  assign cut = at_limit && !eop;
  assign write = valid && (sop || !dropping);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left <= '0;
      need <= '0;
      dropping <= 1'b0;
    end else if (valid) begin
      if (sop) begin
        beats_left <= allowed - 7'd1;
        need <= data_credits(payload_dw);
        dropping <= cut;
      end else begin
        beats_left <= beats_left - 7'(!dropping);
        dropping   <= (dropping || cut) && !eop;
      end
    end
  end

  always_comb begin
    beat.sop = sop;
    beat.eop = eop || cut;
    beat.bad = (eop && bad) || cut;
    beat.tracked = eop && tracked;
    beat.need = sop ? data_credits(payload_dw) : need;
    beat.dw_count = dw_count;
    beat.data = data;
  end

endmodule

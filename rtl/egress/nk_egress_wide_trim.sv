// Write side of a forwarded queue in the x16 build: the x8 trim applied to the two halves of
// a beat in order. The high half sees the count that the low half leaves, so a TLP that starts
// in either half is closed at the last half its Length allows.
module nk_egress_wide_trim
  import nk_pkg::*;
  import nk_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] valid,
    input logic [1:0] sop,
    input logic [1:0] eop,
    input logic [1:0][DATA_W-1:0] data,
    input logic [1:0][DW_CNT_W-1:0] dw_count,
    input logic [1:0][10:0] payload_dw,
    input logic [1:0] bad,
    input logic [1:0] tracked,
    output logic [1:0] write,
    output beat_t [1:0] half
);

  // count of halves the Length still allows, data credits and drop state of the open TLP
  typedef struct packed {
    logic [6:0] left;
    logic [CR_DATA_W-1:0] need;
    logic dropping;
  } trim_t;

  function automatic trim_t advance(input trim_t earlier, input logic lane_valid,
                                    input logic lane_sop, input logic lane_eop,
                                    input logic [10:0] lane_payload_dw);
    trim_t next;
    logic [6:0] allowed;
    logic cut;
    allowed = tlp_beats(lane_payload_dw);
    cut = (lane_sop ? (allowed == 7'd1) : (earlier.left == 7'd1)) && !lane_eop;
    next = earlier;
    if (lane_valid) begin
      if (lane_sop) begin
        next.left = allowed - 7'd1;
        next.need = data_credits(lane_payload_dw);
        next.dropping = cut;
      end else begin
        next.left = earlier.left - 7'(!earlier.dropping);
        next.dropping = (earlier.dropping || cut) && !lane_eop;
      end
    end
    return next;
  endfunction

  trim_t state;
  trim_t after_low;
  trim_t after_high;
  trim_t [1:0] seen;

  assign after_low = advance(state, valid[0], sop[0], eop[0], payload_dw[0]);
  assign after_high = advance(after_low, valid[1], sop[1], eop[1], payload_dw[1]);
  assign seen[0] = state;
  assign seen[1] = after_low;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      logic [6:0] allowed;
      logic cut;
      allowed = tlp_beats(payload_dw[l]);
      cut = (sop[l] ? (allowed == 7'd1) : (seen[l].left == 7'd1)) && !eop[l];
      write[l] = valid[l] && (sop[l] || !seen[l].dropping);
      half[l].sop = sop[l];
      half[l].eop = eop[l] || cut;
      half[l].bad = (eop[l] && bad[l]) || cut;
      half[l].tracked = eop[l] && tracked[l];
      half[l].need = sop[l] ? data_credits(payload_dw[l]) : seen[l].need;
      half[l].dw_count = dw_count[l];
      half[l].data = data[l];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '0;
    end else begin
      state <= after_high;
    end
  end

endmodule

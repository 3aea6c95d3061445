// RX framing checks: controller stream rules, ingress half structure, tracked-credit counts
module nk_rx_frame_chk
  import nk_pkg::*;
#(
    parameter int unsigned LANES = 1,
    parameter int unsigned TRK_CNT_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic [LANES-1:0] rx_valid,
    input logic [LANES-1:0] rx_sop,
    input logic [LANES-1:0] rx_eop,
    input logic [LANES-1:0] ing_valid,
    input logic [LANES-1:0] ing_sop,
    input logic [LANES-1:0] ing_eop,
    input logic [LANES-1:0] ing_bad,
    input logic [LANES-1:0] ing_hdr_err,
    input tlp_hdr_t [LANES-1:0] ing_hdr,
    input logic [LANES-1:0] ing_pfx_valid,
    input logic [LANES-1:0][PFX_W-1:0] ing_pfx,
    input err_event_t [LANES-1:0] err,
    input logic [TRK_CNT_W-1:0] fp_left_cnt,
    input logic [TRK_CNT_W-1:0] desc_left_cnt
);

  // TLP open ahead of each half, lane 0 first; entry LANES is the state after the beat
  logic rx_open;
  logic ing_open;
  logic [LANES:0] rx_open_at;
  logic [LANES:0] ing_open_at;

  always_comb begin
    rx_open_at[0]  = rx_open;
    ing_open_at[0] = ing_open;
    for (int lane = 0; lane < LANES; lane++) begin
      rx_open_at[lane+1]  = rx_valid[lane] ? !rx_eop[lane] : rx_open_at[lane];
      ing_open_at[lane+1] = ing_valid[lane] ? !ing_eop[lane] : ing_open_at[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      rx_open <= 1'b0;
    end else begin
      rx_open <= rx_open_at[LANES];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ing_open <= 1'b0;
    end else begin
      ing_open <= ing_open_at[LANES];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // controller: contiguous halves in lane order, one sop per TLP
    a_rx_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_open_at[lane] && link_up |-> rx_valid[lane])
    else $error("RX half %0d: gap inside a TLP", lane);

    a_rx_sop_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_valid[lane] && link_up |-> (rx_sop[lane] == !rx_open_at[lane]))
    else $error("RX half %0d: sop out of place", lane);

    // ingress interface
    a_ing_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n) ing_open_at[lane] |-> ing_valid[lane])
    else $error("ingress half %0d: gap inside a TLP", lane);

    a_ing_sop_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_valid[lane] |-> (ing_sop[lane] == !ing_open_at[lane]))
    else $error("ingress half %0d: sop out of place", lane);

    a_ing_hdr_err_sop :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_hdr_err[lane] |-> ing_valid[lane] && ing_sop[lane])
    else $error("ingress half %0d: hdr_err off the sop", lane);

    a_ing_bad_eop :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_bad[lane] |-> ing_valid[lane] && ing_eop[lane])
    else $error("ingress half %0d: bad off the eop", lane);

    a_err_with_beat :
    assert property (@(posedge clk) disable iff (!rst_n) err[lane].valid |-> ing_valid[lane])
    else $error("error event of half %0d without its half", lane);

    // prefixes: a completion with one never passes as good, and a report carries its TLP's
    a_cpl_prefix_malformed :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_valid[lane] && ing_sop[lane] && ing_pfx_valid[lane] &&
            ing_hdr[lane].kind inside {TK_CPL, TK_CPL_UNSUP} |-> ing_hdr_err[lane])
    else $error("ingress half %0d: completion with a prefix not flagged", lane);

    a_err_prefix :
    assert property (@(posedge clk) disable iff (!rst_n)
        err[lane].valid |-> err[lane].pfx_valid == ing_pfx_valid[lane] &&
            err[lane].pfx == (ing_pfx_valid[lane] ? ing_pfx[lane] : '0))
    else $error("error report of half %0d without its TLP's prefix", lane);
  end

  // both leave streams of tracked writes stay within the P header credits
  a_trk_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fp_left_cnt) <= LANES * RX_P_HDR_CREDITS &&
          32'(desc_left_cnt) <= LANES * RX_P_HDR_CREDITS)
  else $error("tracked-write leave counts overflow");

  a_trk_one_side :
  assert property (@(posedge clk) disable iff (!rst_n) fp_left_cnt == '0 || desc_left_cnt == '0)
  else $error("tracked-write leave counts both nonzero");

endmodule

bind nk_rx_frame nk_rx_frame_chk #(
    .LANES(LANES),
    .TRK_CNT_W(TRK_CNT_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .link_up(cfg_own.link_up),
    .rx_valid(rx_valid),
    .rx_sop(rx_sop),
    .rx_eop(rx_eop),
    .ing_valid(out_valid),
    .ing_sop(out_sop),
    .ing_eop(out_eop),
    .ing_bad(out_bad),
    .ing_hdr_err(out_hdr_err),
    .ing_hdr(out_hdr),
    .ing_pfx_valid(out_pfx_valid),
    .ing_pfx(out_pfx),
    .err(err),
    .fp_left_cnt(fp_left_cnt),
    .desc_left_cnt(desc_left_cnt)
);

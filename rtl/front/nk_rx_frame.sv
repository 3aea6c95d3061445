// RX framing of one port. Beats are registered at the pins, the header is decoded and checked
// in the next cycle, and the beat leaves on the ingress interface from a second register. The
// payload length is checked against the header at the last beat, a link drop closes an open
// TLP with a bad last beat, and freed buffer space goes back to the controller as credits.
// With two lanes each half of the beat has its own decode and checks, and a TLP that is open
// at the end of a half continues in the next half in lane order.
module nk_rx_frame
  import nk_pkg::*;
#(
    parameter side_e SIDE = SIDE_H,
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] rx_valid,
    input logic [LANES-1:0] rx_sop,
    input logic [LANES-1:0] rx_eop,
    input logic [LANES*DATA_W-1:0] rx_data,
    input logic [LANES*DW_CNT_W-1:0] rx_dw_count,
    input logic [LANES-1:0] rx_prefix_valid,
    input logic [LANES*PFX_W-1:0] rx_prefix,
    output logic [CR_HDR_W-1:0] rx_cr_p_hdr,
    output logic [CR_DATA_W-1:0] rx_cr_p_data,
    output logic [CR_HDR_W-1:0] rx_cr_np_hdr,
    output logic [CR_DATA_W-1:0] rx_cr_np_data,
    output logic [CR_HDR_W-1:0] rx_cr_cpl_hdr,
    output logic [CR_DATA_W-1:0] rx_cr_cpl_data,
    // only the link, size and BAR fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_side_t cfg_own,
    input cfg_side_t cfg_peer,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic contained,
    // low while the initialization sweeps after reset run, holding back every RX credit
    input logic credits_open,
    // tracker state snapshotted with each beat that starts a TLP; zero on the host side
    input logic [MAX_GUESTS-1:0] epoch_parity,
    input logic [MAX_GUESTS-1:0] track_enable,
    input cr_rel_t cr_rel_xlat,
    input cr_rel_t cr_rel_egress,
    input cr_rel_t cr_rel_local,
    input cr_rel_t cr_rel_cpl,
    input logic [LANES-1:0] trk_fp_left,
    input logic [LANES-1:0] desc_left,
    nk_ing_if.src ing,
    output err_event_t [LANES-1:0] err
);

  localparam logic [1:0] CLASS_P = 2'd0;
  localparam logic [1:0] CLASS_NP = 2'd1;
  localparam logic [1:0] CLASS_CPL = 2'd2;
  localparam int unsigned HDR_REL_W = 4;
  localparam int unsigned DATA_REL_W = 10;
  localparam int unsigned TRK_CNT_W = $clog2(LANES * RX_P_HDR_CREDITS + 1) + 1;
  localparam int unsigned TRK_REL_W = $clog2(LANES + 1);
  localparam logic [6:0] BEAT_IDX_MAX = 7'h7F;

  logic link_up;

  assign link_up = cfg_own.link_up;

  // input register; a beat counts only if the link was up when it was sampled
  logic [LANES-1:0] in_valid;
  logic in_link;
  logic [LANES-1:0] in_sop;
  logic [LANES-1:0] in_eop;
  logic [LANES-1:0][DATA_W-1:0] in_data;
  logic [LANES-1:0][DW_CNT_W-1:0] in_dw_count;
  logic [LANES-1:0] in_pfx_valid;
  logic [LANES-1:0][PFX_W-1:0] in_pfx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= '0;
      in_link  <= 1'b0;
    end else begin
      in_valid <= rx_valid & {LANES{link_up}};
      in_link  <= link_up;
    end
  end

  always_ff @(posedge clk) begin
    in_sop <= rx_sop;
    in_eop <= rx_eop;
    in_data <= rx_data;
    in_dw_count <= rx_dw_count;
    in_pfx_valid <= rx_prefix_valid;
    in_pfx <= rx_prefix;
  end

  // header decode, one per half
  tlp_hdr_t [LANES-1:0] dec_hdr;
  logic [LANES-1:0][10:0] dec_payload_dw;
  logic [LANES-1:0][1:0] dec_class;
  logic [LANES-1:0] dec_reg_hit;
  logic [LANES-1:0] dec_hdr_err;
  err_type_e [LANES-1:0] dec_hdr_err_type;
  logic [LANES-1:0] dec_poisoned_cpl;
  logic [LANES-1:0][6:0] dec_last_idx;
  logic [LANES-1:0][DW_CNT_W-1:0] dec_last_dw;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_decode
    nk_rx_decode u_decode (
        .hdr_raw(in_data[lane][HDR_W-1:0]),
        .pfx_valid(in_pfx_valid[lane]),
        .own_max_payload(cfg_own.max_payload),
        .own_mem_space_en(cfg_own.mem_space_en),
        .own_reg_bar_base(cfg_own.reg_bar_base),
        .peer_max_payload(cfg_peer.max_payload),
        .peer_max_read_req(cfg_peer.max_read_req),
        .contained(contained),
        .hdr(dec_hdr[lane]),
        .payload_dw(dec_payload_dw[lane]),
        .cr_class(dec_class[lane]),
        .reg_hit(dec_reg_hit[lane]),
        .hdr_err(dec_hdr_err[lane]),
        .hdr_err_type(dec_hdr_err_type[lane]),
        .poisoned_cpl(dec_poisoned_cpl[lane]),
        .exp_last_idx(dec_last_idx[lane]),
        .exp_last_dw(dec_last_dw[lane])
    );
  end

  // TLP state at the end of a beat; after a link drop nothing is open, so beats wait for the
  // next sop
  logic tlp_open;
  logic [6:0] beat_idx;
  logic [6:0] last_idx;
  logic [DW_CNT_W-1:0] last_dw;
  logic [HDR_W-1:0] cur_hdr;
  logic cur_reported;

  // The TLP that half l continues is the one left open by the half below it, or by the last
  // beat for lane 0. Entry l of each *_at vector is that TLP's state ahead of half l.
  logic [LANES:0] open_at;
  logic [LANES:0][6:0] idx_at;
  logic [LANES:0][6:0] last_idx_at;
  logic [LANES:0][DW_CNT_W-1:0] last_dw_at;
  logic [LANES:0] reported_at;
  logic [LANES:0][HDR_W-1:0] hdr_at;
  logic [LANES:0] pfx_valid_at;
  logic [LANES:0][PFX_W-1:0] pfx_at;

  logic [LANES-1:0] take;
  logic [LANES-1:0] take_sop;
  logic close_now;
  logic [LANES-1:0][6:0] idx_now;
  logic [LANES-1:0][6:0] last_idx_now;
  logic [LANES-1:0][DW_CNT_W-1:0] last_dw_now;
  logic [LANES-1:0] length_bad;

  // output register
  logic [LANES-1:0] out_valid;
  logic [LANES-1:0] out_sop;
  logic [LANES-1:0] out_eop;
  logic [LANES-1:0] out_bad;
  logic [LANES-1:0] out_hdr_err;
  err_type_e [LANES-1:0] out_hdr_err_type;
  logic [LANES-1:0] out_reg_hit;
  logic [MAX_GUESTS-1:0] out_parity;
  logic [MAX_GUESTS-1:0] out_track_en;
  logic [LANES-1:0] out_pfx_valid;
  logic [LANES-1:0][PFX_W-1:0] out_pfx;
  logic [LANES-1:0][DATA_W-1:0] out_data;
  logic [LANES-1:0][DW_CNT_W-1:0] out_dw_count;
  tlp_hdr_t [LANES-1:0] out_hdr;
  logic [LANES-1:0][10:0] out_payload_dw;
  err_event_t [LANES-1:0] err_next;

  assign open_at[0] = tlp_open;
  assign idx_at[0] = beat_idx;
  assign last_idx_at[0] = last_idx;
  assign last_dw_at[0] = last_dw;
  assign reported_at[0] = cur_reported;
  assign hdr_at[0] = cur_hdr;
  assign pfx_valid_at[0] = out_pfx_valid[LANES-1];
  assign pfx_at[0] = out_pfx[LANES-1];

  assign close_now = tlp_open && !in_link;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign take[lane] = in_valid[lane] && (in_sop[lane] || open_at[lane]);
    assign take_sop[lane] = take[lane] && in_sop[lane];

    assign idx_now[lane] = in_sop[lane] ? 7'd0 :
        ((idx_at[lane] == BEAT_IDX_MAX) ? BEAT_IDX_MAX : idx_at[lane] + 7'd1);
    assign last_idx_now[lane] = in_sop[lane] ? dec_last_idx[lane] : last_idx_at[lane];
    assign last_dw_now[lane] = in_sop[lane] ? dec_last_dw[lane] : last_dw_at[lane];
    assign length_bad[lane] = (idx_now[lane] != last_idx_now[lane]) ||
        (in_dw_count[lane] != last_dw_now[lane]);

    assign open_at[lane+1] = take[lane] ? !in_eop[lane] : open_at[lane];
    assign idx_at[lane+1] = take[lane] ? idx_now[lane] : idx_at[lane];
    assign last_idx_at[lane+1] = take_sop[lane] ? dec_last_idx[lane] : last_idx_at[lane];
    assign last_dw_at[lane+1] = take_sop[lane] ? dec_last_dw[lane] : last_dw_at[lane];
    assign reported_at[lane+1] = take_sop[lane] ? dec_hdr_err[lane] : reported_at[lane];
    assign hdr_at[lane+1] = take_sop[lane] ? in_data[lane][HDR_W-1:0] : hdr_at[lane];
    assign pfx_valid_at[lane+1] = take_sop[lane] ? in_pfx_valid[lane] : pfx_valid_at[lane];
    assign pfx_at[lane+1] = take_sop[lane] ? in_pfx[lane] : pfx_at[lane];

    // one report per half, in the order header error, length, poisoned completion
    always_comb begin
      err_next[lane] = '0;
      err_next[lane].side = SIDE;
      err_next[lane].hdr = hdr_at[lane+1];
      err_next[lane].pfx_valid = pfx_valid_at[lane+1];
      err_next[lane].pfx = pfx_valid_at[lane+1] ? pfx_at[lane+1] : '0;
      if (take_sop[lane] && dec_hdr_err[lane]) begin
        err_next[lane].valid = 1'b1;
        err_next[lane].etype = dec_hdr_err_type[lane];
      end else if (take[lane] && in_eop[lane] && length_bad[lane] &&
                   (in_sop[lane] || !reported_at[lane])) begin
        err_next[lane].valid = 1'b1;
        err_next[lane].etype = ERR_MALFORMED;
      end else if (take_sop[lane] && dec_poisoned_cpl[lane]) begin
        err_next[lane].valid = 1'b1;
        err_next[lane].etype = ERR_POISONED_CPL;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tlp_open <= 1'b0;
      beat_idx <= '0;
      last_idx <= '0;
      last_dw <= '0;
      cur_reported <= 1'b0;
    end else begin
      if (!in_link) begin
        tlp_open <= 1'b0;
      end else begin
        tlp_open <= open_at[LANES];
        beat_idx <= idx_at[LANES];
        last_idx <= last_idx_at[LANES];
        last_dw <= last_dw_at[LANES];
        cur_reported <= reported_at[LANES];
      end
    end
  end

  always_ff @(posedge clk) begin
    cur_hdr <= hdr_at[LANES];
  end

  // A link drop closes the open TLP in the low half, because its next half would have been
  // the first half of the beat that was sampled with the link down.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
      out_sop <= '0;
      out_eop <= '0;
      out_bad <= '0;
      out_hdr_err <= '0;
      out_hdr_err_type <= '{default: ERR_MALFORMED};
      out_reg_hit <= '0;
      out_parity <= '0;
      out_track_en <= '0;
      out_pfx_valid <= '0;
      err <= '0;
    end else begin
      out_valid <= take | LANES'(close_now);
      out_sop <= take_sop;
      out_eop <= LANES'(close_now) | (take & in_eop);
      out_bad <= LANES'(close_now) | (take & in_eop & length_bad);
      out_hdr_err <= take_sop & dec_hdr_err;
      out_hdr_err_type <= dec_hdr_err_type;
      out_reg_hit <= take_sop & dec_reg_hit;
      if (take_sop != '0) begin
        out_parity   <= epoch_parity;
        out_track_en <= track_enable;
      end
      out_pfx_valid <= pfx_valid_at[LANES:1];
      err <= err_next;
    end
  end

  // the closing beat after a link drop carries no payload that counts
  always_ff @(posedge clk) begin
    out_data <= in_data;
    out_dw_count <= in_dw_count;
    if (close_now) out_dw_count[0] <= DW_CNT_W'(BEAT_DW);
    out_hdr <= dec_hdr;
    out_payload_dw <= dec_payload_dw;
    out_pfx <= pfx_at[LANES:1];
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_ing
    assign ing.valid[lane] = out_valid[lane];
    assign ing.sop[lane] = out_sop[lane];
    assign ing.eop[lane] = out_eop[lane];
    assign ing.data[lane] = out_data[lane];
    assign ing.dw_count[lane] = out_dw_count[lane];
    assign ing.bad[lane] = out_bad[lane];
    assign ing.hdr[lane] = out_hdr[lane];
    assign ing.payload_dw[lane] = out_payload_dw[lane];
    assign ing.reg_hit[lane] = out_reg_hit[lane];
    assign ing.hdr_err[lane] = out_hdr_err[lane];
    assign ing.hdr_err_type[lane] = out_hdr_err_type[lane];
    assign ing.pfx_valid[lane] = out_pfx_valid[lane];
    assign ing.pfx[lane] = out_pfx[lane];
  end
  assign ing.parity   = out_parity;
  assign ing.track_en = out_track_en;

  // tracked writes free their P header once both the FP entry and the descriptor have left
  logic [TRK_CNT_W-1:0] fp_left_cnt;
  logic [TRK_CNT_W-1:0] desc_left_cnt;
  logic [TRK_CNT_W-1:0] fp_left_sum;
  logic [TRK_CNT_W-1:0] desc_left_sum;
  logic [TRK_REL_W-1:0] trk_release;

  assign fp_left_sum   = fp_left_cnt + TRK_CNT_W'($countones(trk_fp_left));
  assign desc_left_sum = desc_left_cnt + TRK_CNT_W'($countones(desc_left));

  // One count is zero before the cycle, so the smaller sum is at most one pulse per lane.
  // With two lanes we compare the sums with each count capped at LANES, which gives the same
  // minimum and keeps the full-width compare off the release adders.
  if (LANES == 1) begin : g_trk_one
    assign trk_release = (fp_left_sum != '0) && (desc_left_sum != '0);
  end else begin : g_trk_lanes
    localparam int unsigned AVAIL_W = $clog2(2 * LANES + 1);

    logic [AVAIL_W-1:0] fp_avail;
    logic [AVAIL_W-1:0] desc_avail;

    assign fp_avail = ((fp_left_cnt > TRK_CNT_W'(LANES)) ? AVAIL_W'(LANES) :
                       AVAIL_W'(fp_left_cnt)) + AVAIL_W'($countones(
        trk_fp_left
    ));
    assign desc_avail = ((desc_left_cnt > TRK_CNT_W'(LANES)) ? AVAIL_W'(LANES) :
                         AVAIL_W'(desc_left_cnt)) + AVAIL_W'($countones(
        desc_left
    ));
    assign trk_release = TRK_REL_W'((fp_avail < desc_avail) ? fp_avail : desc_avail);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fp_left_cnt   <= '0;
      desc_left_cnt <= '0;
    end else begin
      fp_left_cnt   <= fp_left_sum - TRK_CNT_W'(trk_release);
      desc_left_cnt <= desc_left_sum - TRK_CNT_W'(trk_release);
    end
  end

  // releases from every unit that frees ingress buffers
  logic [ HDR_REL_W-1:0] rel_p_hdr;
  logic [DATA_REL_W-1:0] rel_p_data;
  logic [ HDR_REL_W-1:0] rel_np_hdr;
  logic [DATA_REL_W-1:0] rel_np_data;
  logic [ HDR_REL_W-1:0] rel_cpl_hdr;
  logic [DATA_REL_W-1:0] rel_cpl_data;

  assign rel_p_hdr = HDR_REL_W'(cr_rel_xlat.p_hdr) + HDR_REL_W'(cr_rel_egress.p_hdr) +
      HDR_REL_W'(cr_rel_local.p_hdr) + HDR_REL_W'(cr_rel_cpl.p_hdr) + HDR_REL_W'(trk_release);
  assign rel_p_data = DATA_REL_W'(cr_rel_xlat.p_data) + DATA_REL_W'(cr_rel_egress.p_data) +
      DATA_REL_W'(cr_rel_local.p_data) + DATA_REL_W'(cr_rel_cpl.p_data);
  assign rel_np_hdr = HDR_REL_W'(cr_rel_xlat.np_hdr) + HDR_REL_W'(cr_rel_egress.np_hdr) +
      HDR_REL_W'(cr_rel_local.np_hdr) + HDR_REL_W'(cr_rel_cpl.np_hdr);
  assign rel_np_data = DATA_REL_W'(cr_rel_xlat.np_data) + DATA_REL_W'(cr_rel_egress.np_data) +
      DATA_REL_W'(cr_rel_local.np_data) + DATA_REL_W'(cr_rel_cpl.np_data);
  assign rel_cpl_hdr = HDR_REL_W'(cr_rel_xlat.cpl_hdr) + HDR_REL_W'(cr_rel_egress.cpl_hdr) +
      HDR_REL_W'(cr_rel_local.cpl_hdr) + HDR_REL_W'(cr_rel_cpl.cpl_hdr);
  assign rel_cpl_data = DATA_REL_W'(cr_rel_xlat.cpl_data) + DATA_REL_W'(cr_rel_egress.cpl_data) +
      DATA_REL_W'(cr_rel_local.cpl_data) + DATA_REL_W'(cr_rel_cpl.cpl_data);

  // credit return per type, the buffers LANES times the package's
  logic [LANES-1:0][CR_DATA_W-1:0] take_data;
  logic [LANES-1:0] take_p;
  logic [LANES-1:0] take_np;
  logic [LANES-1:0] take_cpl;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_take
    assign take_data[lane] = data_credits(dec_payload_dw[lane]);
    assign take_p[lane] = take_sop[lane] && dec_class[lane] == CLASS_P;
    assign take_np[lane] = take_sop[lane] && dec_class[lane] == CLASS_NP;
    assign take_cpl[lane] = take_sop[lane] && dec_class[lane] == CLASS_CPL;
  end

  nk_rx_credit #(
      .LANES     (LANES),
      .HDR_TOTAL (LANES * RX_P_HDR_CREDITS),
      .DATA_TOTAL(LANES * RX_P_DATA_CREDITS),
      .HDR_INC_W (CR_HDR_W),
      .DATA_INC_W(CR_DATA_W),
      .HDR_REL_W (HDR_REL_W),
      .DATA_REL_W(DATA_REL_W)
  ) u_cr_p (
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up && credits_open),
      .pins_on(link_up && rst_n),
      .consume(take_p),
      .consume_data(take_data),
      .release_hdr(rel_p_hdr),
      .release_data(rel_p_data),
      .inc_hdr(rx_cr_p_hdr),
      .inc_data(rx_cr_p_data)
  );

  nk_rx_credit #(
      .LANES     (LANES),
      .HDR_TOTAL (LANES * RX_NP_HDR_CREDITS),
      .DATA_TOTAL(LANES * RX_NP_DATA_CREDITS),
      .HDR_INC_W (CR_HDR_W),
      .DATA_INC_W(CR_DATA_W),
      .HDR_REL_W (HDR_REL_W),
      .DATA_REL_W(DATA_REL_W)
  ) u_cr_np (
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up && credits_open),
      .pins_on(link_up && rst_n),
      .consume(take_np),
      .consume_data(take_data),
      .release_hdr(rel_np_hdr),
      .release_data(rel_np_data),
      .inc_hdr(rx_cr_np_hdr),
      .inc_data(rx_cr_np_data)
  );

  nk_rx_credit #(
      .LANES     (LANES),
      .HDR_TOTAL (LANES * RX_CPL_HDR_CREDITS),
      .DATA_TOTAL(LANES * RX_CPL_DATA_CREDITS),
      .HDR_INC_W (CR_HDR_W),
      .DATA_INC_W(CR_DATA_W),
      .HDR_REL_W (HDR_REL_W),
      .DATA_REL_W(DATA_REL_W)
  ) u_cr_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up && credits_open),
      .pins_on(link_up && rst_n),
      .consume(take_cpl),
      .consume_data(take_data),
      .release_hdr(rel_cpl_hdr),
      .release_data(rel_cpl_data),
      .inc_hdr(rx_cr_cpl_hdr),
      .inc_data(rx_cr_cpl_data)
  );

endmodule

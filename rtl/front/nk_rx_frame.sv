// RX framing of one port. Beats are registered at the pins, the header is decoded and checked
// in the next cycle, and the beat leaves on the ingress interface from a second register. The
// payload length is checked against the header at the last beat, a link drop closes an open
// TLP with a bad last beat, and freed buffer space goes back to the controller as credits.
module nk_rx_frame
  import nk_pkg::*;
#(
    parameter side_e SIDE = SIDE_H
) (
    input logic clk,
    input logic rst_n,
    input logic rx_valid,
    input logic rx_sop,
    input logic rx_eop,
    input logic [DATA_W-1:0] rx_data,
    input logic [DW_CNT_W-1:0] rx_dw_count,
    input logic rx_prefix_valid,
    input logic [PFX_W-1:0] rx_prefix,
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
    // tracker state snapshotted with each TLP; zero on the host side
    input logic [MAX_GUESTS-1:0] epoch_parity,
    input logic [MAX_GUESTS-1:0] track_enable,
    input cr_rel_t cr_rel_xlat,
    input cr_rel_t cr_rel_egress,
    input cr_rel_t cr_rel_local,
    input cr_rel_t cr_rel_cpl,
    input logic trk_fp_left,
    input logic desc_left,
    nk_ing_if.src ing,
    output err_event_t err
);

  localparam logic [1:0] CLASS_P = 2'd0;
  localparam logic [1:0] CLASS_NP = 2'd1;
  localparam logic [1:0] CLASS_CPL = 2'd2;
  localparam int unsigned HDR_REL_W = 4;
  localparam int unsigned DATA_REL_W = 10;
  localparam int unsigned TRK_CNT_W = $clog2(RX_P_HDR_CREDITS + 1) + 1;
  localparam logic [6:0] BEAT_IDX_MAX = 7'h7F;

  logic link_up;

  assign link_up = cfg_own.link_up;

  // input register; a beat counts only if the link was up when it was sampled
  logic in_valid;
  logic in_link;
  logic in_sop;
  logic in_eop;
  logic [DATA_W-1:0] in_data;
  logic [DW_CNT_W-1:0] in_dw_count;
  logic in_pfx_valid;
  logic [PFX_W-1:0] in_pfx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_link  <= 1'b0;
    end else begin
      in_valid <= rx_valid && link_up;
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

  // header decode
  tlp_hdr_t dec_hdr;
  logic [10:0] dec_payload_dw;
  logic [1:0] dec_class;
  logic dec_reg_hit;
  logic dec_hdr_err;
  err_type_e dec_hdr_err_type;
  logic dec_poisoned_cpl;
  logic [6:0] dec_last_idx;
  logic [DW_CNT_W-1:0] dec_last_dw;

  nk_rx_decode u_decode (
      .hdr_raw(in_data[HDR_W-1:0]),
      .pfx_valid(in_pfx_valid),
      .own_max_payload(cfg_own.max_payload),
      .own_mem_space_en(cfg_own.mem_space_en),
      .own_reg_bar_base(cfg_own.reg_bar_base),
      .peer_max_payload(cfg_peer.max_payload),
      .peer_max_read_req(cfg_peer.max_read_req),
      .contained(contained),
      .hdr(dec_hdr),
      .payload_dw(dec_payload_dw),
      .cr_class(dec_class),
      .reg_hit(dec_reg_hit),
      .hdr_err(dec_hdr_err),
      .hdr_err_type(dec_hdr_err_type),
      .poisoned_cpl(dec_poisoned_cpl),
      .exp_last_idx(dec_last_idx),
      .exp_last_dw(dec_last_dw)
  );

  // TLP state; after a link drop nothing is open, so beats wait for the next sop
  logic tlp_open;
  logic [6:0] beat_idx;
  logic [6:0] last_idx;
  logic [DW_CNT_W-1:0] last_dw;
  logic [HDR_W-1:0] cur_hdr;
  logic cur_reported;

  logic take;
  logic take_sop;
  logic close_now;
  logic [6:0] idx_now;
  logic [6:0] last_idx_now;
  logic [DW_CNT_W-1:0] last_dw_now;
  logic length_bad;

  assign take = in_valid && (in_sop || tlp_open);
  assign take_sop = take && in_sop;
  assign close_now = tlp_open && !in_link;

  assign idx_now = in_sop ? 7'd0 : ((beat_idx == BEAT_IDX_MAX) ? BEAT_IDX_MAX : beat_idx + 7'd1);
  assign last_idx_now = in_sop ? dec_last_idx : last_idx;
  assign last_dw_now = in_sop ? dec_last_dw : last_dw;
  assign length_bad = (idx_now != last_idx_now) || (in_dw_count != last_dw_now);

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
      end else if (take) begin
        tlp_open <= !in_eop;
        beat_idx <= idx_now;
        if (in_sop) begin
          last_idx <= dec_last_idx;
          last_dw <= dec_last_dw;
          cur_reported <= dec_hdr_err;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_sop) cur_hdr <= in_data[HDR_W-1:0];
  end

  // output register
  logic out_valid;
  logic out_sop;
  logic out_eop;
  logic out_bad;
  logic out_hdr_err;
  err_type_e out_hdr_err_type;
  logic out_reg_hit;
  logic [MAX_GUESTS-1:0] out_parity;
  logic [MAX_GUESTS-1:0] out_track_en;
  logic out_pfx_valid;
  logic [PFX_W-1:0] out_pfx;
  logic [DATA_W-1:0] out_data;
  logic [DW_CNT_W-1:0] out_dw_count;
  tlp_hdr_t out_hdr;
  logic [10:0] out_payload_dw;
  err_event_t err_next;

  always_comb begin
    err_next = '0;
    err_next.side = SIDE;
    err_next.hdr = take_sop ? in_data[HDR_W-1:0] : cur_hdr;
    err_next.pfx_valid = take_sop ? in_pfx_valid : out_pfx_valid;
    err_next.pfx = err_next.pfx_valid ? (take_sop ? in_pfx : out_pfx) : '0;
    if (take_sop && dec_hdr_err) begin
      err_next.valid = 1'b1;
      err_next.etype = dec_hdr_err_type;
    end else if (take && in_eop && length_bad && (in_sop || !cur_reported)) begin
      err_next.valid = 1'b1;
      err_next.etype = ERR_MALFORMED;
    end else if (take_sop && dec_poisoned_cpl) begin
      err_next.valid = 1'b1;
      err_next.etype = ERR_POISONED_CPL;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_sop <= 1'b0;
      out_eop <= 1'b0;
      out_bad <= 1'b0;
      out_hdr_err <= 1'b0;
      out_hdr_err_type <= ERR_MALFORMED;
      out_reg_hit <= 1'b0;
      out_parity <= '0;
      out_track_en <= '0;
      out_pfx_valid <= 1'b0;
      err <= '0;
    end else begin
      out_valid <= take || close_now;
      out_sop <= take_sop;
      out_eop <= close_now || (take && in_eop);
      out_bad <= close_now || (take && in_eop && length_bad);
      out_hdr_err <= take_sop && dec_hdr_err;
      out_hdr_err_type <= dec_hdr_err_type;
      out_reg_hit <= take_sop && dec_reg_hit;
      if (take_sop) begin
        out_parity <= epoch_parity;
        out_track_en <= track_enable;
        out_pfx_valid <= in_pfx_valid;
      end
      err <= err_next;
    end
  end

  // the closing beat after a link drop carries no payload that counts
  always_ff @(posedge clk) begin
    out_data <= in_data;
    out_dw_count <= close_now ? DW_CNT_W'(BEAT_DW) : in_dw_count;
    out_hdr <= dec_hdr;
    out_payload_dw <= dec_payload_dw;
    if (take_sop) out_pfx <= in_pfx;
  end

  assign ing.valid[0] = out_valid;
  assign ing.sop[0] = out_sop;
  assign ing.eop[0] = out_eop;
  assign ing.data[0] = out_data;
  assign ing.dw_count[0] = out_dw_count;
  assign ing.bad[0] = out_bad;
  assign ing.hdr[0] = out_hdr;
  assign ing.payload_dw[0] = out_payload_dw;
  assign ing.reg_hit[0] = out_reg_hit;
  assign ing.hdr_err[0] = out_hdr_err;
  assign ing.hdr_err_type[0] = out_hdr_err_type;
  assign ing.pfx_valid[0] = out_pfx_valid;
  assign ing.pfx[0] = out_pfx;
  assign ing.parity = out_parity;
  assign ing.track_en = out_track_en;

  // tracked writes free their P header once both the FP entry and the descriptor have left
  logic [TRK_CNT_W-1:0] fp_left_cnt;
  logic [TRK_CNT_W-1:0] desc_left_cnt;
  logic [TRK_CNT_W-1:0] fp_left_sum;
  logic [TRK_CNT_W-1:0] desc_left_sum;
  logic trk_release;

  assign fp_left_sum   = fp_left_cnt + TRK_CNT_W'(trk_fp_left);
  assign desc_left_sum = desc_left_cnt + TRK_CNT_W'(desc_left);
  assign trk_release   = (fp_left_sum != '0) && (desc_left_sum != '0);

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

  // credit return per type
  logic [CR_DATA_W-1:0] take_data;

  assign take_data = data_credits(dec_payload_dw);

  nk_rx_credit #(
      .HDR_TOTAL (RX_P_HDR_CREDITS),
      .DATA_TOTAL(RX_P_DATA_CREDITS),
      .HDR_INC_W (CR_HDR_W),
      .DATA_INC_W(CR_DATA_W),
      .HDR_REL_W (HDR_REL_W),
      .DATA_REL_W(DATA_REL_W)
  ) u_cr_p (
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up && credits_open),
      .consume(take_sop && dec_class == CLASS_P),
      .consume_data(take_data),
      .release_hdr(rel_p_hdr),
      .release_data(rel_p_data),
      .inc_hdr(rx_cr_p_hdr),
      .inc_data(rx_cr_p_data)
  );

  nk_rx_credit #(
      .HDR_TOTAL (RX_NP_HDR_CREDITS),
      .DATA_TOTAL(RX_NP_DATA_CREDITS),
      .HDR_INC_W (CR_HDR_W),
      .DATA_INC_W(CR_DATA_W),
      .HDR_REL_W (HDR_REL_W),
      .DATA_REL_W(DATA_REL_W)
  ) u_cr_np (
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up && credits_open),
      .consume(take_sop && dec_class == CLASS_NP),
      .consume_data(take_data),
      .release_hdr(rel_np_hdr),
      .release_data(rel_np_data),
      .inc_hdr(rx_cr_np_hdr),
      .inc_data(rx_cr_np_data)
  );

  nk_rx_credit #(
      .HDR_TOTAL (RX_CPL_HDR_CREDITS),
      .DATA_TOTAL(RX_CPL_DATA_CREDITS),
      .HDR_INC_W (CR_HDR_W),
      .DATA_INC_W(CR_DATA_W),
      .HDR_REL_W (HDR_REL_W),
      .DATA_REL_W(DATA_REL_W)
  ) u_cr_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up && credits_open),
      .consume(take_sop && dec_class == CLASS_CPL),
      .consume_data(take_data),
      .release_hdr(rel_cpl_hdr),
      .release_data(rel_cpl_data),
      .inc_hdr(rx_cr_cpl_hdr),
      .inc_data(rx_cr_cpl_data)
  );

endmodule

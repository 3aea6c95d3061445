// Nikko-NTB top level. Two PCIe transaction-layer ports, host (H) and chassis (C), joined
// through windowed translation, per-port egress queues with ordering stamps, one non-posted
// tracker per direction and, when TRACKER_EN is set, the dirty-page tracker on inbound writes.
// Directions are named by their egress port.
module nk_ntb_top
  import nk_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b1,
    parameter bit SEGMENT_EN = 1'b1,
    // x16 build: 1,024-bit beats of two halves, each with its own sideband
    parameter bit X16_EN = 1'b0,
    localparam int unsigned LANES = X16_EN ? 2 : 1
) (
    input logic clk,
    input logic rst_n,
    input logic h_link_up,
    // H RX stream
    input logic [LANES-1:0] h_rx_valid,
    input logic [LANES-1:0] h_rx_sop,
    input logic [LANES-1:0] h_rx_eop,
    input logic [LANES*DATA_W-1:0] h_rx_data,
    input logic [LANES*DW_CNT_W-1:0] h_rx_dw_count,
    input logic [LANES-1:0] h_rx_prefix_valid,
    input logic [LANES*PFX_W-1:0] h_rx_prefix,
    // H RX credit return
    output logic [CR_HDR_W-1:0] h_rx_cr_p_hdr,
    output logic [CR_DATA_W-1:0] h_rx_cr_p_data,
    output logic [CR_HDR_W-1:0] h_rx_cr_np_hdr,
    output logic [CR_DATA_W-1:0] h_rx_cr_np_data,
    output logic [CR_HDR_W-1:0] h_rx_cr_cpl_hdr,
    output logic [CR_DATA_W-1:0] h_rx_cr_cpl_data,
    // H TX stream
    output logic [LANES-1:0] h_tx_valid,
    output logic [LANES-1:0] h_tx_sop,
    output logic [LANES-1:0] h_tx_eop,
    output logic [LANES*DATA_W-1:0] h_tx_data,
    output logic [LANES*DW_CNT_W-1:0] h_tx_dw_count,
    output logic [LANES-1:0] h_tx_nullify,
    output logic [LANES-1:0] h_tx_prefix_valid,
    output logic [LANES*PFX_W-1:0] h_tx_prefix,
    // H TX credits
    input logic [CR_HDR_W-1:0] h_tx_cr_p_hdr,
    input logic [CR_DATA_W-1:0] h_tx_cr_p_data,
    input logic h_tx_cr_p_hdr_inf,
    input logic h_tx_cr_p_data_inf,
    input logic [CR_HDR_W-1:0] h_tx_cr_np_hdr,
    input logic [CR_DATA_W-1:0] h_tx_cr_np_data,
    input logic h_tx_cr_np_hdr_inf,
    input logic h_tx_cr_np_data_inf,
    input logic [CR_HDR_W-1:0] h_tx_cr_cpl_hdr,
    input logic [CR_DATA_W-1:0] h_tx_cr_cpl_data,
    input logic h_tx_cr_cpl_hdr_inf,
    input logic h_tx_cr_cpl_data_inf,
    // H configuration sideband
    input logic [15:0] h_cfg_bdf,
    input logic [2:0] h_cfg_max_payload,
    input logic [2:0] h_cfg_max_read_req,
    input logic h_cfg_bus_master_en,
    input logic h_cfg_mem_space_en,
    input logic [ADDR_W-1:0] h_cfg_reg_bar_base,
    input logic h_cfg_msix_en,
    input logic h_cfg_msix_fn_mask,
    // H error events
    output logic h_err_cor,
    output logic h_err_nonfatal,
    output logic h_err_fatal,
    input logic c_link_up,
    // C RX stream
    input logic [LANES-1:0] c_rx_valid,
    input logic [LANES-1:0] c_rx_sop,
    input logic [LANES-1:0] c_rx_eop,
    input logic [LANES*DATA_W-1:0] c_rx_data,
    input logic [LANES*DW_CNT_W-1:0] c_rx_dw_count,
    input logic [LANES-1:0] c_rx_prefix_valid,
    input logic [LANES*PFX_W-1:0] c_rx_prefix,
    // C RX credit return
    output logic [CR_HDR_W-1:0] c_rx_cr_p_hdr,
    output logic [CR_DATA_W-1:0] c_rx_cr_p_data,
    output logic [CR_HDR_W-1:0] c_rx_cr_np_hdr,
    output logic [CR_DATA_W-1:0] c_rx_cr_np_data,
    output logic [CR_HDR_W-1:0] c_rx_cr_cpl_hdr,
    output logic [CR_DATA_W-1:0] c_rx_cr_cpl_data,
    // C TX stream
    output logic [LANES-1:0] c_tx_valid,
    output logic [LANES-1:0] c_tx_sop,
    output logic [LANES-1:0] c_tx_eop,
    output logic [LANES*DATA_W-1:0] c_tx_data,
    output logic [LANES*DW_CNT_W-1:0] c_tx_dw_count,
    output logic [LANES-1:0] c_tx_nullify,
    output logic [LANES-1:0] c_tx_prefix_valid,
    output logic [LANES*PFX_W-1:0] c_tx_prefix,
    // C TX credits
    input logic [CR_HDR_W-1:0] c_tx_cr_p_hdr,
    input logic [CR_DATA_W-1:0] c_tx_cr_p_data,
    input logic c_tx_cr_p_hdr_inf,
    input logic c_tx_cr_p_data_inf,
    input logic [CR_HDR_W-1:0] c_tx_cr_np_hdr,
    input logic [CR_DATA_W-1:0] c_tx_cr_np_data,
    input logic c_tx_cr_np_hdr_inf,
    input logic c_tx_cr_np_data_inf,
    input logic [CR_HDR_W-1:0] c_tx_cr_cpl_hdr,
    input logic [CR_DATA_W-1:0] c_tx_cr_cpl_data,
    input logic c_tx_cr_cpl_hdr_inf,
    input logic c_tx_cr_cpl_data_inf,
    // C configuration sideband
    input logic [15:0] c_cfg_bdf,
    input logic [2:0] c_cfg_max_payload,
    input logic [2:0] c_cfg_max_read_req,
    input logic c_cfg_bus_master_en,
    input logic c_cfg_mem_space_en,
    input logic [ADDR_W-1:0] c_cfg_reg_bar_base,
    input logic c_cfg_msix_en,
    input logic c_cfg_msix_fn_mask,
    // C error events
    output logic c_err_cor,
    output logic c_err_nonfatal,
    output logic c_err_fatal
);

  // configuration bundles
  cfg_side_t cfg_h;
  cfg_side_t cfg_c;

  cfg_side_t cfg_h_in;
  cfg_side_t cfg_c_in;

  assign cfg_h_in = '{
          link_up: h_link_up,
          bdf: h_cfg_bdf,
          max_payload: h_cfg_max_payload,
          max_read_req: h_cfg_max_read_req,
          bus_master_en: h_cfg_bus_master_en,
          mem_space_en: h_cfg_mem_space_en,
          reg_bar_base: h_cfg_reg_bar_base[ADDR_W-1:REG_ADDR_W],
          msix_en: h_cfg_msix_en,
          msix_fn_mask: h_cfg_msix_fn_mask
      };

  assign cfg_c_in = '{
          link_up: c_link_up,
          bdf: c_cfg_bdf,
          max_payload: c_cfg_max_payload,
          max_read_req: c_cfg_max_read_req,
          bus_master_en: c_cfg_bus_master_en,
          mem_space_en: c_cfg_mem_space_en,
          reg_bar_base: c_cfg_reg_bar_base[ADDR_W-1:REG_ADDR_W],
          msix_en: c_cfg_msix_en,
          msix_fn_mask: c_cfg_msix_fn_mask
      };

  // The sideband is registered once so that no unit sees a port in its first logic level.
  // link_up stays direct, because RX framing samples it with each beat and credits and TX
  // framing act on it in the same cycle.
  cfg_side_t cfg_h_q;
  cfg_side_t cfg_c_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_h_q <= '0;
      cfg_c_q <= '0;
    end else begin
      cfg_h_q <= cfg_h_in;
      cfg_c_q <= cfg_c_in;
    end
  end

  always_comb begin
    cfg_h = cfg_h_q;
    cfg_h.link_up = h_link_up;
    cfg_c = cfg_c_q;
    cfg_c.link_up = c_link_up;
  end

  // unit connections
  nk_ing_if #(.LANES(LANES)) ing_h ();
  nk_ing_if #(.LANES(LANES)) ing_c ();
  nk_qwr_if #(.LANES(LANES)) fp_to_h ();
  nk_qwr_if #(.LANES(LANES)) fp_to_c ();
  nk_qwr_if #(.LANES(LANES)) fc_to_h ();
  nk_qwr_if #(.LANES(LANES)) fc_to_c ();
  nk_qwr_if lp_log_to_h ();
  nk_qwr_if lp_msg_to_h ();
  nk_qwr_if lp_log_to_c ();
  logic lp_log_request_h;
  nk_qwr_if lp_msg_to_c ();
  nk_npwr_if #(.LANES(LANES)) np_to_h ();
  nk_npwr_if #(.LANES(LANES)) np_to_c ();
  nk_tag_if tag_h ();
  nk_tag_if tag_c ();
  nk_lreq_if #(.LANES(LANES)) lreq_h ();
  nk_lreq_if #(.LANES(LANES)) lreq_c ();
  nk_tmo_if tmo_h ();
  nk_tmo_if tmo_c ();
  nk_lcwr_if lc_h ();
  nk_lcwr_if lc_c ();
  nk_reg_if #(.LANES(LANES)) reg_h ();
  nk_reg_if #(.LANES(LANES)) reg_c ();
  nk_tx_if #(.LANES(LANES)) tx_h ();
  nk_tx_if #(.LANES(LANES)) tx_c ();
  nk_desc_if #(.LANES(LANES)) desc ();
  nk_desc_if #(.LANES(LANES)) desc_h_unused ();
  nk_csr_if #(.LANES(LANES)) csr_xlat_h ();
  nk_csr_if #(.LANES(LANES)) csr_xlat_c ();
  nk_csr_if #(.LANES(LANES)) csr_npt_h ();
  nk_csr_if #(.LANES(LANES)) csr_npt_c ();
  nk_csr_if #(.LANES(LANES)) csr_err ();
  nk_csr_if #(.LANES(LANES)) csr_trk ();
  nk_csr_if #(.LANES(LANES)) csr_db_h ();
  nk_csr_if #(.LANES(LANES)) csr_db_c ();
  nk_csr_if #(.LANES(LANES)) csr_msix_h ();
  nk_csr_if #(.LANES(LANES)) csr_msix_c ();
  nk_refuse_if refuse_h ();
  nk_refuse_if refuse_c ();

  err_event_t [NUM_ERR_SRC-1:0][LANES-1:0] err_events;
  cr_rel_t cr_xlat_h;
  cr_rel_t cr_xlat_c;
  cr_rel_t cr_egq_h;
  cr_rel_t cr_egq_c;
  cr_rel_t cr_lreq_h;
  cr_rel_t cr_lreq_c;
  cr_rel_t cr_npt_h;
  cr_rel_t cr_npt_c;
  logic [LANES-1:0] trk_fp_left_h;
  logic [LANES-1:0] trk_fp_left_c;
  logic [LANES-1:0] desc_left;
  logic [MAX_GUESTS-1:0] epoch_parity;
  logic [MAX_GUESTS-1:0] track_enable;
  cnt_event_t [LANES-1:0] cnt_xlat_h;
  cnt_event_t [LANES-1:0] cnt_xlat_c;
  cnt_event_t [LANES-1:0] cnt_h;
  cnt_event_t [LANES-1:0] cnt_c;
  logic [NUM_SIDES-1:0] contained;
  logic [NUM_IRQ_SRC-1:0] irq_trk;
  logic [NUM_IRQ_SRC-1:0] irq_err_h;
  logic [NUM_IRQ_SRC-1:0] irq_err_c;
  logic [NUM_DOORBELL-1:0] db_irq_h;
  logic [NUM_DOORBELL-1:0] db_irq_c;
  logic [NUM_SIDES-1:0] flush_busy;
  logic egq_flush_h;
  logic egq_flush_c;
  logic egq_peer_flush_h;
  logic egq_peer_flush_c;
  logic lreq_flush_h;
  logic lreq_flush_c;
  logic npt_flush_h;
  logic npt_flush_c;
  logic [NUM_SIDES-1:0] lp_drop_log;
  logic [NUM_SIDES-1:0] lp_drop_msg;
  logic credits_open;

  // RX framing
  nk_rx_frame #(
      .SIDE (SIDE_H),
      .LANES(LANES)
  ) u_rx_h (
      .clk(clk),
      .rst_n(rst_n),
      .rx_valid(h_rx_valid),
      .rx_sop(h_rx_sop),
      .rx_eop(h_rx_eop),
      .rx_data(h_rx_data),
      .rx_dw_count(h_rx_dw_count),
      .rx_prefix_valid(h_rx_prefix_valid),
      .rx_prefix(h_rx_prefix),
      .rx_cr_p_hdr(h_rx_cr_p_hdr),
      .rx_cr_p_data(h_rx_cr_p_data),
      .rx_cr_np_hdr(h_rx_cr_np_hdr),
      .rx_cr_np_data(h_rx_cr_np_data),
      .rx_cr_cpl_hdr(h_rx_cr_cpl_hdr),
      .rx_cr_cpl_data(h_rx_cr_cpl_data),
      .cfg_own(cfg_h),
      .cfg_peer(cfg_c),
      .contained(contained[SIDE_H]),
      .credits_open(credits_open),
      .epoch_parity('0),
      .track_enable('0),
      .cr_rel_xlat(cr_xlat_h),
      .cr_rel_egress(cr_egq_c),
      .cr_rel_local(cr_lreq_h),
      .cr_rel_cpl(cr_npt_h),
      .trk_fp_left(trk_fp_left_c),
      .desc_left('0),
      .ing(ing_h),
      .err(err_events[ERR_SRC_RX_H])
  );

  nk_rx_frame #(
      .SIDE (SIDE_C),
      .LANES(LANES)
  ) u_rx_c (
      .clk(clk),
      .rst_n(rst_n),
      .rx_valid(c_rx_valid),
      .rx_sop(c_rx_sop),
      .rx_eop(c_rx_eop),
      .rx_data(c_rx_data),
      .rx_dw_count(c_rx_dw_count),
      .rx_prefix_valid(c_rx_prefix_valid),
      .rx_prefix(c_rx_prefix),
      .rx_cr_p_hdr(c_rx_cr_p_hdr),
      .rx_cr_p_data(c_rx_cr_p_data),
      .rx_cr_np_hdr(c_rx_cr_np_hdr),
      .rx_cr_np_data(c_rx_cr_np_data),
      .rx_cr_cpl_hdr(c_rx_cr_cpl_hdr),
      .rx_cr_cpl_data(c_rx_cr_cpl_data),
      .cfg_own(cfg_c),
      .cfg_peer(cfg_h),
      .contained(contained[SIDE_C]),
      .credits_open(credits_open),
      .epoch_parity(epoch_parity),
      .track_enable(track_enable),
      .cr_rel_xlat(cr_xlat_c),
      .cr_rel_egress(cr_egq_h),
      .cr_rel_local(cr_lreq_c),
      .cr_rel_cpl(cr_npt_c),
      .trk_fp_left(trk_fp_left_h),
      .desc_left(desc_left),
      .ing(ing_c),
      .err(err_events[ERR_SRC_RX_C])
  );

  // translation and request routing
  nk_xlat #(
      .SIDE(SIDE_H),
      .SEGMENT_EN(SEGMENT_EN),
      .TRACK_EN(1'b0),
      .LANES(LANES)
  ) u_xlat_h (
      .clk(clk),
      .rst_n(rst_n),
      .ing(ing_h),
      .cfg_own(cfg_h),
      .cfg_peer(cfg_c),
      .peer_contained(contained[SIDE_C]),
      .csr(csr_xlat_h),
      .fp(fp_to_c),
      .np(np_to_c),
      .regs(reg_h),
      .lreq(lreq_h),
      .desc(desc_h_unused),
      .cr_rel(cr_xlat_h),
      .err(err_events[ERR_SRC_XLAT_H]),
      .cnt(cnt_xlat_h)
  );

  nk_xlat #(
      .SIDE(SIDE_C),
      .SEGMENT_EN(SEGMENT_EN),
      .TRACK_EN(TRACKER_EN),
      .LANES(LANES)
  ) u_xlat_c (
      .clk(clk),
      .rst_n(rst_n),
      .ing(ing_c),
      .cfg_own(cfg_c),
      .cfg_peer(cfg_h),
      .peer_contained(contained[SIDE_H]),
      .csr(csr_xlat_c),
      .fp(fp_to_h),
      .np(np_to_h),
      .regs(reg_c),
      .lreq(lreq_c),
      .desc(desc),
      .cr_rel(cr_xlat_c),
      .err(err_events[ERR_SRC_XLAT_C]),
      .cnt(cnt_xlat_c)
  );

  // sources that report one error per cycle
  if (LANES > 1) begin : g_single_error_lanes
    for (genvar lane = 1; lane < LANES; lane++) begin : g_lane
      assign err_events[ERR_SRC_NPT_OUT_TMO][lane] = '0;
      assign err_events[ERR_SRC_NPT_IN_TMO][lane] = '0;
      assign err_events[ERR_SRC_REGS][lane] = '0;
    end
  end

  // completions are counted where the trackers forward or drop them
  always_comb begin
    cnt_h = cnt_xlat_h;
    cnt_c = cnt_xlat_c;
    for (int lane = 0; lane < LANES; lane++) begin
      cnt_h[lane].fwd_cpl  = fc_to_c.valid[lane] && fc_to_c.sop[lane];
      cnt_h[lane].drop_cpl = cr_npt_h.cpl_hdr > 2'(lane);
      cnt_c[lane].fwd_cpl  = fc_to_h.valid[lane] && fc_to_h.sop[lane];
      cnt_c[lane].drop_cpl = cr_npt_c.cpl_hdr > 2'(lane);
    end
  end

  // non-posted trackers, named by the port their requests leave on
  nk_np_tracker #(
      .REQ_SIDE(SIDE_H),
      .LANES(LANES)
  ) u_npt_c (
      .clk(clk),
      .rst_n(rst_n),
      .cpl_ing(ing_c),
      .fc(fc_to_h),
      .tag(tag_c),
      .tmo(tmo_h),
      .csr(csr_npt_c),
      .cfg_req(cfg_h),
      .contained(contained),
      .cr_rel(cr_npt_c),
      .err(err_events[ERR_SRC_NPT_OUT]),
      .tmo_err(err_events[ERR_SRC_NPT_OUT_TMO][0]),
      .flush_busy(npt_flush_c)
  );

  nk_np_tracker #(
      .REQ_SIDE(SIDE_C),
      .LANES(LANES)
  ) u_npt_h (
      .clk(clk),
      .rst_n(rst_n),
      .cpl_ing(ing_h),
      .fc(fc_to_c),
      .tag(tag_h),
      .tmo(tmo_c),
      .csr(csr_npt_h),
      .cfg_req(cfg_c),
      .contained(contained),
      .cr_rel(cr_npt_h),
      .err(err_events[ERR_SRC_NPT_IN]),
      .tmo_err(err_events[ERR_SRC_NPT_IN_TMO][0]),
      .flush_busy(npt_flush_h)
  );

  // requests answered by the bridge
  nk_local_req #(
      .LANES(LANES)
  ) u_lreq_h (
      .clk(clk),
      .rst_n(rst_n),
      .lreq(lreq_h),
      .reg_rdata(reg_h.rdata),
      .tmo(tmo_h),
      .refuse(refuse_h),
      .contained(contained[SIDE_H]),
      .cfg_own(cfg_h),
      .lc(lc_h),
      .cr_rel(cr_lreq_h),
      .flush_busy(lreq_flush_h)
  );

  nk_local_req #(
      .LANES(LANES)
  ) u_lreq_c (
      .clk(clk),
      .rst_n(rst_n),
      .lreq(lreq_c),
      .reg_rdata(reg_c.rdata),
      .tmo(tmo_c),
      .refuse(refuse_c),
      .contained(contained[SIDE_C]),
      .cfg_own(cfg_c),
      .lc(lc_c),
      .cr_rel(cr_lreq_c),
      .flush_busy(lreq_flush_c)
  );

  // egress queues and TX framing
  // C TX carries no log records
  assign lp_log_to_c.valid[0] = 1'b0;
  assign lp_log_to_c.sop[0] = 1'b0;
  assign lp_log_to_c.eop[0] = 1'b0;
  assign lp_log_to_c.data[0] = '0;
  assign lp_log_to_c.dw_count[0] = '0;
  assign lp_log_to_c.payload_dw[0] = '0;
  assign lp_log_to_c.bad[0] = 1'b0;
  assign lp_log_to_c.tracked[0] = 1'b0;
  assign lp_log_to_c.pfx[0] = '0;

  // egress queues and TX framing, the same units at either width
  nk_egress_q #(
      .SIDE  (SIDE_H),
      .LP_RAM(1'b1),
      .LANES (LANES)
  ) u_egq_h (
      .clk(clk),
      .rst_n(rst_n),
      .fp(fp_to_h),
      .np(np_to_h),
      .fc(fc_to_h),
      .lp_log(lp_log_to_h),
      .lp_log_request(lp_log_request_h),
      .lp_msg(lp_msg_to_h),
      .lc(lc_h),
      .tag(tag_h),
      .tx(tx_h),
      .contained(contained[SIDE_H]),
      .peer_contained(contained[SIDE_C]),
      .link_up(cfg_h.link_up),
      .refuse(refuse_c),
      .cr_rel(cr_egq_h),
      .trk_fp_left(trk_fp_left_h),
      .err(err_events[ERR_SRC_EGR_H]),
      .lp_drop_log(lp_drop_log[SIDE_H]),
      .lp_drop_msg(lp_drop_msg[SIDE_H]),
      .flush_busy(egq_flush_h),
      .peer_flush_busy(egq_peer_flush_h)
  );

  nk_egress_q #(
      .SIDE  (SIDE_C),
      .LP_RAM(1'b0),
      .LANES (LANES)
  ) u_egq_c (
      .clk(clk),
      .rst_n(rst_n),
      .fp(fp_to_c),
      .np(np_to_c),
      .fc(fc_to_c),
      .lp_log(lp_log_to_c),
      .lp_log_request(1'b0),
      .lp_msg(lp_msg_to_c),
      .lc(lc_c),
      .tag(tag_c),
      .tx(tx_c),
      .contained(contained[SIDE_C]),
      .peer_contained(contained[SIDE_H]),
      .link_up(cfg_c.link_up),
      .refuse(refuse_h),
      .cr_rel(cr_egq_c),
      .trk_fp_left(trk_fp_left_c),
      .err(err_events[ERR_SRC_EGR_C]),
      .lp_drop_log(lp_drop_log[SIDE_C]),
      .lp_drop_msg(lp_drop_msg[SIDE_C]),
      .flush_busy(egq_flush_c),
      .peer_flush_busy(egq_peer_flush_c)
  );

  nk_tx_frame #(
      .LANES(LANES)
  ) u_txf_h (
      .clk(clk),
      .rst_n(rst_n),
      .link_up(h_link_up),
      .tx(tx_h),
      .tx_valid(h_tx_valid),
      .tx_sop(h_tx_sop),
      .tx_eop(h_tx_eop),
      .tx_data(h_tx_data),
      .tx_dw_count(h_tx_dw_count),
      .tx_nullify(h_tx_nullify),
      .tx_prefix_valid(h_tx_prefix_valid),
      .tx_prefix(h_tx_prefix),
      .cr_p_hdr(h_tx_cr_p_hdr),
      .cr_p_data(h_tx_cr_p_data),
      .cr_np_hdr(h_tx_cr_np_hdr),
      .cr_np_data(h_tx_cr_np_data),
      .cr_cpl_hdr(h_tx_cr_cpl_hdr),
      .cr_cpl_data(h_tx_cr_cpl_data),
      .cr_p_hdr_inf(h_tx_cr_p_hdr_inf),
      .cr_p_data_inf(h_tx_cr_p_data_inf),
      .cr_np_hdr_inf(h_tx_cr_np_hdr_inf),
      .cr_np_data_inf(h_tx_cr_np_data_inf),
      .cr_cpl_hdr_inf(h_tx_cr_cpl_hdr_inf),
      .cr_cpl_data_inf(h_tx_cr_cpl_data_inf)
  );

  nk_tx_frame #(
      .LANES(LANES)
  ) u_txf_c (
      .clk(clk),
      .rst_n(rst_n),
      .link_up(c_link_up),
      .tx(tx_c),
      .tx_valid(c_tx_valid),
      .tx_sop(c_tx_sop),
      .tx_eop(c_tx_eop),
      .tx_data(c_tx_data),
      .tx_dw_count(c_tx_dw_count),
      .tx_nullify(c_tx_nullify),
      .tx_prefix_valid(c_tx_prefix_valid),
      .tx_prefix(c_tx_prefix),
      .cr_p_hdr(c_tx_cr_p_hdr),
      .cr_p_data(c_tx_cr_p_data),
      .cr_np_hdr(c_tx_cr_np_hdr),
      .cr_np_data(c_tx_cr_np_data),
      .cr_cpl_hdr(c_tx_cr_cpl_hdr),
      .cr_cpl_data(c_tx_cr_cpl_data),
      .cr_p_hdr_inf(c_tx_cr_p_hdr_inf),
      .cr_p_data_inf(c_tx_cr_p_data_inf),
      .cr_np_hdr_inf(c_tx_cr_np_hdr_inf),
      .cr_np_data_inf(c_tx_cr_np_data_inf),
      .cr_cpl_hdr_inf(c_tx_cr_cpl_hdr_inf),
      .cr_cpl_data_inf(c_tx_cr_cpl_data_inf)
  );

  // registers, doorbells, MSI-X and errors
  nk_regs #(
      .TRACKER_EN(TRACKER_EN),
      .SEGMENT_EN(SEGMENT_EN),
      .LANES(LANES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .reg_h(reg_h),
      .reg_c(reg_c),
      .cfg_h(cfg_h),
      .cfg_c(cfg_c),
      .cnt_h(cnt_h),
      .cnt_c(cnt_c),
      .lp_drop_log(lp_drop_log),
      .lp_drop_msg(lp_drop_msg),
      .csr_xlat_h(csr_xlat_h),
      .csr_xlat_c(csr_xlat_c),
      .csr_npt_h(csr_npt_h),
      .csr_npt_c(csr_npt_c),
      .csr_err(csr_err),
      .csr_trk(csr_trk),
      .csr_db_h(csr_db_h),
      .csr_db_c(csr_db_c),
      .csr_msix_h(csr_msix_h),
      .csr_msix_c(csr_msix_c),
      .err(err_events[ERR_SRC_REGS][0])
  );

  nk_doorbell #(
      .SIDE (SIDE_H),
      .LANES(LANES)
  ) u_db_h (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr_db_h),
      .db_irq(db_irq_h)
  );

  nk_doorbell #(
      .SIDE (SIDE_C),
      .LANES(LANES)
  ) u_db_c (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr_db_c),
      .db_irq(db_irq_c)
  );

  nk_msix #(
      .SIDE (SIDE_H),
      .LANES(LANES)
  ) u_msix_h (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr_msix_h),
      .cfg_own(cfg_h),
      .irq(irq_trk | irq_err_h),
      .db_irq(db_irq_h),
      .lp(lp_msg_to_h)
  );

  nk_msix #(
      .SIDE (SIDE_C),
      .LANES(LANES)
  ) u_msix_c (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr_msix_c),
      .cfg_own(cfg_c),
      .irq(irq_err_c),
      .db_irq(db_irq_c),
      .lp(lp_msg_to_c)
  );

  // A side leaves containment only when nothing of its flush is left: its own TX queues,
  // its reads waiting at the peer's TX and in its local request queue, and the tags of
  // either tracker.
  assign flush_busy[SIDE_H] = egq_flush_h || egq_peer_flush_c || lreq_flush_h || npt_flush_h ||
      npt_flush_c;
  assign flush_busy[SIDE_C] = egq_flush_c || egq_peer_flush_h || lreq_flush_c || npt_flush_h ||
      npt_flush_c;

  nk_err #(
      .LANES(LANES)
  ) u_err (
      .clk(clk),
      .rst_n(rst_n),
      .events(err_events),
      .csr(csr_err),
      .cfg_h(cfg_h),
      .cfg_c(cfg_c),
      .flush_busy(flush_busy),
      .contained(contained),
      .irq_h(irq_err_h),
      .irq_c(irq_err_c),
      .h_err_cor(h_err_cor),
      .h_err_nonfatal(h_err_nonfatal),
      .h_err_fatal(h_err_fatal),
      .c_err_cor(c_err_cor),
      .c_err_nonfatal(c_err_nonfatal),
      .c_err_fatal(c_err_fatal)
  );

  // dirty-page tracker
  if (TRACKER_EN) begin : g_tracker
    // the bin map takes one descriptor per cycle
    if (LANES > 1) begin : g_desc_left_high
      assign desc_left[LANES-1:1] = '0;
    end

    nk_tracker #(
        .LANES(LANES)
    ) u_trk (
        .clk(clk),
        .rst_n(rst_n),
        .desc(desc),
        .epoch_parity(epoch_parity),
        .track_enable(track_enable),
        .desc_left(desc_left[0]),
        .csr(csr_trk),
        .cfg_h(cfg_h),
        .host_contained(contained[SIDE_H]),
        .lp(lp_log_to_h),
        .lp_request(lp_log_request_h),
        .irq(irq_trk),
        .init_done(credits_open)
    );
  end else begin : g_no_tracker
    // No RX credit before the cycle in which the tracker's sweep would end, so both builds
    // start alike. The tag free lists fill in the same 256 cycles.
    logic [7:0] init_count;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        init_count   <= '0;
        credits_open <= 1'b0;
      end else if (!credits_open) begin
        init_count <= init_count + 1'b1;
        if (init_count == 8'd255) credits_open <= 1'b1;
      end
    end

    assign epoch_parity = '0;
    assign track_enable = '0;
    assign desc_left = '0;
    assign irq_trk = '0;
    assign csr_trk.rdata = '0;
    assign lp_log_to_h.valid[0] = 1'b0;
    assign lp_log_to_h.sop[0] = 1'b0;
    assign lp_log_to_h.eop[0] = 1'b0;
    assign lp_log_to_h.data[0] = '0;
    assign lp_log_to_h.dw_count[0] = '0;
    assign lp_log_to_h.payload_dw[0] = '0;
    assign lp_log_to_h.bad[0] = 1'b0;
    assign lp_log_to_h.tracked[0] = 1'b0;
    assign lp_log_to_h.pfx[0] = '0;
    assign lp_log_request_h = 1'b0;
  end

endmodule

// Last translation stage: finishes the translated address, rewrites the header and sends each
// TLP to the FP queue, the NP queue, the register port or the local request queue, or drops it.
// The decision is taken at the sop half and held for the rest of the TLP, which may go on in
// the next lane or the next beat, so the held state comes in from the half before and leaves
// for the half after. All outputs are registered except that state and the credit releases.
module nk_xlat_route
  import nk_pkg::*;
#(
    parameter side_e SIDE = SIDE_H,
    parameter bit TRACK_EN = 1'b0,
    localparam int unsigned LO_PAGE_W = 32 - PAGE_SHIFT,
    localparam int unsigned HI_PAGE_W = 32
) (
    input logic clk,
    input logic rst_n,
    // beat from S4
    input logic valid,
    input logic sop,
    input logic eop,
    input logic [DATA_W-1:0] data,
    input logic [DW_CNT_W-1:0] dw_count,
    input logic bad,
    input tlp_hdr_t hdr,
    input logic [10:0] payload_dw,
    input logic reg_hit,
    input logic hdr_err,
    input err_type_e hdr_err_type,
    // snapshots of every guest's parity and enable, and this TLP's guest
    input logic [MAX_GUESTS-1:0] parity,
    input logic [MAX_GUESTS-1:0] track_en,
    input logic [GUEST_W-1:0] guest,
    input logic mwr,
    // End-End prefix as received
    input logic pfx_valid,
    input logic [PFX_W-1:0] pfx,
    // translation results
    input logic miss,
    input logic [WIN_IDX_W-1:0] win,
    input logic [LO_PAGE_W-1:0] sum_lo,
    input logic carry,
    input logic [HI_PAGE_W-1:0] base_hi,
    input logic [HI_PAGE_W-1:0] offset_hi,
    input logic [HI_PAGE_W/2-1:0] sum_up,
    input logic [HI_PAGE_W/2-1:0] sum_up_inc,
    input logic tracked,
    input logic rid_en,
    input logic rid_hit,
    input logic [15:0] rid_new,
    input logic pasid_en,
    input logic pasid_hit,
    input logic [PASID_W-1:0] pasid_new,
    // egress side state
    input logic [15:0] bridge_id,
    input logic peer_bme,
    input logic peer_contained,
    // state of the TLP in the half before, and in this one
    input logic prev_fwd,
    input logic prev_trk,
    input logic [KEY_W-1:0] prev_key,
    input logic [PAGE_IDX_W-1:0] prev_page,
    input logic prev_parity,
    input logic [GUEST_W-1:0] prev_guest,
    output logic fwd_now,
    output logic trk_now,
    output logic [KEY_W-1:0] key_now,
    output logic [PAGE_IDX_W-1:0] page_now,
    output logic parity_now,
    output logic [GUEST_W-1:0] guest_now,
    nk_qwr_if.src fp,
    nk_npwr_if.src np,
    nk_reg_if.src regs,
    nk_lreq_if.src lreq,
    output logic desc_valid,
    output logic [GUEST_W-1:0] desc_guest,
    output logic [KEY_W-1:0] desc_key,
    output logic [PAGE_IDX_W-1:0] desc_page,
    output logic desc_parity,
    output logic pend_inc,
    output logic [GUEST_W-1:0] pend_inc_guest,
    output logic pend_inc_parity,
    output logic pend_drop,
    output logic [GUEST_W-1:0] pend_drop_guest,
    output logic pend_drop_parity,
    output logic out_mwr,
    output logic [MAX_GUESTS-1:0] out_parity,
    // credits freed by this half's TLP: the headers, and which type takes its data credits
    output logic [1:0] rel_p_hdr,
    output logic [1:0] rel_np_hdr,
    output logic rel_p_data,
    output logic rel_np_data,
    output logic [CR_DATA_W-1:0] tlp_data_cr,
    output err_event_t err,
    output cnt_event_t cnt
);

  typedef enum logic [2:0] {
    RT_NONE,
    RT_FP,
    RT_NP,
    RT_REG_WR,
    RT_REG_RD,
    RT_LOCAL,
    RT_DROP,
    RT_MSG
  } route_e;

  // translated address and rewritten header
  logic [31:0] sum_hi;
  logic [ADDR_W-1:2] xaddr;
  logic new_4dw;
  logic [15:0] new_req_id;
  logic [1:0] hint;
  logic [HDR_W-1:0] new_hdr;

  // The lower half of the high add takes the carry here, and its own carry picks one of the
  // upper half's two sums, which S4 formed ahead.
  localparam int unsigned HI_LOW_W = HI_PAGE_W / 2;

  logic [HI_LOW_W:0] sum_mid;

  assign sum_mid = {1'b0, base_hi[HI_LOW_W-1:0]} + {1'b0, offset_hi[HI_LOW_W-1:0]} +
      (HI_LOW_W + 1)'(carry);
  assign sum_hi = {sum_mid[HI_LOW_W] ? sum_up_inc : sum_up, sum_mid[HI_LOW_W-1:0]};
  assign xaddr = {sum_hi, sum_lo, hdr.addr[PAGE_SHIFT-1:2]};
  // The sum is zero exactly when every sum bit's carry-in equals a ^ b, and that carry-in is
  // then a | b of the bit below. Checking this in parallel keeps the 3-DW or 4-DW choice off
  // the carry chain, which would otherwise feed the header multiplexer.
  assign new_4dw = ((base_hi ^ offset_hi) != {base_hi[30:0] | offset_hi[30:0], carry});
  assign new_req_id = rid_en ? rid_new : bridge_id;
  assign hint = hdr.is_4dw ? data[97:96] : data[65:64];

  // prefix state sent on; the PASID is replaced only through the enabled table
  logic pfx_bad;
  logic pasid_use;
  pfx_t new_pfx;

  assign pfx_bad   = pfx_valid && pfx[PFX_W-1-:8] != PFX_PASID;
  assign pasid_use = pfx_valid && pasid_en;

  always_comb begin
    new_pfx = pfx_valid ? pfx_decode(1'b1, pfx) : '0;
    if (pasid_use) new_pfx.pasid = pasid_new;
  end

  // Fmt follows the new address width; TD is cleared because no digest travels with the beats
  always_comb begin
    new_hdr = data[HDR_W-1:0];
    new_hdr[29] = new_4dw;
    new_hdr[15] = 1'b0;
    new_hdr[63:48] = new_req_id;
    if (new_4dw) begin
      new_hdr[95:64]  = xaddr[63:32];
      new_hdr[127:96] = {xaddr[31:2], hint};
    end else begin
      new_hdr[95:64]  = {xaddr[31:2], hint};
      new_hdr[127:96] = 32'h0;
    end
  end

  // routing at sop
  logic posted_class;
  logic is_cpl;
  logic sop_bad;
  logic reg_size_ok;
  route_e route;
  logic [2:0] local_status;
  logic rt_err;
  err_type_e rt_err_type;

  assign posted_class = (hdr.kind == TK_MWR) || (hdr.kind == TK_MSG) || (hdr.kind == TK_MALFORMED);
  assign is_cpl = (hdr.kind == TK_CPL) || (hdr.kind == TK_CPL_UNSUP);

  // A short TLP that does not end in its first beat will be bad at eop, so it is treated as
  // bad now. Only posted writes can still be forwarded, and they get nullified downstream.
  assign sop_bad = bad || (!eop && payload_dw <= 11'(BEAT_DW - HDR_SLOT_DW));
  assign reg_size_ok = (hdr.length == 10'd1) || (hdr.length == 10'd2 && !hdr.addr[2]);

  always_comb begin
    route = RT_DROP;
    local_status = CPL_UR;
    rt_err = 1'b0;
    rt_err_type = ERR_UR_WIN_MISS;
    if (is_cpl) begin
      route = RT_NONE;
    end else if (hdr_err) begin
      if (hdr.kind == TK_MRD && hdr_err_type == ERR_OVERSIZE) route = RT_LOCAL;
    end else if (pfx_bad) begin
      rt_err = 1'b1;
      rt_err_type = ERR_UR_PREFIX;
      if (!posted_class) route = RT_LOCAL;
    end else if (hdr.kind == TK_MSG) begin
      route = RT_MSG;
    end else if (hdr.kind == TK_NP_UNSUP) begin
      route = RT_LOCAL;
      rt_err = 1'b1;
      rt_err_type = ERR_UNSUP_TYPE;
    end else if (hdr.kind == TK_MWR || hdr.kind == TK_MRD) begin
      rt_err = 1'b1;
      if (reg_hit) begin
        rt_err_type = ERR_REG_ACCESS;
        if (reg_size_ok) begin
          rt_err = 1'b0;
          route  = (hdr.kind == TK_MWR) ? RT_REG_WR : RT_REG_RD;
        end else if (hdr.kind == TK_MRD) begin
          route = RT_LOCAL;
          local_status = CPL_CA;
        end
      end else begin
        if (peer_contained) rt_err_type = ERR_CONTAINED_DROP;
        else if (!peer_bme) rt_err_type = ERR_BME_DROP;
        else if (miss) rt_err_type = ERR_UR_WIN_MISS;
        else if (rid_en && !rid_hit) rt_err_type = ERR_UR_RID;
        else if (pasid_use && !pasid_hit) rt_err_type = ERR_UR_PASID;
        else rt_err = 1'b0;
        if (!rt_err) route = (hdr.kind == TK_MWR) ? RT_FP : RT_NP;
        else if (hdr.kind == TK_MRD) route = RT_LOCAL;
      end
    end

    // a bad TLP other than a forwarded write goes no further; RX framing has logged it
    if (sop_bad && route != RT_NONE && route != RT_FP) begin
      route  = RT_DROP;
      rt_err = 1'b0;
    end
  end

  // tracking
  logic track_now;

  assign track_now = TRACK_EN && tracked && track_en[guest] && route == RT_FP && !sop_bad &&
      (hdr.first_be != 4'h0 || hdr.last_be != 4'h0);

  // state of the TLP this half belongs to
  logic start;

  assign start = valid && sop;
  assign fwd_now = start ? (route == RT_FP) : prev_fwd;
  assign trk_now = start ? track_now : prev_trk;
  assign key_now = start ? {win, xaddr[ADDR_W-1:REGION_SHIFT]} : prev_key;
  assign page_now = start ? xaddr[REGION_SHIFT-1:PAGE_SHIFT] : prev_page;
  assign parity_now = start ? parity[guest] : prev_parity;
  assign guest_now = start ? guest : prev_guest;

  // Credits freed here. The data count comes from the length alone, and the late route only
  // says which type takes it, so the sum of the releases can be formed ahead of the route.
  // Every TLP but a completion frees its data credits here unless it goes to FP or NP, and
  // those two flags are written out flat because they select the sums of both lanes.
  logic fwd_ok;

  assign tlp_data_cr = data_credits(payload_dw);
  assign fwd_ok = !hdr_err && !pfx_bad && !reg_hit && !peer_contained && peer_bme && !miss &&
      !(rid_en && !rid_hit) && !(pasid_use && !pasid_hit);
  assign rel_p_data = start && posted_class && !(hdr.kind == TK_MWR && fwd_ok);
  assign rel_np_data = start && !posted_class && !is_cpl &&
      !(hdr.kind == TK_MRD && fwd_ok && !sop_bad);

  always_comb begin
    rel_p_hdr  = '0;
    rel_np_hdr = '0;
    if (start) begin
      case (route)
        RT_REG_WR, RT_MSG: rel_p_hdr = 2'd1;
        RT_DROP: begin
          if (posted_class) rel_p_hdr = 2'd1;
          else rel_np_hdr = 2'd1;
        end
        default: ;
      endcase
    end
  end

  // register access: one dword in its lane, or an aligned pair
  logic [63:0] reg_wdata;
  logic [ 7:0] reg_strb;

  always_comb begin
    if (hdr.length == 10'd2) begin
      reg_wdata = data[HDR_W+:64];
      reg_strb  = {hdr.last_be, hdr.first_be};
    end else if (hdr.addr[2]) begin
      reg_wdata = {data[HDR_W+:32], 32'h0};
      reg_strb  = {hdr.first_be, 4'h0};
    end else begin
      reg_wdata = {32'h0, data[HDR_W+:32]};
      reg_strb  = {4'h0, hdr.first_be};
    end
  end

  // output registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fp.valid[0] <= 1'b0;
      fp.sop[0] <= 1'b0;
      fp.eop[0] <= 1'b0;
      fp.bad[0] <= 1'b0;
      fp.tracked[0] <= 1'b0;
      np.valid[0] <= 1'b0;
      regs.valid[0] <= 1'b0;
      regs.write[0] <= 1'b0;
      lreq.valid[0] <= 1'b0;
      lreq.reg_read[0] <= 1'b0;
      lreq.status[0] <= CPL_SC;
      desc_valid <= 1'b0;
      pend_inc <= 1'b0;
      pend_drop <= 1'b0;
      out_mwr <= 1'b0;
      out_parity <= '0;
      err <= '0;
      cnt <= '0;
    end else begin
      fp.valid[0] <= valid && fwd_now;
      fp.sop[0] <= sop;
      fp.eop[0] <= eop;
      fp.bad[0] <= valid && fwd_now && eop && bad;
      fp.tracked[0] <= valid && eop && trk_now && !bad;
      np.valid[0] <= start && route == RT_NP;
      regs.valid[0] <= start && (route == RT_REG_WR || route == RT_REG_RD);
      regs.write[0] <= (route == RT_REG_WR);
      lreq.valid[0] <= start && (route == RT_LOCAL || route == RT_REG_RD);
      lreq.reg_read[0] <= (route == RT_REG_RD);
      lreq.status[0] <= (route == RT_REG_RD) ? CPL_SC : local_status;
      desc_valid <= valid && eop && trk_now && !bad;
      pend_inc <= start && track_now;
      pend_drop <= valid && eop && trk_now && bad;
      out_mwr <= valid && mwr;
      out_parity <= parity;
      err <= '{
          valid: start && rt_err,
          etype: rt_err_type,
          side: SIDE,
          hdr: data[HDR_W-1:0],
          pfx_valid: pfx_valid,
          pfx: pfx_valid ? pfx : '0
      };
      cnt.fwd_p <= start && route == RT_FP;
      cnt.fwd_np <= start && route == RT_NP;
      cnt.fwd_cpl <= 1'b0;
      cnt.drop_p <= start && route == RT_DROP && posted_class;
      // every local answer except a register read's carries UR or CA
      cnt.drop_np <= start && (route == RT_LOCAL || (route == RT_DROP && !posted_class));
      cnt.drop_cpl <= 1'b0;
      cnt.msg <= start && route == RT_MSG;
      cnt.local_cpl <= start && (route == RT_LOCAL || route == RT_REG_RD);
    end
  end

  always_ff @(posedge clk) begin
    fp.data[0] <= sop ? {data[DATA_W-1:HDR_W], new_hdr} : data;
    fp.dw_count[0] <= dw_count;
    fp.payload_dw[0] <= payload_dw;
    fp.pfx[0] <= (valid && sop && fwd_now) ? new_pfx : '0;
    np.hdr[0] <= new_hdr;
    np.orig_req_id[0] <= hdr.req_id;
    np.orig_tag[0] <= hdr.tag;
    np.pfx[0] <= new_pfx;
    regs.addr[0] <= hdr.addr[REG_ADDR_W-1:3];
    regs.strb[0] <= reg_strb;
    regs.wdata[0] <= reg_wdata;
    lreq.hdr[0] <= hdr;
  end

  // descriptor fields stay zero without the tracker
  always_ff @(posedge clk) begin
    desc_key <= TRACK_EN ? key_now : '0;
    desc_page <= TRACK_EN ? page_now : '0;
    desc_guest <= TRACK_EN ? guest_now : '0;
    desc_parity <= TRACK_EN && parity_now;
    pend_inc_guest <= TRACK_EN ? guest : '0;
    pend_inc_parity <= TRACK_EN && parity[guest];
    pend_drop_guest <= TRACK_EN ? guest_now : '0;
    pend_drop_parity <= TRACK_EN && parity_now;
  end

endmodule

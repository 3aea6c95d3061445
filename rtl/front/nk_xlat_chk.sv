// Translation checks: output exclusivity, FP beat structure, prefixes, tracker bookkeeping
module nk_xlat_chk
  import nk_pkg::*;
#(
    parameter side_e SIDE = SIDE_H,
    parameter bit TRACK_EN = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic fp_valid,
    input logic fp_sop,
    input logic fp_eop,
    input logic fp_bad,
    input logic fp_tracked,
    input pfx_t fp_pfx,
    input logic np_valid,
    input pfx_t np_pfx,
    input logic err_valid,
    input err_type_e err_etype,
    input logic err_pfx_valid,
    input logic [PFX_W-1:0] err_pfx,
    input logic regs_valid,
    input logic regs_write,
    input logic lreq_valid,
    input logic lreq_reg_read,
    input logic desc_valid,
    input logic [GUEST_W-1:0] desc_guest,
    input logic desc_parity,
    input logic pend_inc,
    input logic [GUEST_W-1:0] pend_inc_guest,
    input logic pend_inc_parity,
    input logic pend_drop,
    input logic [GUEST_W-1:0] pend_drop_guest,
    input logic pend_drop_parity,
    input logic [1:0] pipe_busy
);

  logic fp_open;
  logic trk_open;
  logic trk_parity;
  logic [GUEST_W-1:0] trk_guest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fp_open <= 1'b0;
    end else if (fp_valid) begin
      fp_open <= !fp_eop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trk_open   <= 1'b0;
      trk_parity <= 1'b0;
      trk_guest  <= '0;
    end else begin
      if (pend_inc) trk_parity <= pend_inc_parity;
      if (pend_inc) trk_guest <= pend_inc_guest;
      trk_open <= (trk_open || pend_inc) && !(desc_valid || pend_drop);
    end
  end

  // FP beats are contiguous and framed
  a_fp_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) fp_open |-> fp_valid)
  else $error("FP beat gap inside a TLP");

  a_fp_sop_order :
  assert property (@(posedge clk) disable iff (!rst_n) fp_valid |-> (fp_sop == !fp_open))
  else $error("FP sop out of place");

  a_fp_flags_eop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fp_bad || fp_tracked) |-> fp_valid && fp_eop)
  else $error("FP bad or tracked off the eop beat");

  // one destination per TLP; a register read also queues its completion
  a_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fp_valid && fp_sop, np_valid, lreq_valid && !lreq_reg_read, regs_valid}
  ))
  else $error("TLP sent to two places");

  a_reg_read_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_valid && !regs_write) == (lreq_valid && lreq_reg_read))
  else $error("register read without its local request");

  // every pend_inc ends in exactly one descriptor or pend_drop, with its parity
  a_trk_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(desc_valid && pend_drop))
  else $error("descriptor and pend_drop together");

  a_trk_end_matched :
  assert property (@(posedge clk) disable iff (!rst_n)
      (desc_valid || pend_drop) |-> (trk_open || pend_inc))
  else $error("descriptor or pend_drop without pend_inc");

  a_trk_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) pend_inc |-> !trk_open)
  else $error("pend_inc while another tracked write is open");

  a_trk_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      (desc_valid || pend_drop) && trk_open |->
          (desc_valid ? desc_parity : pend_drop_parity) == trk_parity)
  else $error("descriptor parity differs from its pend_inc");

  a_trk_guest :
  assert property (@(posedge clk) disable iff (!rst_n)
      (desc_valid || pend_drop) && trk_open |->
          (desc_valid ? desc_guest : pend_drop_guest) == trk_guest)
  else $error("descriptor guest differs from its pend_inc");

  a_tracked_desc :
  assert property (@(posedge clk) disable iff (!rst_n) fp_tracked == desc_valid)
  else $error("fp.tracked[0] without its descriptor");

  a_trk_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (desc_valid || pend_drop || pend_inc) |-> pipe_busy != 2'b00)
  else $error("tracked write outside pipe_busy");

  // prefix state: only on the first FP beat, and all zero without a prefix
  a_fp_pfx_sop :
  assert property (@(posedge clk) disable iff (!rst_n) fp_pfx.present |-> fp_valid && fp_sop)
  else $error("FP prefix off a first beat");

  a_fp_pfx_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      fp_valid && fp_sop && !fp_pfx.present |-> fp_pfx == '0)
  else $error("FP prefix fields without a prefix");

  a_np_pfx_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_valid && !np_pfx.present |-> np_pfx == '0)
  else $error("NP prefix fields without a prefix");

  // the prefix errors name the prefix that caused them
  a_err_pfx_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid && !err_pfx_valid |-> err_pfx == '0)
  else $error("error prefix dword without a prefix");

  a_err_ur_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid && err_etype == ERR_UR_PREFIX |-> err_pfx_valid && err_pfx[31:24] != PFX_PASID)
  else $error("ERR_UR_PREFIX without an unsupported prefix");

  a_err_ur_pasid :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid && err_etype == ERR_UR_PASID |-> err_pfx_valid && err_pfx[31:24] == PFX_PASID)
  else $error("ERR_UR_PASID without a PASID prefix");

  // guests exist only on the tracked chassis side
  if (!TRACK_EN || SIDE == SIDE_H) begin : g_no_guest
    a_guest_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_guest == '0 && pend_inc_guest == '0 && pend_drop_guest == '0)
    else $error("guest set without tracking");
  end

  if (!TRACK_EN) begin : g_no_track
    a_no_desc :
    assert property (@(posedge clk) disable iff (!rst_n)
        !desc_valid && !pend_inc && !pend_drop && pipe_busy == 2'b00 && !fp_tracked)
    else $error("tracker outputs active without tracking");
  end

endmodule

bind nk_xlat nk_xlat_chk #(
    .SIDE(SIDE),
    .TRACK_EN(TRACK_EN)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fp_valid(fp.valid[0]),
    .fp_sop(fp.sop[0]),
    .fp_eop(fp.eop[0]),
    .fp_bad(fp.bad[0]),
    .fp_tracked(fp.tracked[0]),
    .fp_pfx(fp.pfx[0]),
    .np_valid(np.valid[0]),
    .np_pfx(np.pfx[0]),
    .err_valid(err.valid),
    .err_etype(err.etype),
    .err_pfx_valid(err.pfx_valid),
    .err_pfx(err.pfx),
    .regs_valid(regs.valid[0]),
    .regs_write(regs.write[0]),
    .lreq_valid(lreq.valid[0]),
    .lreq_reg_read(lreq.reg_read[0]),
    .desc_valid(desc.valid[0]),
    .desc_guest(desc.guest[0]),
    .desc_parity(desc.parity[0]),
    .pend_inc(desc.pend_inc[0]),
    .pend_inc_guest(desc.pend_inc_guest[0]),
    .pend_inc_parity(desc.pend_inc_parity[0]),
    .pend_drop(desc.pend_drop[0]),
    .pend_drop_guest(desc.pend_drop_guest[0]),
    .pend_drop_parity(desc.pend_drop_parity[0]),
    .pipe_busy(desc.pipe_busy[0])
);

// Translation checks: output exclusivity, FP half structure, prefixes, tracker bookkeeping,
// commit timing
module nk_xlat_chk
  import nk_pkg::*;
#(
    parameter side_e SIDE = SIDE_H,
    parameter bit TRACK_EN = 1'b0,
    parameter int unsigned LANES = 1,
    localparam int unsigned COMMIT_STAGES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] fp_valid,
    input logic [LANES-1:0] fp_sop,
    input logic [LANES-1:0] fp_eop,
    input logic [LANES-1:0] fp_bad,
    input logic [LANES-1:0] fp_tracked,
    input pfx_t [LANES-1:0] fp_pfx,
    input logic [LANES-1:0] np_valid,
    input pfx_t [LANES-1:0] np_pfx,
    input err_event_t [LANES-1:0] err,
    input logic [LANES-1:0] regs_valid,
    input logic [LANES-1:0] regs_write,
    input logic [LANES-1:0] lreq_valid,
    input logic [LANES-1:0] lreq_reg_read,
    input logic [LANES-1:0] desc_valid,
    input logic [LANES-1:0][GUEST_W-1:0] desc_guest,
    input logic [LANES-1:0] desc_parity,
    input logic [LANES-1:0] pend_inc,
    input logic [LANES-1:0][GUEST_W-1:0] pend_inc_guest,
    input logic [LANES-1:0] pend_inc_parity,
    input logic [LANES-1:0] pend_drop,
    input logic [LANES-1:0][GUEST_W-1:0] pend_drop_guest,
    input logic [LANES-1:0] pend_drop_parity,
    input logic [1:0] pipe_busy,
    // commit of each window as it passes the stage copies
    input logic [COMMIT_STAGES:1][NUM_WIN-1:0] token,
    input logic [NUM_WIN-1:0] s2_enable,
    input logic [NUM_WIN-1:0][ADDR_W-PAGE_SHIFT-1:0] s4_xlat
);

  // FP and tracker state before each half, in ingress order; lane 0 follows the last lane of
  // the cycle before
  logic fp_open_q;
  logic trk_open_q;
  logic trk_parity_q;
  logic [GUEST_W-1:0] trk_guest_q;
  logic [LANES:0] fp_open;
  logic [LANES:0] trk_open;
  logic [LANES:0] trk_parity;
  logic [LANES:0][GUEST_W-1:0] trk_guest;

  always_comb begin
    logic open;
    logic tracking;
    logic parity;
    logic [GUEST_W-1:0] guest;
    open = fp_open_q;
    tracking = trk_open_q;
    parity = trk_parity_q;
    guest = trk_guest_q;
    for (int lane = 0; lane < LANES; lane++) begin
      fp_open[lane] = open;
      trk_open[lane] = tracking;
      open = fp_valid[lane] ? !fp_eop[lane] : open;
      tracking = (tracking || pend_inc[lane]) && !(desc_valid[lane] || pend_drop[lane]);
      parity = pend_inc[lane] ? pend_inc_parity[lane] : parity;
      guest = pend_inc[lane] ? pend_inc_guest[lane] : guest;
      trk_parity[lane+1] = parity;
      trk_guest[lane+1] = guest;
    end
    fp_open[LANES] = open;
    trk_open[LANES] = tracking;
    trk_parity[0] = trk_parity_q;
    trk_guest[0] = trk_guest_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fp_open_q <= 1'b0;
      trk_open_q <= 1'b0;
      trk_parity_q <= 1'b0;
      trk_guest_q <= '0;
    end else begin
      fp_open_q <= fp_open[LANES];
      trk_open_q <= trk_open[LANES];
      trk_parity_q <= trk_parity[LANES];
      trk_guest_q <= trk_guest[LANES];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // FP halves are contiguous and framed
    a_fp_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n) fp_open[lane] |-> fp_valid[lane])
    else $error("FP half gap inside a TLP, lane %0d", lane);

    a_fp_sop_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        fp_valid[lane] |-> (fp_sop[lane] == !fp_open[lane]))
    else $error("FP sop out of place, lane %0d", lane);

    a_fp_flags_eop :
    assert property (@(posedge clk) disable iff (!rst_n)
        (fp_bad[lane] || fp_tracked[lane]) |-> fp_valid[lane] && fp_eop[lane])
    else $error("FP bad or tracked off the eop half, lane %0d", lane);

    // one destination per TLP; a register read also queues its completion
    a_one_target :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {
          fp_valid[lane] && fp_sop[lane],
          np_valid[lane],
          lreq_valid[lane] && !lreq_reg_read[lane],
          regs_valid[lane]
        }
    ))
    else $error("TLP sent to two places, lane %0d", lane);

    a_reg_read_pair :
    assert property (@(posedge clk) disable iff (!rst_n)
        (regs_valid[lane] && !regs_write[lane]) == (lreq_valid[lane] && lreq_reg_read[lane]))
    else $error("register read without its local request, lane %0d", lane);

    // every pend_inc ends in exactly one descriptor or pend_drop, with its parity and guest
    a_trk_end_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(desc_valid[lane] && pend_drop[lane]))
    else $error("descriptor and pend_drop together, lane %0d", lane);

    a_trk_end_matched :
    assert property (@(posedge clk) disable iff (!rst_n)
        (desc_valid[lane] || pend_drop[lane]) |-> (trk_open[lane] || pend_inc[lane]))
    else $error("descriptor or pend_drop without pend_inc, lane %0d", lane);

    a_trk_no_overlap :
    assert property (@(posedge clk) disable iff (!rst_n) pend_inc[lane] |-> !trk_open[lane])
    else $error("pend_inc while another tracked write is open, lane %0d", lane);

    a_trk_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
        (desc_valid[lane] || pend_drop[lane]) |->
            (desc_valid[lane] ? desc_parity[lane] : pend_drop_parity[lane]) ==
            trk_parity[lane+1])
    else $error("descriptor parity differs from its pend_inc, lane %0d", lane);

    a_trk_guest :
    assert property (@(posedge clk) disable iff (!rst_n)
        (desc_valid[lane] || pend_drop[lane]) |->
            (desc_valid[lane] ? desc_guest[lane] : pend_drop_guest[lane]) == trk_guest[lane+1])
    else $error("descriptor guest differs from its pend_inc, lane %0d", lane);

    // a descriptor only at the eop of a good tracked write
    a_tracked_desc :
    assert property (@(posedge clk) disable iff (!rst_n)
        fp_tracked[lane] == desc_valid[lane] &&
        (!desc_valid[lane] || (fp_valid[lane] && fp_eop[lane] && !fp_bad[lane])))
    else $error("fp.tracked without its descriptor, lane %0d", lane);

    a_trk_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        (desc_valid[lane] || pend_drop[lane] || pend_inc[lane]) |-> pipe_busy != 2'b00)
    else $error("tracked write outside pipe_busy, lane %0d", lane);

    // prefix state: only on the first FP half, and all zero without a prefix. The prefix
    // register has no reset, and the FP queue takes it only with valid, so a one-cycle reset
    // may leave a prefix beside a cleared valid.
    a_fp_pfx_sop :
    assert property (@(posedge clk) disable iff (!rst_n)
        fp_valid[lane] && fp_pfx[lane].present |-> fp_sop[lane])
    else $error("FP prefix off a first half, lane %0d", lane);

    a_fp_pfx_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        fp_valid[lane] && fp_sop[lane] && !fp_pfx[lane].present |-> fp_pfx[lane] == '0)
    else $error("FP prefix fields without a prefix, lane %0d", lane);

    a_np_pfx_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        np_valid[lane] && !np_pfx[lane].present |-> np_pfx[lane] == '0)
    else $error("NP prefix fields without a prefix, lane %0d", lane);

    // the prefix errors name the prefix that caused them
    a_err_pfx_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        err[lane].valid && !err[lane].pfx_valid |-> err[lane].pfx == '0)
    else $error("error prefix dword without a prefix, lane %0d", lane);

    a_err_ur_prefix :
    assert property (@(posedge clk) disable iff (!rst_n)
        err[lane].valid && err[lane].etype == ERR_UR_PREFIX |->
            err[lane].pfx_valid && err[lane].pfx[31:24] != PFX_PASID)
    else $error("ERR_UR_PREFIX without an unsupported prefix, lane %0d", lane);

    a_err_ur_pasid :
    assert property (@(posedge clk) disable iff (!rst_n)
        err[lane].valid && err[lane].etype == ERR_UR_PASID |->
            err[lane].pfx_valid && err[lane].pfx[31:24] == PFX_PASID)
    else $error("ERR_UR_PASID without a PASID prefix, lane %0d", lane);

    // guests exist only on the tracked chassis side
    if (!TRACK_EN || SIDE == SIDE_H) begin : g_no_guest
      a_guest_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          desc_guest[lane] == '0 && pend_inc_guest[lane] == '0 && pend_drop_guest[lane] == '0)
      else $error("guest set without tracking, lane %0d", lane);
    end

    if (!TRACK_EN) begin : g_no_track
      a_no_desc :
      assert property (@(posedge clk) disable iff (!rst_n)
          !desc_valid[lane] && !pend_inc[lane] && !pend_drop[lane] && pipe_busy == 2'b00 &&
          !fp_tracked[lane])
      else $error("tracker outputs active without tracking, lane %0d", lane);
    end
  end

  // A commit passes the stage copies one stage a cycle, the way the halves of a beat pass the
  // stages, so every TLP of both lanes is translated wholly with the old or the new window.
  logic [NUM_WIN-1:0] enable_q;
  logic [NUM_WIN-1:0][ADDR_W-PAGE_SHIFT-1:0] xlat_q;
  logic [COMMIT_STAGES:1][NUM_WIN-1:0] token_q;
  logic rst_n_q;

  // a reset of one cycle clears the copies with no commit
  always_ff @(posedge clk) begin
    enable_q <= s2_enable;
    xlat_q   <= s4_xlat;
    token_q  <= token;
    rst_n_q  <= rst_n;
  end

  for (genvar w = 0; w < NUM_WIN; w++) begin : g_window
    for (genvar k = 1; k < COMMIT_STAGES; k++) begin : g_stage
      a_commit_moves_on :
      assert property (@(posedge clk) disable iff (!rst_n) token[k][w] |=> token[k+1][w])
      else $error("window %0d commit stops at stage %0d", w, k);

      a_commit_in_order :
      assert property (@(posedge clk) disable iff (!rst_n) token[k+1][w] |-> token_q[k][w])
      else $error("window %0d commit reaches stage %0d out of order", w, k + 1);
    end

    a_enable_with_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        s2_enable[w] == enable_q[w] || token_q[2][w] || !rst_n_q)
    else $error("window %0d enable changed outside its commit", w);

    a_xlat_with_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        s4_xlat[w] == xlat_q[w] || token_q[4][w] || !rst_n_q)
    else $error("window %0d translated base changed outside its commit", w);
  end

endmodule

bind nk_xlat nk_xlat_chk #(
    .SIDE(SIDE),
    .TRACK_EN(TRACK_EN),
    .LANES(LANES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fp_valid(fp.valid),
    .fp_sop(fp.sop),
    .fp_eop(fp.eop),
    .fp_bad(fp.bad),
    .fp_tracked(fp.tracked),
    .fp_pfx(fp.pfx),
    .np_valid(np.valid),
    .np_pfx(np.pfx),
    .err(err),
    .regs_valid(regs.valid),
    .regs_write(regs.write),
    .lreq_valid(lreq.valid),
    .lreq_reg_read(lreq.reg_read),
    .desc_valid(desc.valid),
    .desc_guest(desc.guest),
    .desc_parity(desc.parity),
    .pend_inc(desc.pend_inc),
    .pend_inc_guest(desc.pend_inc_guest),
    .pend_inc_parity(desc.pend_inc_parity),
    .pend_drop(desc.pend_drop),
    .pend_drop_guest(desc.pend_drop_guest),
    .pend_drop_parity(desc.pend_drop_parity),
    .pipe_busy(desc.pipe_busy[0]),
    .token(u_regs.token),
    .s2_enable(s2_enable),
    .s4_xlat(s4_xlat)
);

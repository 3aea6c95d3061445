// Assertions for nk_regs
module nk_regs_chk
  import nk_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_SIDES-1:0] acc_valid,
    input logic [NUM_SIDES-1:0] acc_write,
    input logic [NUM_SIDES-1:0] status_read,
    input logic [NUM_SIDES-1:0] to_xlat_h,
    input logic [NUM_SIDES-1:0] to_xlat_c,
    input logic [NUM_SIDES-1:0] to_npt_h,
    input logic [NUM_SIDES-1:0] to_npt_c,
    input logic [NUM_SIDES-1:0] to_err,
    input logic [NUM_SIDES-1:0] to_trk,
    input logic [NUM_SIDES-1:0] to_db_h,
    input logic [NUM_SIDES-1:0] to_db_c,
    input logic [NUM_SIDES-1:0] to_msix,
    input logic [NUM_SIDES-1:0] trk_req
);

  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_side
    logic [8:0] owners;
    assign owners = {
      to_xlat_h[s],
      to_xlat_c[s],
      to_npt_h[s],
      to_npt_c[s],
      to_err[s] && !status_read[s],
      to_trk[s],
      to_db_h[s],
      to_db_c[s],
      to_msix[s]
    };

    // one owner per access
    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(owners));

    a_owner_needs_access :
    assert property (@(posedge clk) disable iff (!rst_n) owners != '0 |-> acc_valid[s]);

    // the STATUS read borrows the error channel for a plain read
    a_status_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        status_read[s] |-> acc_valid[s] && !acc_write[s] && owners == '0);
  end

  // the tracker channel stays quiet in the build without it
  a_tracker_req :
  assert property (@(posedge clk) disable iff (!rst_n) trk_req == (TRACKER_EN ? to_trk : '0));

endmodule

bind nk_regs nk_regs_chk #(
    .TRACKER_EN(TRACKER_EN)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .acc_valid(acc_valid),
    .acc_write(acc_write),
    .status_read(status_read),
    .to_xlat_h(to_xlat_h),
    .to_xlat_c(to_xlat_c),
    .to_npt_h(to_npt_h),
    .to_npt_c(to_npt_c),
    .to_err(to_err),
    .to_trk(to_trk),
    .to_db_h(to_db_h),
    .to_db_c(to_db_c),
    .to_msix(to_msix),
    .trk_req(csr_trk.req)
);

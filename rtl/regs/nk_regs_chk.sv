// Assertions for nk_regs
module nk_regs_chk
  import nk_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b1,
    parameter int unsigned LANES = 1,
    localparam int unsigned CHANNELS = NUM_SIDES * LANES
) (
    input logic clk,
    input logic rst_n,
    input logic [CHANNELS-1:0] acc_valid,
    input logic [CHANNELS-1:0] acc_write,
    input logic [CHANNELS-1:0][CSR_QW_ADDR_W-1:0] acc_addr,
    input logic [CHANNELS-1:0] status_read,
    input logic [CHANNELS-1:0] to_xlat_h,
    input logic [CHANNELS-1:0] to_xlat_c,
    input logic [CHANNELS-1:0] to_npt_h,
    input logic [CHANNELS-1:0] to_npt_c,
    input logic [CHANNELS-1:0] to_err,
    input logic [CHANNELS-1:0] to_trk,
    input logic [CHANNELS-1:0] to_db_h,
    input logic [CHANNELS-1:0] to_db_c,
    input logic [CHANNELS-1:0] to_msix,
    input logic [CHANNELS-1:0] trk_req,
    input logic [CHANNELS-1:0] msix_h_req,
    input logic [CHANNELS-1:0] msix_c_req,
    input logic [CHANNELS-1:0] err_req,
    input logic [CHANNELS-1:0] err_write,
    input logic [CHANNELS-1:0] db_h_req,
    input logic [CHANNELS-1:0] db_h_write,
    input logic [CHANNELS-1:0] db_c_req,
    input logic [CHANNELS-1:0] db_c_write,
    input logic [CHANNELS-1:0] msix_h_write,
    input logic [CHANNELS-1:0] msix_c_write,
    input logic [CHANNELS-1:0][CSR_QW_ADDR_W-1:0] msix_h_addr,
    input logic [CHANNELS-1:0][CSR_QW_ADDR_W-1:0] msix_c_addr,
    input logic [CHANNELS-1:0][63:0] err_rdata,
    input logic [CHANNELS-1:0][63:0] db_h_rdata,
    input logic [CHANNELS-1:0][63:0] db_c_rdata,
    input logic [CHANNELS-1:0][63:0] msix_h_rdata,
    input logic [CHANNELS-1:0][63:0] msix_c_rdata
);

  for (genvar s = 0; s < CHANNELS; s++) begin : g_channel
    localparam bit ON_H = s / LANES == int'(SIDE_H);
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

    // A channel carries only the access of its own side and lane, so the owners see the
    // accesses of a cycle in channel order. Each MSI-X unit sees its own side's lanes.
    a_channel_own_access :
    assert property (@(posedge clk) disable iff (!rst_n)
        (err_req[s] || db_h_req[s] || db_c_req[s] || msix_h_req[s] || msix_c_req[s]) |->
        acc_valid[s]);

    a_msix_side :
    assert property (@(posedge clk) disable iff (!rst_n) ON_H ? !msix_c_req[s] : !msix_h_req[s]);

    a_msix_addr :
    assert property (@(posedge clk) disable iff (!rst_n)
        (msix_h_req[s] && msix_h_addr[s] == acc_addr[s] && msix_h_write[s] == acc_write[s]) ||
        (msix_c_req[s] && msix_c_addr[s] == acc_addr[s] && msix_c_write[s] == acc_write[s]) ||
        !(msix_h_req[s] || msix_c_req[s]));

    // Owners answer one read with one word in the next cycle, on the read's channel, and
    // drive zero on every other channel and cycle.
    a_err_rdata :
    assert property (@(posedge clk) disable iff (!rst_n) err_rdata[s] != '0 |-> $past(
        err_req[s] && !err_write[s]
    ));

    a_db_h_rdata :
    assert property (@(posedge clk) disable iff (!rst_n) db_h_rdata[s] != '0 |-> $past(
        db_h_req[s] && !db_h_write[s]
    ));

    a_db_c_rdata :
    assert property (@(posedge clk) disable iff (!rst_n) db_c_rdata[s] != '0 |-> $past(
        db_c_req[s] && !db_c_write[s]
    ));

    a_msix_h_rdata :
    assert property (@(posedge clk) disable iff (!rst_n) msix_h_rdata[s] != '0 |-> $past(
        msix_h_req[s] && !msix_h_write[s]
    ));

    a_msix_c_rdata :
    assert property (@(posedge clk) disable iff (!rst_n) msix_c_rdata[s] != '0 |-> $past(
        msix_c_req[s] && !msix_c_write[s]
    ));
  end

  // the tracker channel stays quiet in the build without it
  a_tracker_req :
  assert property (@(posedge clk) disable iff (!rst_n) trk_req == (TRACKER_EN ? to_trk : '0));

endmodule

bind nk_regs nk_regs_chk #(
    .TRACKER_EN(TRACKER_EN),
    .LANES(LANES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .acc_valid(acc_valid),
    .acc_write(acc_write),
    .acc_addr(acc_addr),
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
    .trk_req(csr_trk.req),
    .msix_h_req(csr_msix_h.req),
    .msix_c_req(csr_msix_c.req),
    .err_req(csr_err.req),
    .err_write(csr_err.write),
    .db_h_req(csr_db_h.req),
    .db_h_write(csr_db_h.write),
    .db_c_req(csr_db_c.req),
    .db_c_write(csr_db_c.write),
    .msix_h_write(csr_msix_h.write),
    .msix_c_write(csr_msix_c.write),
    .msix_h_addr(csr_msix_h.addr),
    .msix_c_addr(csr_msix_c.addr),
    .err_rdata(csr_err.rdata),
    .db_h_rdata(csr_db_h.rdata),
    .db_c_rdata(csr_db_c.rdata),
    .msix_h_rdata(csr_msix_h.rdata),
    .msix_c_rdata(csr_msix_c.rdata)
);

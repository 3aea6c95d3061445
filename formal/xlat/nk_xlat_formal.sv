// Proof harness of epoch attribution through chassis RX framing and translation
module nk_xlat_formal
  import nk_pkg::*;
#(
    localparam int unsigned LATENCY = 6
) (
    input logic clk,

    // chassis RX pins
    input logic rx_valid,
    input logic rx_sop,
    input logic rx_eop,
    input logic [DATA_W-1:0] rx_data,
    input logic [DW_CNT_W-1:0] rx_dw_count,
    input logic rx_prefix_valid,
    input logic [PFX_W-1:0] rx_prefix,

    // epoch parity, configuration and the rest
    input logic epoch_parity,
    input cfg_side_t cfg_c,
    input cfg_side_t cfg_h,
    input logic contained,
    input logic peer_contained,
    input cr_rel_t cr_rel_egress,
    input cr_rel_t cr_rel_local,
    input cr_rel_t cr_rel_cpl,
    input logic trk_fp_left,
    input logic desc_left,
    input logic [NUM_SIDES-1:0] csr_req,
    input logic [NUM_SIDES-1:0] csr_write,
    input logic [NUM_SIDES-1:0][CSR_QW_ADDR_W-1:0] csr_addr,
    input logic [NUM_SIDES-1:0][7:0] csr_strb,
    input logic [NUM_SIDES-1:0][63:0] csr_wdata,
    input logic fp_ready
);

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  nk_ing_if ing ();
  nk_csr_if csr ();
  nk_qwr_if fp ();
  nk_npwr_if np ();
  nk_reg_if regs ();
  nk_lreq_if lreq ();
  nk_desc_if desc ();
  cr_rel_t cr_rel_xlat;

  assign csr.req = csr_req;
  assign csr.write = csr_write;
  assign csr.addr = csr_addr;
  assign csr.strb = csr_strb;
  assign csr.wdata = csr_wdata;
  assign fp.ready = fp_ready;
  assign regs.rdata[0] = '0;

  nk_rx_frame #(
      .SIDE(SIDE_C)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .rx_valid(rx_valid),
      .rx_sop(rx_sop),
      .rx_eop(rx_eop),
      .rx_data(rx_data),
      .rx_dw_count(rx_dw_count),
      .rx_prefix_valid(rx_prefix_valid),
      .rx_prefix(rx_prefix),
      .rx_cr_p_hdr(),
      .rx_cr_p_data(),
      .rx_cr_np_hdr(),
      .rx_cr_np_data(),
      .rx_cr_cpl_hdr(),
      .rx_cr_cpl_data(),
      .cfg_own(cfg_c),
      .cfg_peer(cfg_h),
      .contained(contained),
      .credits_open(1'b1),
      .epoch_parity({MAX_GUESTS{epoch_parity}}),
      .track_enable({MAX_GUESTS{1'b1}}),
      .cr_rel_xlat(cr_rel_xlat),
      .cr_rel_egress(cr_rel_egress),
      .cr_rel_local(cr_rel_local),
      .cr_rel_cpl(cr_rel_cpl),
      .trk_fp_left(trk_fp_left),
      .desc_left(desc_left),
      .ing(ing),
      .err()
  );

  nk_xlat #(
      .SIDE(SIDE_C),
      .TRACK_EN(1'b1)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ing(ing),
      .cfg_own(cfg_c),
      .cfg_peer(cfg_h),
      .peer_contained(peer_contained),
      .csr(csr),
      .fp(fp),
      .np(np),
      .regs(regs),
      .lreq(lreq),
      .desc(desc),
      .cr_rel(cr_rel_xlat),
      .err(),
      .cnt()
  );

  // Assumptions

  // The controller sends the beats of one TLP back to back, first beat with sop. The epoch
  // parity, the configuration, register writes, the prefix and every header field are free.
  // Every guest shares the one parity, so a write's guest, from its window or its PASID
  // entry, is free as well.
  logic rx_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_open <= 1'b0;
    end else if (rx_valid) begin
      rx_open <= !rx_eop;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume_rx_back_to_back : assume (!rx_open || (rx_valid && !rx_sop));
      assume_rx_sop_first : assume (rx_open || !rx_valid || rx_sop);
    end
  end

  // Attribution. RX framing reads the parity in the cycle in which it takes a TLP's first
  // beat, and every later beat belongs to the same TLP. We carry the parity of each taken
  // beat down a line as long as the pipeline.
  logic taken;
  logic attr_parity;
  logic beat_parity;
  logic [LATENCY:1] line_valid;
  logic [LATENCY:1] line_parity;
  logic [LATENCY:1] line_mwr;
  logic [LATENCY:1] line_sop;
  logic [LATENCY:1] line_eop;

  assign taken = u_rx.take || u_rx.close_now;
  assign beat_parity = u_rx.take_sop ? epoch_parity : attr_parity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      attr_parity <= 1'b0;
    end else if (u_rx.take_sop) begin
      attr_parity <= epoch_parity;
    end
  end

  // a posted write is known by its decoded kind at the first beat
  logic attr_mwr;
  logic beat_mwr;

  assign beat_mwr = u_rx.take_sop ? u_rx.dec_hdr[0].kind == TK_MWR : attr_mwr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      attr_mwr <= 1'b0;
    end else if (u_rx.take_sop) begin
      attr_mwr <= u_rx.dec_hdr[0].kind == TK_MWR;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= '0;
    end else begin
      line_valid <= {line_valid[LATENCY-1:1], taken};
    end
    line_parity <= {line_parity[LATENCY-1:1], beat_parity};
    line_mwr <= {line_mwr[LATENCY-1:1], beat_mwr};
    line_sop <= {line_sop[LATENCY-1:1], u_rx.take_sop};
    line_eop <= {line_eop[LATENCY-1:1], u_rx.close_now || u_rx.in_eop};
  end

  // the TLP of the last first beat to pass the translation input and the routing stage
  logic input_parity;
  logic input_mwr;
  logic route_parity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_parity <= 1'b0;
      input_mwr <= 1'b0;
      route_parity <= 1'b0;
    end else begin
      if (line_valid[1] && line_sop[1]) begin
        input_parity <= line_parity[1];
        input_mwr <= line_mwr[1];
      end
      if (line_valid[5] && line_sop[5]) route_parity <= line_parity[5];
    end
  end

  // Properties

  logic [1:0] busy_expected;
  logic line_consistent;

  // a later beat follows the one before it and belongs to the same TLP
  always_comb begin
    line_consistent = !(line_valid[LATENCY] && !line_sop[LATENCY] &&
        line_parity[LATENCY] != route_parity) && !(line_valid[5] && !line_sop[5] &&
        line_parity[5] != route_parity);
    for (int k = 1; k < LATENCY; k++) begin
      if (line_valid[k] && !line_sop[k] && !(line_valid[k+1] &&
          line_parity[k] == line_parity[k+1] && line_mwr[k] == line_mwr[k+1])) begin
        line_consistent = 1'b0;
      end
    end
  end

  always_comb begin
    busy_expected = '0;
    for (int k = 1; k <= LATENCY; k++) begin
      if (line_valid[k] && line_mwr[k]) busy_expected[line_parity[k]] = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      descriptor_parity_attributed :
      assert (!desc.valid[0] || (line_valid[LATENCY] &&
          line_eop[LATENCY] && desc.parity[0] == line_parity[LATENCY]));
      pending_parity_attributed :
      assert ((!desc.pend_inc[0] || (line_valid[LATENCY] &&
          line_sop[LATENCY] && desc.pend_inc_parity[0] == line_parity[LATENCY])) &&
          (!desc.pend_drop[0] || (line_valid[LATENCY] && line_eop[LATENCY] &&
          desc.pend_drop_parity[0] == line_parity[LATENCY])));
      pipe_busy_covers_writes : assert (desc.pipe_busy[0] == busy_expected);
      beats_follow : assert (line_consistent);
      input_register_follows :
      assert (!(u_rx.tlp_open && u_rx.in_link) ||
          (u_rx.in_valid && !u_rx.in_sop && rx_open == !u_rx.in_eop));
      open_tlp_attributed :
      assert (u_rx.out_parity == {MAX_GUESTS{attr_parity}} && (!u_rx.tlp_open ||
          (line_valid[1] && line_sop[1]) || (attr_parity == input_parity && attr_mwr == input_mwr)));
      holds_follow_first_beats :
      assert (u_dut.in_parity_hold == {MAX_GUESTS{input_parity}} &&
          u_dut.in_mwr_hold == input_mwr && u_dut.parity_hold == route_parity);
      stages_aligned :
      assert (u_dut.g_lane[0].in_valid == line_valid[1] &&
          u_dut.g_lane[0].st1_valid == line_valid[2] && u_dut.g_lane[0].st2_valid == line_valid[3] &&
          u_dut.g_lane[0].st3_valid == line_valid[4] && u_dut.g_lane[0].st4_valid == line_valid[5]);
      stages_carry_parity :
      assert (
          (!line_valid[1] || (u_dut.g_lane[0].in_beat.parity == {MAX_GUESTS{line_parity[1]}} &&
           u_dut.g_lane[0].in_beat.mwr == line_mwr[1] && u_dut.g_lane[0].in_beat.sop == line_sop[1] && u_dut.g_lane[0].in_beat.eop == line_eop[1])) &&
          (!line_valid[2] || (u_dut.g_lane[0].st1.parity == {MAX_GUESTS{line_parity[2]}} && u_dut.g_lane[0].st1.mwr == line_mwr[2] &&
           u_dut.g_lane[0].st1.sop == line_sop[2] && u_dut.g_lane[0].st1.eop == line_eop[2])) &&
          (!line_valid[3] || (u_dut.g_lane[0].st2.parity == {MAX_GUESTS{line_parity[3]}} && u_dut.g_lane[0].st2.mwr == line_mwr[3] &&
           u_dut.g_lane[0].st2.sop == line_sop[3] && u_dut.g_lane[0].st2.eop == line_eop[3])) &&
          (!line_valid[4] || (u_dut.g_lane[0].st3.parity == {MAX_GUESTS{line_parity[4]}} && u_dut.g_lane[0].st3.mwr == line_mwr[4] &&
           u_dut.g_lane[0].st3.sop == line_sop[4] && u_dut.g_lane[0].st3.eop == line_eop[4])) &&
          (!line_valid[5] || (u_dut.g_lane[0].st4.parity == {MAX_GUESTS{line_parity[5]}} && u_dut.g_lane[0].st4.mwr == line_mwr[5] &&
           u_dut.g_lane[0].st4.sop == line_sop[5] && u_dut.g_lane[0].st4.eop == line_eop[5])));
    end
  end

  always_comb begin
    if (rst_n) begin
      cover_descriptor : cover (desc.valid[0]);
      cover_descriptor_after_flip : cover (desc.valid[0] && desc.parity[0] != epoch_parity);
    end
  end

endmodule

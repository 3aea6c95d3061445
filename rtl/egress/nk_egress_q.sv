// Egress queues of one TX port: forwarded posted writes (FP), the bridge's own posted
// writes (LP), forwarded reads (NP), forwarded completions (FC) and the bridge's own
// completions (LC). FP and FC are cut-through RAM queues. Every NP, FC, LC and LP entry is
// stamped with the write counts of the queues it must not pass and becomes eligible when
// their read counts reach the stamps, so posted writes pass blocked reads and completions
// but nothing passes an older posted write. The arbiter sends the eligible heads that have
// credit to TX framing, and each forwarded TLP returns its RX credits to the peer port as
// it leaves. While a side is contained we flush, through the same arbiter, what waits toward
// it and the reads it made that wait here.
module nk_egress_q
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    parameter side_e SIDE = SIDE_H,
    parameter bit LP_RAM = 1'b1
) (
    input logic clk,
    input logic rst_n,
    nk_qwr_if.dst fp,
    nk_npwr_if.dst np,
    nk_qwr_if.dst fc,
    nk_qwr_if.dst lp_log,
    nk_qwr_if.dst lp_msg,
    nk_lcwr_if.dst lc,
    nk_tag_if.queue tag,
    nk_tx_if.queue tx,
    input logic contained,
    input logic peer_contained,
    input logic link_up,
    nk_refuse_if.src refuse,
    output cr_rel_t cr_rel,
    output logic trk_fp_left,
    output err_event_t err,
    output logic lp_drop_log,
    output logic lp_drop_msg,
    output logic flush_busy,
    output logic peer_flush_busy
);

  localparam side_e PEER = side_e'(~SIDE);

  localparam int unsigned OWED_W = CR_DATA_W + 1;
  localparam int unsigned REL_DATA_MAX = 127;

  // The prefix sits beside the beat or header in the same RAM word. Both words still fit the
  // macro columns that the queues use without it, so the RAMs cost nothing more.
  typedef struct packed {
    pfx_t  pfx;
    beat_t beat;
  } fp_entry_t;

  typedef struct packed {
    pfx_t pfx;
    logic [PCIE_TAG_W-1:0] orig_tag;
    logic [15:0] orig_req_id;
    logic [HDR_W-1:0] hdr;
  } np_entry_t;

  logic [NUM_QUEUES-1:0] head_valid;
  logic [NUM_QUEUES-1:0] eligible;
  beat_t [NUM_QUEUES-1:0] head;
  pfx_t [NUM_QUEUES-1:0] head_pfx;
  beat_t fp_head;
  pfx_t fp_pfx;
  beat_t lp_head;
  beat_t np_beat;
  beat_t fc_head;
  beat_t lc_beat;
  logic fp_valid;
  logic lp_valid;
  logic np_valid;
  logic fc_valid;
  logic lc_valid;
  logic fp_eligible;
  logic lp_eligible;
  logic np_eligible;
  logic fc_eligible;
  logic lc_eligible;
  logic [NUM_QUEUES-1:0] pop;
  logic [NUM_QUEUES-1:0] start;
  logic [NUM_QUEUES-1:0] flush;
  logic [NUM_QUEUES-1:0] drop_ok;
  logic [NUM_QUEUES-1:0] drop_start;
  logic dropping;
  logic fp_empty;
  logic [$clog2(LP_TLPS+1)-1:0] lp_tlps;
  logic np_empty;
  logic fc_empty;

  // TLP write and read counts of the stamped queues
  count_t fp_wr;
  count_t fp_rd;
  count_t lp_wr;
  count_t lp_rd;
  count_t fc_wr;
  count_t fc_rd;
  count_t fp_wr_next;
  count_t fp_rd_next;
  count_t lp_wr_next;
  count_t lp_rd_next;
  count_t fc_wr_next;
  count_t fc_rd_next;
  logic lp_wr_sop;

  assign fp_wr_next = fp_wr + count_t'(fp.valid[0] && fp.sop[0]);
  assign lp_wr_next = lp_wr + count_t'(lp_wr_sop);
  assign fc_wr_next = fc_wr + count_t'(fc.valid[0] && fc.sop[0]);
  assign fp_rd_next = fp_rd + count_t'(start[Q_FP]);
  assign lp_rd_next = lp_rd + count_t'(start[Q_LP]);
  assign fc_rd_next = fc_rd + count_t'(start[Q_FC]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fp_wr <= '0;
      fp_rd <= '0;
      lp_wr <= '0;
      lp_rd <= '0;
      fc_wr <= '0;
      fc_rd <= '0;
    end else begin
      fp_wr <= fp_wr_next;
      fp_rd <= fp_rd_next;
      lp_wr <= lp_wr_next;
      lp_rd <= lp_rd_next;
      fc_wr <= fc_wr_next;
      fc_rd <= fc_rd_next;
    end
  end

  // FP, with the prefix of each TLP on its first beat
  logic fp_write;
  beat_t fp_beat;
  fp_entry_t fp_push;
  fp_entry_t fp_entry;

  nk_egress_trim u_fp_trim (
      .clk(clk),
      .rst_n(rst_n),
      .valid(fp.valid[0]),
      .sop(fp.sop[0]),
      .eop(fp.eop[0]),
      .data(fp.data[0]),
      .dw_count(fp.dw_count[0]),
      .payload_dw(fp.payload_dw[0]),
      .bad(fp.bad[0]),
      .tracked(fp.tracked[0]),
      .write(fp_write),
      .beat(fp_beat)
  );

  assign fp.ready = 1'b1;
  assign fp_push  = '{pfx: fp.sop[0] ? fp.pfx[0] : '0, beat: fp_beat};

  nk_egress_ram_q #(
      .WIDTH($bits(fp_entry_t)),
      .DEPTH(FP_BEATS)
  ) u_fp (
      .clk(clk),
      .rst_n(rst_n),
      .push(fp_write),
      .push_data(fp_push),
      .pop(pop[Q_FP]),
      .head_valid(fp_valid),
      .head_data(fp_entry),
      .empty(fp_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .stored()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign fp_head = fp_entry.beat;
  assign fp_pfx = fp_entry.pfx;
  assign fp_eligible = 1'b1;

  // FC, stamped with FP and LP
  logic  fc_write;
  beat_t fc_beat;
  logic  fc_reached;

  nk_egress_trim u_fc_trim (
      .clk(clk),
      .rst_n(rst_n),
      .valid(fc.valid[0]),
      .sop(fc.sop[0]),
      .eop(fc.eop[0]),
      .data(fc.data[0]),
      .dw_count(fc.dw_count[0]),
      .payload_dw(fc.payload_dw[0]),
      .bad(fc.bad[0]),
      .tracked(1'b0),
      .write(fc_write),
      .beat(fc_beat)
  );

  assign fc.ready = 1'b1;

  nk_egress_ram_q #(
      .WIDTH($bits(beat_t)),
      .DEPTH(FC_BEATS)
  ) u_fc (
      .clk(clk),
      .rst_n(rst_n),
      .push(fc_write),
      .push_data(fc_beat),
      .pop(pop[Q_FC]),
      .head_valid(fc_valid),
      .head_data(fc_head),
      .empty(fc_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .stored()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  nk_egress_stamps #(
      .ENTRIES(FC_TLPS),
      .SOURCES(2)
  ) u_fc_stamps (
      .clk(clk),
      .rst_n(rst_n),
      .push(fc.valid[0] && fc.sop[0]),
      .push_stamp({lp_wr_next, fp_wr_next}),
      .pop(start[Q_FC]),
      .rd_count({lp_rd, fp_rd}),
      .rd_step({start[Q_LP], start[Q_FP]}),
      .head_reached(fc_reached)
  );

  assign fc_eligible = fc_reached;

  // LP, stamped with FP
  logic lp_complete;
  logic lp_reached;

  nk_egress_lp #(
      .LP_RAM(LP_RAM)
  ) u_lp (
      .clk(clk),
      .rst_n(rst_n),
      .lp_log(lp_log),
      .lp_msg(lp_msg),
      .pop(pop[Q_LP]),
      .head_valid(lp_valid),
      .head_complete(lp_complete),
      .head(lp_head),
      .wr_sop(lp_wr_sop),
      .complete_tlps(lp_tlps)
  );

  nk_egress_stamps #(
      .ENTRIES(LP_TLPS),
      .SOURCES(1)
  ) u_lp_stamps (
      .clk(clk),
      .rst_n(rst_n),
      .push(lp_wr_sop),
      .push_stamp(fp_wr_next),
      .pop(start[Q_LP]),
      .rd_count(fp_rd),
      .rd_step(start[Q_FP]),
      .head_reached(lp_reached)
  );

  assign lp_eligible = lp_complete && lp_reached;

  // NP, stamped with FP and LP; a head leaves only with a tag
  np_entry_t np_push;
  np_entry_t np_head;
  logic np_reached;

  assign np_push = '{
          pfx: np.pfx[0],
          orig_tag: np.orig_tag[0],
          orig_req_id: np.orig_req_id[0],
          hdr: np.hdr[0]
      };

  nk_egress_ram_q #(
      .WIDTH($bits(np_entry_t)),
      .DEPTH(NP_ENTRIES)
  ) u_np (
      .clk(clk),
      .rst_n(rst_n),
      .push(np.valid[0]),
      .push_data(np_push),
      .pop(pop[Q_NP]),
      .head_valid(np_valid),
      .head_data(np_head),
      .empty(np_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .stored()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  nk_egress_stamps #(
      .ENTRIES(NP_ENTRIES),
      .SOURCES(2)
  ) u_np_stamps (
      .clk(clk),
      .rst_n(rst_n),
      .push(np.valid[0]),
      .push_stamp({lp_wr_next, fp_wr_next}),
      .pop(start[Q_NP]),
      .rd_count({lp_rd, fp_rd}),
      .rd_step({start[Q_LP], start[Q_FP]}),
      .head_reached(np_reached)
  );

  assign np_eligible = np_reached && tag.avail;

  // the forwarded read carries the tracker's tag, upper tag bits zero
  always_comb begin
    np_beat = '0;
    np_beat.sop = 1'b1;
    np_beat.eop = 1'b1;
    np_beat.dw_count = DW_CNT_W'(HDR_SLOT_DW);
    np_beat.data[HDR_W-1:0] = np_head.hdr;
    np_beat.data[23] = 1'b0;
    np_beat.data[19] = 1'b0;
    np_beat.data[47:40] = tag.tag;
  end

  assign tag.take = start[Q_NP] && !drop_ok[Q_NP];
  assign tag.hdr = np_head.hdr;
  assign tag.orig_req_id = np_head.orig_req_id;
  assign tag.orig_tag = np_head.orig_tag;

  // LC, stamped with FP, LP and FC
  short_tlp_t lc_push;
  short_tlp_t lc_head;
  logic lc_empty;
  logic lc_full;
  logic lc_reached;
  logic [$clog2(LC_ENTRIES+1)-1:0] lc_count;

  assign lc_push  = '{data_dw: lc.data_dw, data: lc.data, hdr: lc.hdr};
  assign lc.ready = !lc_full;

  nk_fifo #(
      .WIDTH($bits(short_tlp_t)),
      .DEPTH(LC_ENTRIES)
  ) u_lc (
      .clk(clk),
      .rst_n(rst_n),
      .push(lc.valid && !lc_full),
      .push_data(lc_push),
      .pop(pop[Q_LC]),
      .head(lc_head),
      .empty(lc_empty),
      .full(lc_full),
      .count(lc_count)
  );

  nk_egress_stamps #(
      .ENTRIES(LC_ENTRIES),
      .SOURCES(3)
  ) u_lc_stamps (
      .clk(clk),
      .rst_n(rst_n),
      .push(lc.valid && !lc_full),
      .push_stamp({fc_wr_next, lp_wr_next, fp_wr_next}),
      .pop(start[Q_LC]),
      .rd_count({fc_rd, lp_rd, fp_rd}),
      .rd_step({start[Q_FC], start[Q_LP], start[Q_FP]}),
      .head_reached(lc_reached)
  );

  assign lc_valid = !lc_empty;
  assign lc_beat = short_beat(lc_head);
  assign lc_eligible = lc_reached;

  // Containment flush. Everything toward a contained side is dropped, a read being refused
  // with UR toward its requester, except what the bridge makes for the side after
  // containment began: LC keeps those completions while the link is up, because the side's
  // own register reads are still answered, and LP keeps those writes, because they carry the
  // side's containment and error interrupts.
  // Reads of a contained peer are dropped without an answer. Nothing toward the side can be
  // sent while it is contained, but a TLP already granted goes out whole.
  logic contained_q;
  logic contain_start;
  logic [$bits(lc_count)-1:0] lc_drop_count;
  logic [$bits(lp_tlps)-1:0] lp_drop_count;
  logic lc_flush;
  logic lp_flush;

  assign contain_start = contained && !contained_q;
  assign lc_flush = contained && (lc_drop_count != '0 || contain_start || !link_up);
  assign lp_flush = contained && (lp_drop_count != '0 || contain_start);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contained_q   <= 1'b0;
      lc_drop_count <= '0;
      lp_drop_count <= '0;
    end else begin
      contained_q <= contained;
      if (!contained) begin
        lc_drop_count <= '0;
      end else if (contain_start) begin
        lc_drop_count <= lc_count - $bits(lc_count)'(start[Q_LC]);
      end else if (start[Q_LC] && lc_drop_count != '0) begin
        lc_drop_count <= lc_drop_count - 1'b1;
      end
      if (!contained) begin
        lp_drop_count <= '0;
      end else if (contain_start) begin
        lp_drop_count <= lp_tlps - $bits(lp_tlps)'(start[Q_LP]);
      end else if (start[Q_LP] && lp_drop_count != '0) begin
        lp_drop_count <= lp_drop_count - 1'b1;
      end
    end
  end

  assign flush[Q_FP] = contained;
  assign flush[Q_LP] = lp_flush;
  assign flush[Q_NP] = contained || peer_contained;
  assign flush[Q_FC] = contained;
  assign flush[Q_LC] = lc_flush;

  assign drop_ok[Q_FP] = contained;
  assign drop_ok[Q_LP] = lp_flush && lp_complete;
  assign drop_ok[Q_NP] = peer_contained || (contained && refuse.ready);
  assign drop_ok[Q_FC] = contained;
  assign drop_ok[Q_LC] = lc_flush;

  assign drop_start = start & drop_ok;

  // a refused read goes to the requester's local request unit
  assign refuse.valid = drop_start[Q_NP] && !peer_contained;
  assign refuse.hdr = np_head.hdr;
  assign refuse.orig_req_id = np_head.orig_req_id;
  assign refuse.orig_tag = np_head.orig_tag;

  // queue order Q_FP, Q_LP, Q_NP, Q_FC, Q_LC from bit 0
  assign head_valid = {lc_valid, fc_valid, np_valid, lp_valid, fp_valid};
  assign eligible = ~flush & {lc_eligible, fc_eligible, np_eligible, lp_eligible, fp_eligible};
  assign head = {lc_beat, fc_head, np_beat, lp_head, fp_head};

  // only forwarded writes and reads carry a prefix
  always_comb begin
    head_pfx = '0;
    head_pfx[Q_FP] = fp_pfx;
    head_pfx[Q_NP] = np_head.pfx;
  end

  // arbitration and output register
  nk_egress_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(head_valid),
      .eligible(eligible),
      .drop_ok(drop_ok),
      .head(head),
      .head_pfx(head_pfx),
      .pop(pop),
      .start(start),
      .dropping(dropping),
      .tx(tx)
  );

  // RX credits of the peer port, returned as forwarded TLPs leave
  logic fp_leaves;
  logic fc_leaves;
  logic [CR_DATA_W-1:0] p_left_data;
  logic [CR_DATA_W-1:0] cpl_left_data;
  logic [OWED_W-1:0] p_owed;
  logic [OWED_W-1:0] cpl_owed;
  logic [OWED_W-1:0] p_owed_sum;
  logic [OWED_W-1:0] cpl_owed_sum;
  logic [6:0] p_release;
  logic [6:0] cpl_release;

  assign fp_leaves = pop[Q_FP] && fp_head.eop;
  assign fc_leaves = pop[Q_FC] && fc_head.eop;

  // Data credits are summed a cycle later, off the grant path, and beyond what one cycle
  // carries they follow in later cycles. What stays owed is the sum less the most one cycle
  // carries, or nothing, so that subtraction runs beside the compare and not after it.
  logic p_over;
  logic cpl_over;
  logic [OWED_W-1:0] p_owed_rest;
  logic [OWED_W-1:0] cpl_owed_rest;

  assign p_owed_sum = p_owed + OWED_W'(p_left_data);
  assign cpl_owed_sum = cpl_owed + OWED_W'(cpl_left_data);
  assign p_over = p_owed_sum > OWED_W'(REL_DATA_MAX);
  assign cpl_over = cpl_owed_sum > OWED_W'(REL_DATA_MAX);
  assign p_release = p_over ? 7'(REL_DATA_MAX) : p_owed_sum[6:0];
  assign cpl_release = cpl_over ? 7'(REL_DATA_MAX) : cpl_owed_sum[6:0];
  assign p_owed_rest = p_over ? p_owed_sum - OWED_W'(REL_DATA_MAX) : '0;
  assign cpl_owed_rest = cpl_over ? cpl_owed_sum - OWED_W'(REL_DATA_MAX) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_left_data <= '0;
      cpl_left_data <= '0;
      p_owed <= '0;
      cpl_owed <= '0;
      cr_rel <= CR_REL_NONE;
      trk_fp_left <= 1'b0;
    end else begin
      p_left_data <= fp_leaves ? fp_head.need : '0;
      cpl_left_data <= fc_leaves ? fc_head.need : '0;
      p_owed <= p_owed_rest;
      cpl_owed <= cpl_owed_rest;
      cr_rel.p_hdr <= 2'(fp_leaves && !fp_head.tracked);
      cr_rel.p_data <= p_release;
      cr_rel.np_hdr <= 2'(start[Q_NP]);
      cr_rel.np_data <= '0;
      cr_rel.cpl_hdr <= 2'(fc_leaves);
      cr_rel.cpl_data <= cpl_release;
      trk_fp_left <= fp_leaves && fp_head.tracked;
    end
  end

  // Every forwarded posted write dropped and every read refused or dropped by the flush is
  // reported on the side it came from, with the prefix it was to be sent with. The bridge's
  // own writes are not, because a report raises an error interrupt, whose message toward a
  // contained side would be dropped and reported again. Completions are dropped silently.
  pfx_t drop_pfx;

  assign drop_pfx = drop_start[Q_NP] ? np_head.pfx : fp_pfx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err <= '{
          valid: 1'b0,
          etype: ERR_CONTAINED_DROP,
          side: PEER,
          hdr: '0,
          pfx_valid: 1'b0,
          pfx: '0
      };
    end else begin
      err.valid <= drop_start[Q_FP] || drop_start[Q_NP];
      err.etype <= ERR_CONTAINED_DROP;
      err.side <= PEER;
      err.hdr <= drop_start[Q_NP] ? np_head.hdr : fp_head.data[HDR_W-1:0];
      err.pfx_valid <= (drop_start[Q_FP] || drop_start[Q_NP]) && drop_pfx.present;
      err.pfx <= drop_pfx.present ? pfx_dword(drop_pfx) : '0;
    end
  end

  // The bridge's own writes that the flush drops are counted instead, by kind.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lp_drop_log <= 1'b0;
      lp_drop_msg <= 1'b0;
    end else begin
      lp_drop_log <= drop_start[Q_LP] && !lp_head.tracked;
      lp_drop_msg <= drop_start[Q_LP] && lp_head.tracked;
    end
  end

  // work left for the containment of this side, and of the peer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_busy <= 1'b0;
      peer_flush_busy <= 1'b0;
    end else begin
      flush_busy <= contained && (!fp_empty || !np_empty || !fc_empty || lp_drop_count != '0 ||
          lc_drop_count != '0 || (!link_up && !lc_empty) || dropping);
      peer_flush_busy <= peer_contained && !np_empty;
    end
  end

endmodule

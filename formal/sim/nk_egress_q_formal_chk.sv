// Simulation twin of the egress queue proofs
module nk_egress_q_formal_chk
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    // longest TLP: 4096 bytes of payload after the 48 bytes of the first beat
    parameter int unsigned MAX_BEATS = 65
) (
    input logic clk,
    input logic rst_n,
    input logic fp_valid,
    input logic fp_sop,
    input logic fp_eop,
    input logic [HDR_W-1:0] fp_hdr,
    input pfx_t fp_pfx,
    input logic [10:0] fp_payload_dw,
    input logic fc_valid,
    input logic fc_sop,
    input logic fc_eop,
    input logic [HDR_W-1:0] fc_hdr,
    input logic [10:0] fc_payload_dw,
    input logic np_valid,
    input logic [HDR_W-1:0] np_hdr,
    input pfx_t np_pfx,
    input logic msg_take,
    input logic [HDR_W-1:0] msg_hdr,
    input logic log_take,
    input logic log_sop,
    input logic log_eop,
    input logic [HDR_W-1:0] log_hdr,
    input logic lc_take,
    input logic [HDR_W-1:0] lc_hdr,
    input logic [NUM_QUEUES-1:0] start,
    input logic [NUM_QUEUES-1:0] drop_start,
    input logic [NUM_QUEUES-1:0] request,
    input beat_t [NUM_QUEUES-1:0] head,
    input pfx_t [NUM_QUEUES-1:0] head_pfx,
    input logic tx_valid,
    input logic tx_sop,
    input logic tx_eop,
    input logic [HDR_W-1:0] tx_hdr,
    input pfx_t tx_pfx
);

  // one record per TLP in each queue: its header and prefix, the beats stored so far, and how
  // many TLPs of FP, LP and FC had entered by its own entry cycle
  typedef struct {
    logic [HDR_W-1:0] hdr;
    pfx_t pfx;
    int beats;
    bit closed;
    int fp;
    int lp;
    int fc;
  } entry_t;

  entry_t held[NUM_QUEUES][$];
  int entered[NUM_QUEUES];
  int left[NUM_QUEUES];
  int allowed[NUM_QUEUES];
  int beats_in[NUM_QUEUES];
  bit open[NUM_QUEUES];

  function automatic int beats_allowed(input logic [10:0] payload_dw);
    int tail_bytes;
    tail_bytes = int'(payload_dw) * 4 - 48;
    return (tail_bytes <= 0) ? 1 : 1 + (tail_bytes + 63) / 64;
  endfunction

  // the header as it leaves: a read carries the tracker tag and Tag[9:8] zero
  function automatic logic [HDR_W-1:0] sent_form(input int q, input logic [HDR_W-1:0] hdr,
                                                 input logic [HDR_W-1:0] seen);
    logic [HDR_W-1:0] form;
    form = hdr;
    if (q == Q_NP) begin
      form[47:40] = seen[47:40];
      form[23] = 1'b0;
      form[19] = 1'b0;
    end
    return form;
  endfunction

  // the TLP granted in the last cycle, and the one on TX with its beats sent and stored
  int   granted;
  int   sending;
  int   sent_beats;
  int   stored_beats;
  bit   stored_all;
  logic order_ok;
  logic leave_ok;
  logic beats_ok;

  function automatic void store_beat(input int q, input logic sop, input logic eop,
                                     input logic [10:0] payload_dw);
    if (sop) begin
      allowed[q] = (q == Q_LP) ? LP_BEATS : beats_allowed(payload_dw);
      open[q] = !eop && allowed[q] > 1;
      held[q][$].closed = !open[q];
    end else if (open[q]) begin
      open[q] = !eop && beats_in[q] + 1 < allowed[q];
      if (held[q].size() > 0) begin
        held[q][$].beats++;
        held[q][$].closed = !open[q];
      end else if (sending == q) begin
        stored_beats++;
        stored_all = !open[q];
      end
    end
    beats_in[q] = sop ? 1 : beats_in[q] + 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        held[q].delete();
        entered[q] = 0;
        left[q] = 0;
        allowed[q] = 0;
        beats_in[q] = 0;
        open[q] = 0;
      end
      granted = -1;
      sending = -1;
      sent_beats = 0;
      stored_beats = 0;
      stored_all = 0;
      order_ok <= 1'b1;
      leave_ok <= 1'b1;
      beats_ok <= 1'b1;
    end else begin
      entry_t entry;
      logic [NUM_QUEUES-1:0] enter;
      logic [NUM_QUEUES-1:0][HDR_W-1:0] enter_hdr;
      pfx_t [NUM_QUEUES-1:0] enter_pfx;
      logic order_now;
      logic leave_now;
      logic beats_now;

      order_now = 1'b1;
      leave_now = 1'b1;
      beats_now = 1'b1;

      // the next beat of the TLP on TX
      if (sending >= 0) begin
        sent_beats++;
        beats_now = tx_valid && !tx_sop && sent_beats <= stored_beats &&
            tx_eop == (stored_all && sent_beats == stored_beats);
        if (tx_eop || !tx_valid) sending = -1;
      end

      // the first beat of the TLP granted in the last cycle
      if (tx_valid && tx_sop) begin
        if (granted < 0 || held[granted].size() == 0) begin
          leave_now = 1'b0;
        end else begin
          entry = held[granted].pop_front();
          leave_now = tx_hdr == sent_form(granted, entry.hdr, tx_hdr) && tx_pfx == entry.pfx;
          if (granted != Q_FP) begin
            order_now = left[Q_FP] >= entry.fp && (granted == Q_LP || left[Q_LP] >= entry.lp) &&
                (granted != Q_LC || left[Q_FC] >= entry.fc);
          end
          left[granted]++;
          sent_beats = 1;
          stored_beats = entry.beats;
          stored_all = entry.closed;
          beats_now = beats_now && tx_eop == (entry.closed && entry.beats == 1);
          sending = tx_eop ? -1 : granted;
        end
      end

      // flushed TLPs leave in the cycle of their grant
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (drop_start[q]) begin
          if (held[q].size() == 0) begin
            leave_now = 1'b0;
          end else begin
            entry = held[q].pop_front();
            leave_now = leave_now && head[q].data[HDR_W-1:0] ==
                sent_form(q, entry.hdr, head[q].data[HDR_W-1:0]) && head_pfx[q].present ==
                entry.pfx.present && (!entry.pfx.present || head_pfx[q] == entry.pfx);
            left[q]++;
          end
        end
      end
      granted = -1;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (start[q] && !drop_start[q]) granted = q;
      end

      // entries, counted in their own cycle
      enter = '0;
      enter[Q_FP] = fp_valid && fp_sop;
      enter[Q_FC] = fc_valid && fc_sop;
      enter[Q_NP] = np_valid;
      enter[Q_LP] = msg_take || (log_take && log_sop);
      enter[Q_LC] = lc_take;
      enter_hdr[Q_FP] = fp_hdr;
      enter_hdr[Q_FC] = fc_hdr;
      enter_hdr[Q_NP] = np_hdr;
      enter_hdr[Q_LP] = msg_take ? msg_hdr : log_hdr;
      enter_hdr[Q_LC] = lc_hdr;
      // only forwarded writes and reads keep a prefix, and an absent one leaves as zero
      enter_pfx = '0;
      if (fp_pfx.present) enter_pfx[Q_FP] = fp_pfx;
      if (np_pfx.present) enter_pfx[Q_NP] = np_pfx;
      for (int q = 0; q < NUM_QUEUES; q++) entered[q] += int'(enter[q]);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (enter[q]) begin
          entry.hdr = enter_hdr[q];
          entry.pfx = enter_pfx[q];
          entry.beats = 1;
          entry.closed = 1'b1;
          entry.fp = entered[Q_FP];
          entry.lp = entered[Q_LP];
          entry.fc = entered[Q_FC];
          held[q].push_back(entry);
        end
      end

      // beats stored, forwarded TLPs cut at the last beat their Length allows
      if (fp_valid) store_beat(Q_FP, fp_sop, fp_eop, fp_payload_dw);
      if (fc_valid) store_beat(Q_FC, fc_sop, fc_eop, fc_payload_dw);
      if (msg_take) store_beat(Q_LP, 1'b1, 1'b1, '0);
      if (log_take) store_beat(Q_LP, log_sop, log_eop, '0);

      order_ok <= order_now;
      leave_ok <= leave_now;
      beats_ok <= beats_now;
    end
  end

  // The checks below are registered, so each one fails a cycle after its event.

  // Nothing passes an older posted write (or, for LC, an older forwarded completion). The
  // counts of what left include the flushed TLPs.
  a_after_older :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("a TLP left TX ahead of an older posted write or forwarded completion");

  // In each queue the TLP that leaves is the oldest one still in it, with its own prefix, sent
  // or flushed, and a queue with nothing in it lets nothing leave.
  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) leave_ok)
  else $error("a TLP left out of its queue's order, or twice");

  // Its beats leave back to back, as many as were stored, with eop on the last.
  a_beats_whole :
  assert property (@(posedge clk) disable iff (!rst_n) beats_ok)
  else $error("a TLP left TX with a gap, or with more or fewer beats than were stored");

  // A head that requests in every cycle starts within six of the longest TLPs: the one on
  // the port and five others of the other classes and of its class partner.
  int request_wait[NUM_QUEUES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) request_wait[q] <= 0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        request_wait[q] <= (request[q] && !start[q]) ? request_wait[q] + 1 : 0;
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_request_served :
    assert property (@(posedge clk) disable iff (!rst_n) request_wait[q] < 6 * MAX_BEATS)
    else $error("a requesting head waited longer than six of the longest TLPs");
  end

endmodule

bind nk_egress_q nk_egress_q_formal_chk u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fp_valid(fp.valid[0]),
    .fp_sop(fp.sop[0]),
    .fp_eop(fp.eop[0]),
    .fp_hdr(fp.data[0][HDR_W-1:0]),
    .fp_pfx(fp.pfx[0]),
    .fp_payload_dw(fp.payload_dw[0]),
    .fc_valid(fc.valid[0]),
    .fc_sop(fc.sop[0]),
    .fc_eop(fc.eop[0]),
    .fc_hdr(fc.data[0][HDR_W-1:0]),
    .fc_payload_dw(fc.payload_dw[0]),
    .np_valid(np.valid[0]),
    .np_hdr(np.hdr[0]),
    .np_pfx(np.pfx[0]),
    .msg_take(lp_msg.valid[0] && lp_msg.ready),
    .msg_hdr(lp_msg.data[0][HDR_W-1:0]),
    .log_take(lp_log.valid[0] && lp_log.ready),
    .log_sop(lp_log.sop[0]),
    .log_eop(lp_log.eop[0]),
    .log_hdr(lp_log.data[0][HDR_W-1:0]),
    .lc_take(lc.valid && lc.ready),
    .lc_hdr(lc.hdr),
    .start(start),
    .drop_start(drop_start),
    .request(u_arb.request),
    .head(head),
    .head_pfx(head_pfx),
    .tx_valid(tx.valid),
    .tx_sop(tx.sop),
    .tx_eop(tx.eop),
    .tx_hdr(tx.data[HDR_W-1:0]),
    .tx_pfx(tx.pfx)
);

// Twins of the supporting invariants of the egress ordering proofs: every stamp that is not
// reached lies no further ahead of its source's read count than the source's write count,
// and only the queue whose TLP holds the port has a head without sop.
module nk_egress_q_stamps_chk
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    parameter int unsigned NP_TLPS  = NP_ENTRIES,
    parameter int unsigned FC_TABLE = FC_TLPS,
    parameter int unsigned LP_TABLE = LP_TLPS,
    parameter int unsigned LC_TABLE = LC_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_QUEUES-1:0] push,
    input logic [NUM_QUEUES-1:0] start,
    input count_t [2:0] written,
    input count_t [2:0] granted,
    input count_t [NP_TLPS-1:0][1:0] np_stamp,
    input logic [NP_TLPS-1:0][1:0] np_reached,
    input logic [$clog2(NP_TLPS)-1:0] np_rd_idx,
    input count_t [FC_TABLE-1:0][1:0] fc_stamp,
    input logic [FC_TABLE-1:0][1:0] fc_reached,
    input logic [$clog2(FC_TABLE)-1:0] fc_rd_idx,
    input count_t [LP_TABLE-1:0][0:0] lp_stamp,
    input logic [LP_TABLE-1:0][0:0] lp_reached,
    input logic [$clog2(LP_TABLE)-1:0] lp_rd_idx,
    input count_t [LC_TABLE-1:0][2:0] lc_stamp,
    input logic [LC_TABLE-1:0][2:0] lc_reached,
    input logic [$clog2(LC_TABLE)-1:0] lc_rd_idx,
    input logic [NUM_QUEUES-1:0] head_valid,
    input logic [NUM_QUEUES-1:0] head_sop,
    input logic busy,
    input logic [NUM_QUEUES-1:0] current
);

  // sources of the counts: FP, LP, FC
  localparam int unsigned S_FP = 0;
  localparam int unsigned S_LP = 1;
  localparam int unsigned S_FC = 2;

  int in_table[NUM_QUEUES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) in_table[q] <= 0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        in_table[q] <= in_table[q] + int'(push[q]) - int'(start[q]);
      end
    end
  end

  function automatic bit stamp_within(input bit reached, input count_t stamp, input int source);
    return reached ||
        count_t'(stamp - granted[source]) <= count_t'(written[source] - granted[source]);
  endfunction

  bit stamps_ok;

  always_comb begin
    stamps_ok = 1'b1;
    for (int p = 0; p < in_table[Q_NP] && p < NP_TLPS; p++) begin
      int e;
      e = (int'(np_rd_idx) + p) % NP_TLPS;
      stamps_ok &= stamp_within(
          np_reached[e][0], np_stamp[e][0], S_FP
      ) && stamp_within(
          np_reached[e][1], np_stamp[e][1], S_LP
      );
    end
    for (int p = 0; p < in_table[Q_FC] && p < FC_TABLE; p++) begin
      int e;
      e = (int'(fc_rd_idx) + p) % FC_TABLE;
      stamps_ok &= stamp_within(
          fc_reached[e][0], fc_stamp[e][0], S_FP
      ) && stamp_within(
          fc_reached[e][1], fc_stamp[e][1], S_LP
      );
    end
    for (int p = 0; p < in_table[Q_LP] && p < LP_TABLE; p++) begin
      int e;
      e = (int'(lp_rd_idx) + p) % LP_TABLE;
      stamps_ok &= stamp_within(lp_reached[e][0], lp_stamp[e][0], S_FP);
    end
    for (int p = 0; p < in_table[Q_LC] && p < LC_TABLE; p++) begin
      int e;
      e = (int'(lc_rd_idx) + p) % LC_TABLE;
      stamps_ok &= stamp_within(
          lc_reached[e][0], lc_stamp[e][0], S_FP
      ) && stamp_within(
          lc_reached[e][1], lc_stamp[e][1], S_LP
      ) && stamp_within(
          lc_reached[e][2], lc_stamp[e][2], S_FC
      );
    end
  end

  a_stamps_within :
  assert property (@(posedge clk) disable iff (!rst_n) stamps_ok)
  else $error("a waiting stamp lies beyond its source's write count");

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_head
    a_head_sop :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[q] |-> head_sop[q] == !(busy && current[q]))
    else $error("a queue head without sop while its TLP does not hold the port, or the reverse");
  end

endmodule

bind nk_egress_q nk_egress_q_stamps_chk u_stamps_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push({
      lc.valid && lc.ready,
      fc.valid[0] && fc.sop[0],
      np.valid[0],
      lp_wr_sop,
      fp.valid[0] && fp.sop[0]
    }),
    .start(start),
    .written({fc_wr, lp_wr, fp_wr}),
    .granted({fc_rd, lp_rd, fp_rd}),
    .np_stamp(u_np_stamps.stamp),
    .np_reached(u_np_stamps.reached),
    .np_rd_idx(u_np_stamps.rd_idx),
    .fc_stamp(u_fc_stamps.stamp),
    .fc_reached(u_fc_stamps.reached),
    .fc_rd_idx(u_fc_stamps.rd_idx),
    .lp_stamp(u_lp_stamps.stamp),
    .lp_reached(u_lp_stamps.reached),
    .lp_rd_idx(u_lp_stamps.rd_idx),
    .lc_stamp(u_lc_stamps.stamp),
    .lc_reached(u_lc_stamps.reached),
    .lc_rd_idx(u_lc_stamps.rd_idx),
    .head_valid(head_valid),
    .head_sop({head[4][0].sop, head[3][0].sop, head[2][0].sop, head[1][0].sop, head[0][0].sop}),
    .busy(u_arb.busy),
    .current(u_arb.current)
);

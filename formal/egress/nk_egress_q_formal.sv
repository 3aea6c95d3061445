// Proof harness of the egress queues of one TX port at small queue sizes, as H TX with LP in
// RAM, or as C TX with LP in flops when LP_FLOPS is defined
module nk_egress_q_formal
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    parameter bit PROGRESS = 1'b0,
    parameter logic [4:0] WATCH = 5'b11111,
    parameter int unsigned WAIT_BOUND = 24,
    // beats a RAM queue may hold; from four on, beats pass through the RAM
    parameter int unsigned ROOM_BEATS = 2,
    localparam int unsigned RAM_BEATS = 2,
    localparam int unsigned TLP_ENTRIES = 2,
    localparam int unsigned MAX_BEATS = 2,
    localparam int unsigned CREDIT_WAIT = 4,
`ifdef LP_FLOPS
    localparam bit LP_RAM = 1'b0,
`else
    localparam bit LP_RAM = 1'b1,
`endif
    localparam side_e SIDE = LP_RAM ? SIDE_H : SIDE_C,
    localparam int unsigned LP_ENTRIES = LP_RAM ? TLP_ENTRIES : LP_MSG_ENTRIES
) (
    input logic clk,

    // forwarded posted writes and completions
    input logic fp_valid,
    input logic fp_sop,
    input logic fp_eop,
    input logic [1:0] fp_data,
    input logic [DW_CNT_W-1:0] fp_dw_count,
    input logic [10:0] fp_payload_dw,
    input logic fp_bad,
    input logic fp_tracked,
    input logic fc_valid,
    input logic fc_sop,
    input logic fc_eop,
    input logic [1:0] fc_data,
    input logic [DW_CNT_W-1:0] fc_dw_count,
    input logic [10:0] fc_payload_dw,
    input logic fc_bad,

    // forwarded reads
    input logic np_valid,
    input logic [1:0] np_hdr,
    input logic [15:0] np_orig_req_id,
    input logic [PCIE_TAG_W-1:0] np_orig_tag,

    // the bridge's own writes and completions
    input logic log_valid,
    input logic log_sop,
    input logic log_eop,
    input logic [1:0] log_data,
    input logic [DW_CNT_W-1:0] log_dw_count,
    input logic [10:0] log_payload_dw,
    input logic log_bad,
    input logic msg_valid,
    input logic [1:0] msg_data,
    input logic [DW_CNT_W-1:0] msg_dw_count,
    input logic [10:0] msg_payload_dw,
    input logic msg_bad,
    input logic lc_valid,
    input logic [1:0] lc_hdr,
    input logic [1:0] lc_data_dw,

    // tags, credits, containment
    input logic tag_avail,
    input logic [TAG_W-1:0] tag_tag,
    input logic [2:0] hdr_ok,
    input logic [2:0][CR_DATA_W:0] data_avail,
    input logic [2:0] data_inf,
    input logic contained,
    input logic peer_contained,
    input logic link_up,
    input logic refuse_ready
);

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Only the two bits that mark a TLP are followed through the queues. The queues carry the
  // rest of every header and payload without reading it, so it is held at zero, which keeps
  // the RAMs narrow.
  nk_qwr_if fp ();
  nk_npwr_if np ();
  nk_qwr_if fc ();
  nk_qwr_if lp_log ();
  nk_qwr_if lp_msg ();
  nk_lcwr_if lc ();
  nk_tag_if tag ();
  nk_tx_if tx ();
  nk_refuse_if refuse ();

  assign fp.valid[0] = fp_valid;
  assign fp.sop[0] = fp_sop;
  assign fp.eop[0] = fp_eop;
  assign fp.data[0] = DATA_W'(fp_data);
  assign fp.dw_count[0] = fp_dw_count;
  assign fp.payload_dw[0] = fp_payload_dw;
  assign fp.bad[0] = fp_bad;
  assign fp.tracked[0] = fp_tracked;
  assign fc.valid[0] = fc_valid;
  assign fc.sop[0] = fc_sop;
  assign fc.eop[0] = fc_eop;
  assign fc.data[0] = DATA_W'(fc_data);
  assign fc.dw_count[0] = fc_dw_count;
  assign fc.payload_dw[0] = fc_payload_dw;
  assign fc.bad[0] = fc_bad;
  assign fc.tracked[0] = 1'b0;
  assign np.valid[0] = np_valid;
  assign np.hdr[0] = HDR_W'(np_hdr);
  assign np.orig_req_id[0] = np_orig_req_id;
  assign np.orig_tag[0] = np_orig_tag;
  assign lp_log.valid[0] = log_valid;
  assign lp_log.sop[0] = log_sop;
  assign lp_log.eop[0] = log_eop;
  assign lp_log.data[0] = DATA_W'(log_data);
  assign lp_log.dw_count[0] = log_dw_count;
  assign lp_log.payload_dw[0] = log_payload_dw;
  assign lp_log.bad[0] = log_bad;
  assign lp_log.tracked[0] = 1'b0;
  assign lp_msg.valid[0] = msg_valid;
  assign lp_msg.sop[0] = 1'b1;
  assign lp_msg.eop[0] = 1'b1;
  assign lp_msg.data[0] = DATA_W'(msg_data);
  assign lp_msg.dw_count[0] = msg_dw_count;
  assign lp_msg.payload_dw[0] = msg_payload_dw;
  assign lp_msg.bad[0] = msg_bad;
  assign lp_msg.tracked[0] = 1'b0;
  assign lc.valid = lc_valid;
  assign lc.hdr = HDR_W'(lc_hdr);
  assign lc.data = '0;
  assign lc.data_dw = lc_data_dw;
  assign tag.avail = tag_avail;
  assign tag.tag = tag_tag;
  assign tx.hdr_ok = hdr_ok;
  assign tx.data_next = data_avail;
  assign tx.data_clear = 1'b0;
  assign tx.data_inf = data_inf;
  assign refuse.ready = refuse_ready;

  nk_egress_q #(
      .SIDE(SIDE),
      .LP_RAM(LP_RAM),
      .LANES(1)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fp(fp),
      .np(np),
      .fc(fc),
      .lp_log(lp_log),
      .lp_log_request(lp_log.valid[0]),
      .lp_msg(lp_msg),
      .lc(lc),
      .tag(tag),
      .tx(tx),
      .contained(contained),
      .peer_contained(peer_contained),
      .link_up(link_up),
      .refuse(refuse),
      .cr_rel(),
      .trk_fp_left(),
      .err(),
      .flush_busy(),
      .peer_flush_busy()
  );

  // Small queues: two RAM entries for FP, FC, LP and NP, and two TLPs in each stamp table.
  // LC and the LP flops of C TX keep their four entries. The input assumptions below keep
  // what a RAM queue holds within its RAM alone, as the returned RX credits and the LP ready
  // do at the full sizes (96 of 128 beats).
  defparam u_dut.u_fp.DEPTH = RAM_BEATS;
  defparam u_dut.u_fc.DEPTH = RAM_BEATS;
  defparam u_dut.u_np.DEPTH = RAM_BEATS;
  defparam u_dut.u_fc_stamps.ENTRIES = TLP_ENTRIES;
  defparam u_dut.u_lp_stamps.ENTRIES = LP_ENTRIES;
  defparam u_dut.u_np_stamps.ENTRIES = TLP_ENTRIES;
`ifndef LP_FLOPS
  defparam u_dut.u_lp.g_ram.u_queue.DEPTH = RAM_BEATS;
`endif

  // Marking. Header bit 0 tells the bridge's own TLPs (LP, LC) from forwarded ones, so that
  // every TX beat names its queue together with its credit type. Header bit 1 marks the one
  // watched TLP of each queue. The queues never look at either bit.
  localparam int unsigned SRC_BIT = 0;
  localparam int unsigned MARK_BIT = 1;

  function automatic logic [2:0] beats_allowed(input logic [10:0] payload_dw);
    // 12 data dwords share the first beat with the header, 16 fill each later beat; TLPs are
    // at most two beats long here
    return (payload_dw <= 11'd12) ? 3'd1 : 3'd2;
  endfunction

  // TLPs entering each queue, and whether they are marked
  logic [NUM_QUEUES-1:0] enter;
  logic [NUM_QUEUES-1:0] enter_mark;
  logic msg_take;
  logic log_take;

  assign msg_take = msg_valid && lp_msg.ready;
  assign log_take = log_valid && lp_log.ready;

  assign enter[Q_FP] = fp_valid && fp_sop;
  assign enter[Q_FC] = fc_valid && fc_sop;
  assign enter[Q_NP] = np_valid;
  assign enter[Q_LC] = lc_valid && lc.ready;
  assign enter[Q_LP] = msg_take || (log_take && log_sop);
  assign enter_mark[Q_FP] = fp_data[MARK_BIT];
  assign enter_mark[Q_FC] = fc_data[MARK_BIT];
  assign enter_mark[Q_NP] = np_hdr[MARK_BIT];
  assign enter_mark[Q_LC] = lc_hdr[MARK_BIT];
  assign enter_mark[Q_LP] = msg_take ? msg_data[MARK_BIT] : log_data[MARK_BIT];

  // Beats written into FP, FC and LP as the harness counts them, with its own model of the
  // trim: a forwarded TLP keeps as many beats as its Length allows.
  logic [NUM_QUEUES-1:0] beat_in;
  logic [NUM_QUEUES-1:0] beat_stored;
  logic [NUM_QUEUES-1:0] last_stored;
  logic [NUM_QUEUES-1:0] in_open;
  logic [NUM_QUEUES-1:0][2:0] in_beats;
  logic [NUM_QUEUES-1:0][2:0] in_allowed;
  logic [NUM_QUEUES-1:0] in_mark;
  logic [NUM_QUEUES-1:0][2:0] allowed_now;
  logic [NUM_QUEUES-1:0] sop_now;
  logic [NUM_QUEUES-1:0] eop_now;
  logic [NUM_QUEUES-1:0] mark_now;

  always_comb begin
    beat_in = '0;
    sop_now = '0;
    eop_now = '0;
    mark_now = '0;
    allowed_now = '0;
    beat_in[Q_FP] = fp_valid;
    sop_now[Q_FP] = fp_sop;
    eop_now[Q_FP] = fp_eop;
    mark_now[Q_FP] = fp_data[MARK_BIT];
    allowed_now[Q_FP] = beats_allowed(fp_payload_dw);
    beat_in[Q_FC] = fc_valid;
    sop_now[Q_FC] = fc_sop;
    eop_now[Q_FC] = fc_eop;
    mark_now[Q_FC] = fc_data[MARK_BIT];
    allowed_now[Q_FC] = beats_allowed(fc_payload_dw);
    beat_in[Q_LP] = msg_take || log_take;
    sop_now[Q_LP] = msg_take || log_sop;
    eop_now[Q_LP] = msg_take || log_eop;
    mark_now[Q_LP] = enter_mark[Q_LP];
    allowed_now[Q_LP] = 3'(MAX_BEATS);
    beat_in[Q_NP] = np_valid;
    sop_now[Q_NP] = 1'b1;
    eop_now[Q_NP] = 1'b1;
    mark_now[Q_NP] = enter_mark[Q_NP];
    allowed_now[Q_NP] = 3'd1;
    beat_in[Q_LC] = enter[Q_LC];
    sop_now[Q_LC] = 1'b1;
    eop_now[Q_LC] = 1'b1;
    mark_now[Q_LC] = enter_mark[Q_LC];
    allowed_now[Q_LC] = 3'd1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (sop_now[q]) begin
        beat_stored[q] = beat_in[q];
        last_stored[q] = beat_in[q] && (eop_now[q] || allowed_now[q] == 3'd1);
      end else begin
        beat_stored[q] = beat_in[q] && in_beats[q] < in_allowed[q];
        last_stored[q] = beat_stored[q] && (eop_now[q] || in_beats[q] + 3'd1 == in_allowed[q]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_open <= '0;
      in_beats <= '0;
      in_allowed <= '0;
      in_mark <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (beat_in[q]) begin
          in_open[q] <= !eop_now[q];
          in_beats[q] <= sop_now[q] ? 3'd1 : in_beats[q] + 3'd1;
          if (sop_now[q]) begin
            in_allowed[q] <= allowed_now[q];
            in_mark[q] <= mark_now[q];
          end
        end
      end
    end
  end

  // TLPs leaving each queue: granted in the last cycle, so that the first beat is on
  // nk_tx_if now, or flushed in the last cycle. Each TX beat names its queue by its credit
  // type and source bit, and tx_names_grant ties the two views together.
  logic [NUM_QUEUES-1:0] tx_beat;
  logic [NUM_QUEUES-1:0] sent;
  logic [NUM_QUEUES-1:0] dropped;
  logic [NUM_QUEUES-1:0] dropped_mark;
  logic [NUM_QUEUES-1:0] leave;
  logic [NUM_QUEUES-1:0] leave_mark;
  logic tx_local;

  assign tx_local = tx.data[SRC_BIT];

  always_comb begin
    tx_beat[Q_FP] = tx.valid && tx.cr_type == CR_P && !tx_local;
    tx_beat[Q_LP] = tx.valid && tx.cr_type == CR_P && tx_local;
    tx_beat[Q_NP] = tx.valid && tx.cr_type == CR_NP;
    tx_beat[Q_FC] = tx.valid && tx.cr_type == CR_CPL && !tx_local;
    tx_beat[Q_LC] = tx.valid && tx.cr_type == CR_CPL && tx_local;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      leave[q] = sent[q] || dropped[q];
      leave_mark[q] = sent[q] ? tx.data[MARK_BIT] : dropped_mark[q];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
      dropped <= '0;
      dropped_mark <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        sent[q] <= u_dut.start[q] && !u_dut.drop_start[q];
        dropped[q] <= u_dut.drop_start[q];
        dropped_mark[q] <= u_dut.head[q][0].data[MARK_BIT];
      end
    end
  end

  // TLPs and beats held per queue, for the size assumptions
  logic [NUM_QUEUES-1:0][3:0] tlps_held;
  logic [NUM_QUEUES-1:0][3:0] beats_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tlps_held  <= '0;
      beats_held <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        tlps_held[q] <= tlps_held[q] + 4'(enter[q]) - 4'(leave[q]);
        beats_held[q] <= beats_held[q] + 4'(beat_stored[q]) - 4'(u_dut.pop[q]);
      end
    end
  end

  // The watched TLP of each queue: waiting with `ahead` TLPs in front of it, then sending,
  // with the beats written and sent so far.
  logic [NUM_QUEUES-1:0] watch_wait;
  logic [NUM_QUEUES-1:0] watch_send;
  logic [NUM_QUEUES-1:0][3:0] watch_ahead;
  logic [NUM_QUEUES-1:0][2:0] watch_written;
  logic [NUM_QUEUES-1:0] watch_closed;
  logic [NUM_QUEUES-1:0][2:0] watch_sent;
  logic [NUM_QUEUES-1:0] watch_enter;
  logic [NUM_QUEUES-1:0] watch_start;
  logic [NUM_QUEUES-1:0] watch_in_open;
  logic [NUM_QUEUES-1:0] watch_beat;
  logic [NUM_QUEUES-1:0][2:0] sent_next;
  logic [NUM_QUEUES-1:0] last_expected;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      watch_enter[q] = enter[q] && enter_mark[q];
      watch_start[q] = sent[q] && watch_wait[q] && watch_ahead[q] == '0;
      watch_in_open[q] = (watch_wait[q] || watch_send[q]) && !watch_closed[q];
      watch_beat[q] = watch_start[q] || watch_send[q];
      sent_next[q] = watch_start[q] ? 3'd1 : watch_sent[q] + 3'd1;
      last_expected[q] = watch_closed[q] && sent_next[q] == watch_written[q];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_wait <= '0;
      watch_send <= '0;
      watch_ahead <= '0;
      watch_written <= '0;
      watch_closed <= '0;
      watch_sent <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (watch_enter[q]) begin
          watch_wait[q] <= 1'b1;
          watch_ahead[q] <= tlps_held[q] - 4'(leave[q]);
          watch_written[q] <= 3'd1;
          watch_closed[q] <= last_stored[q];
        end else begin
          if (watch_in_open[q] && beat_stored[q]) begin
            watch_written[q] <= watch_written[q] + 3'd1;
            watch_closed[q]  <= last_stored[q];
          end
          if (watch_wait[q] && leave[q]) begin
            if (watch_ahead[q] != '0) begin
              watch_ahead[q] <= watch_ahead[q] - 4'd1;
            end else begin
              watch_wait[q] <= 1'b0;
              watch_send[q] <= sent[q] && !tx.eop;
            end
          end else if (watch_send[q] && tx.eop) begin
            watch_send[q] <= 1'b0;
          end
        end
        if (watch_beat[q]) watch_sent[q] <= sent_next[q];
      end
    end
  end

  // Ordering pairs: after[b][a] is set while the watched TLP of queue b entered in or after
  // the cycle in which the watched posted write of queue a entered, and a has not left.
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] must_wait;
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] after;
  logic [NUM_QUEUES-1:0] passed;

  always_comb begin
    must_wait = '0;
    must_wait[Q_LP][Q_FP] = 1'b1;
    must_wait[Q_NP][Q_FP] = 1'b1;
    must_wait[Q_NP][Q_LP] = 1'b1;
    must_wait[Q_FC][Q_FP] = 1'b1;
    must_wait[Q_FC][Q_LP] = 1'b1;
    must_wait[Q_LC][Q_FP] = 1'b1;
    must_wait[Q_LC][Q_LP] = 1'b1;
    must_wait[Q_LC][Q_FC] = 1'b1;
    for (int b = 0; b < NUM_QUEUES; b++) begin
      passed[b] = 1'b0;
      for (int a = 0; a < NUM_QUEUES; a++) begin
        passed[b] |= must_wait[b][a] && after[b][a] && watch_wait[a];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after <= '0;
    end else begin
      for (int b = 0; b < NUM_QUEUES; b++) begin
        for (int a = 0; a < NUM_QUEUES; a++) begin
          if (watch_enter[b]) after[b][a] <= watch_wait[a] || watch_enter[a];
          else if (!watch_wait[a]) after[b][a] <= 1'b0;
        end
      end
    end
  end

  // Assumptions

  logic log_open;
  logic [2:0] log_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_open  <= 1'b0;
      log_beats <= '0;
    end else if (log_take) begin
      log_open  <= !log_eop;
      log_beats <= log_sop ? 3'd1 : log_beats + 3'd1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // RX framing and translation deliver a forwarded TLP's beats back to back, first beat
      // with sop, at most two beats here. Every beat keeps the TLP's marks.
      assume_fp_frame :
      assume (in_open[Q_FP] ? fp_valid && !fp_sop && (in_beats[Q_FP] < 3'(MAX_BEATS - 1) ||
          fp_eop) && fp_data[MARK_BIT] == in_mark[Q_FP] : !fp_valid || fp_sop);
      assume_fc_frame :
      assume (in_open[Q_FC] ? fc_valid && !fc_sop && (in_beats[Q_FC] < 3'(MAX_BEATS - 1) ||
          fc_eop) && fc_data[MARK_BIT] == in_mark[Q_FC] : !fc_valid || fc_sop);
      assume_forwarded_source :
      assume ((!fp_valid || !fp_data[SRC_BIT]) && (!fc_valid || !fc_data[SRC_BIT]) &&
          (!np_valid || !np_hdr[SRC_BIT]));

      // Length fields give at most 1,024 dwords
      assume_legal_length :
      assume (fp_payload_dw <= 11'd1024 && fc_payload_dw <= 11'd1024 &&
          log_payload_dw <= 11'd1024 && msg_payload_dw <= 11'd1024);

      // The log writer sends a record TLP of up to two beats with sop first.
      assume_log_frame :
      assume (!log_valid || (log_open ? !log_sop && (log_beats < 3'(MAX_BEATS - 1) || log_eop) &&
          log_data[MARK_BIT] == in_mark[Q_LP] : log_sop));
      assume_local_source :
      assume ((!log_valid || log_data[SRC_BIT]) && (!msg_valid || msg_data[SRC_BIT]) &&
          (!lc_valid || lc_hdr[SRC_BIT]));

      // The peer port's RX credits keep FP, FC and NP within their sizes, and at full size the
      // LP ready does the same for LP. A TLP starts only with room for all its beats.
      assume_fp_room :
      assume (!(fp_valid && fp_sop) || beats_held[Q_FP] + 4'(allowed_now[Q_FP]) <=
          4'(ROOM_BEATS));
      assume_fc_room :
      assume (!(fc_valid && fc_sop) || (beats_held[Q_FC] + 4'(allowed_now[Q_FC]) <=
          4'(ROOM_BEATS) && tlps_held[Q_FC] < 4'(TLP_ENTRIES)));
      assume_np_room : assume (!np_valid || tlps_held[Q_NP] < 4'(TLP_ENTRIES));
      assume_msg_room :
      assume (!LP_RAM || !msg_valid || (tlps_held[Q_LP] < 4'(TLP_ENTRIES) &&
          beats_held[Q_LP] < 4'(ROOM_BEATS)));
      assume_log_room :
      assume (!LP_RAM || !log_valid || log_open || (tlps_held[Q_LP] < 4'(TLP_ENTRIES) &&
          beats_held[Q_LP] + 4'(MAX_BEATS) <= 4'(ROOM_BEATS)));
    end
  end

  // one watched TLP per queue at a time, in the queues this task follows
  always_comb begin
    if (rst_n) begin
      assume_one_watched : assume ((watch_enter & (watch_wait | watch_send | ~WATCH)) == '0);
    end
  end

  // Progress only: no containment, the link stays up, and each credit type and the tags come
  // back within CREDIT_WAIT cycles and stay until a TLP uses them. Data credits are those of
  // the next cycle on nk_tx_if, so they count as good one cycle after the input shows them.
  logic [2:0] credit_good;
  logic [2:0] data_good_q;
  logic [2:0][2:0] credit_starve;
  logic [2:0] tag_starve;
  logic [2:0] credit_good_q;
  logic [2:0] credit_used;
  logic tag_avail_q;
  logic tag_take_q;

  always_comb begin
    for (int t = 0; t < 3; t++) begin
      credit_good[t] = hdr_ok[t] && (data_inf[t] || data_good_q[t]);
      credit_used[t] = tx.valid && tx.sop && tx.cr_type == 2'(t);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_starve <= '0;
      data_good_q <= '0;
      tag_starve <= '0;
      credit_good_q <= '0;
      tag_avail_q <= 1'b0;
      tag_take_q <= 1'b0;
    end else begin
      for (int t = 0; t < 3; t++) begin
        credit_starve[t] <= credit_good[t] ? '0 : credit_starve[t] + 3'd1;
        data_good_q[t] <= data_avail[t] >= (CR_DATA_W + 1)'(4095);
      end
      tag_starve <= tag_avail ? '0 : tag_starve + 3'd1;
      credit_good_q <= credit_good;
      tag_avail_q <= tag_avail;
      tag_take_q <= tag.take;
    end
  end

  if (PROGRESS) begin : g_progress_assume
    always_comb begin
      if (rst_n) begin
        assume_no_containment : assume (!contained && !peer_contained && link_up);
        assume_credit_returns :
        assume (credit_starve[0] < 3'(CREDIT_WAIT) && credit_starve[1] < 3'(CREDIT_WAIT) &&
            credit_starve[2] < 3'(CREDIT_WAIT) && tag_starve < 3'(CREDIT_WAIT));
        assume_credit_kept :
        assume ((credit_good | ~credit_good_q | credit_used) == '1 &&
            (tag_avail || !tag_avail_q || tag_take_q));
        assume_log_back_to_back : assume (!log_open || log_valid);
      end
    end
  end

  // How long each queue's head has waited to start since nothing older held it back: its
  // stamps are reached and, for LP, its last beat is in
  logic [NUM_QUEUES-1:0] head_ready;
  logic [NUM_QUEUES-1:0][5:0] wait_count;

  always_comb begin
    head_ready[Q_FP] = 1'b1;
    head_ready[Q_LP] = u_dut.lp_complete && u_dut.lp_reached;
    head_ready[Q_NP] = u_dut.np_reached;
    head_ready[Q_FC] = u_dut.fc_reached;
    head_ready[Q_LC] = u_dut.lc_reached;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        wait_count[q] <= (u_dut.head_valid[q] && u_dut.head[q][0].sop && head_ready[q] &&
            !u_dut.start[q]) ? wait_count[q] + 6'd1 : '0;
      end
    end
  end

  // Per queue: the TLP that leaves is the oldest one still in it; no TLP leaves twice, and no
  // marked beat leaves unless it belongs to the watched TLP; the watched TLP's beats leave
  // back to back, as many as were written, with eop on the last.
  logic [NUM_QUEUES-1:0] order_ok;
  logic [NUM_QUEUES-1:0] once_ok;
  logic [NUM_QUEUES-1:0] beats_ok;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      order_ok[q] = !(leave[q] && watch_wait[q]) || leave_mark[q] == (watch_ahead[q] == '0);
      once_ok[q] = !(tx_beat[q] && tx.data[MARK_BIT] && !watch_beat[q]) &&
          !(dropped[q] && dropped_mark[q] && !watch_wait[q]);
      beats_ok[q] = !watch_beat[q] || (tx_beat[q] && tx.sop == watch_start[q] &&
          tx.data[MARK_BIT] && sent_next[q] <= watch_written[q] &&
          tx.eop == last_expected[q]);
    end
  end

  // How long each head has requested without a start
  logic [NUM_QUEUES-1:0][4:0] request_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_count <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        request_count[q] <= (u_dut.u_arb.request[q] && !u_dut.start[q]) ?
            request_count[q] + 5'd1 : '0;
      end
    end
  end

  // Stamp bookkeeping, for the induction of the ordering proofs. A TLP counts as in its
  // queue until its grant, which is a cycle before the harness sees it leave.
  localparam int unsigned NP_IDX_W = $clog2(TLP_ENTRIES);
  localparam int unsigned FC_IDX_W = $clog2(TLP_ENTRIES);
  localparam int unsigned LP_IDX_W = $clog2(LP_ENTRIES);
  localparam int unsigned LC_IDX_W = $clog2(LC_ENTRIES);

  logic [NUM_QUEUES-1:0][3:0] in_queue;
  logic [NUM_QUEUES-1:0] watch_in;
  logic [NUM_QUEUES-1:0][3:0] watch_pos;
  count_t [NUM_QUEUES-1:0] written;
  count_t [NUM_QUEUES-1:0] granted;

  always_comb begin
    written = '0;
    granted = '0;
    written[Q_FP] = u_dut.fp_wr;
    granted[Q_FP] = u_dut.fp_rd;
    written[Q_LP] = u_dut.lp_wr;
    granted[Q_LP] = u_dut.lp_rd;
    written[Q_FC] = u_dut.fc_wr;
    granted[Q_FC] = u_dut.fc_rd;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      in_queue[q] = tlps_held[q] - 4'(leave[q]);
      watch_in[q] = watch_wait[q] && !(leave[q] && watch_ahead[q] == '0);
      watch_pos[q] = watch_ahead[q] - 4'(leave[q]);
    end
  end

  // A stamp that is not reached lies no further ahead of its source's read count than the
  // source's write count. The watched TLP's stamp of an older watched posted write lies
  // beyond that write.
  function automatic logic stamp_ok(input logic reached, input count_t stamp,
                                    input int unsigned source, input logic watched_after);
    count_t ahead;
    ahead = stamp - granted[source];
    return (reached || ahead <= count_t'(written[source] - granted[source])) &&
        (!watched_after || (!reached && ahead > count_t'(watch_pos[source])));
  endfunction

  function automatic logic after_watched(input int unsigned b, input int unsigned a);
    return WATCH[a] && WATCH[b] && watch_in[b] && watch_in[a] && after[b][a];
  endfunction

  logic counts_ok;
  logic np_stamps_ok;
  logic fc_stamps_ok;
  logic lp_stamps_ok;
  logic lc_stamps_ok;

  always_comb begin
    counts_ok = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      counts_ok &= tlps_held[q] >= 4'(leave[q]);
      counts_ok &= !watch_in[q] || watch_pos[q] < in_queue[q];
    end
    for (int a = 0; a < NUM_QUEUES; a++) begin
      if (a == Q_FP || a == Q_LP || a == Q_FC) begin
        counts_ok &= count_t'(written[a] - granted[a]) == count_t'(in_queue[a]);
      end
    end
    counts_ok &= in_queue[Q_NP] <= 4'(TLP_ENTRIES) && in_queue[Q_FC] <= 4'(TLP_ENTRIES) &&
        in_queue[Q_LP] <= 4'(LP_ENTRIES) && in_queue[Q_LC] <= 4'(LC_ENTRIES);
    counts_ok &= NP_IDX_W'(u_dut.u_np_stamps.wr_idx - u_dut.u_np_stamps.rd_idx) ==
        NP_IDX_W'(in_queue[Q_NP]);
    counts_ok &= FC_IDX_W'(u_dut.u_fc_stamps.wr_idx - u_dut.u_fc_stamps.rd_idx) ==
        FC_IDX_W'(in_queue[Q_FC]);
    counts_ok &= LP_IDX_W'(u_dut.u_lp_stamps.wr_idx - u_dut.u_lp_stamps.rd_idx) ==
        LP_IDX_W'(in_queue[Q_LP]);
    counts_ok &= LC_IDX_W'(u_dut.u_lc_stamps.wr_idx - u_dut.u_lc_stamps.rd_idx) ==
        LC_IDX_W'(in_queue[Q_LC]);
  end

  always_comb begin
    np_stamps_ok = 1'b1;
    for (int p = 0; p < TLP_ENTRIES; p++) begin
      logic [NP_IDX_W-1:0] e;
      logic watched;
      e = NP_IDX_W'(u_dut.u_np_stamps.rd_idx + p);
      watched = watch_in[Q_NP] && watch_pos[Q_NP] == 4'(p);
      if (4'(p) < in_queue[Q_NP]) begin
        np_stamps_ok &= stamp_ok(u_dut.u_np_stamps.reached[e][0], u_dut.u_np_stamps.stamp[e][0],
            Q_FP, watched && after_watched(Q_NP, Q_FP));
        np_stamps_ok &= stamp_ok(u_dut.u_np_stamps.reached[e][1], u_dut.u_np_stamps.stamp[e][1],
            Q_LP, watched && after_watched(Q_NP, Q_LP));
      end
    end
    fc_stamps_ok = 1'b1;
    for (int p = 0; p < TLP_ENTRIES; p++) begin
      logic [FC_IDX_W-1:0] e;
      logic watched;
      e = FC_IDX_W'(u_dut.u_fc_stamps.rd_idx + p);
      watched = watch_in[Q_FC] && watch_pos[Q_FC] == 4'(p);
      if (4'(p) < in_queue[Q_FC]) begin
        fc_stamps_ok &= stamp_ok(u_dut.u_fc_stamps.reached[e][0], u_dut.u_fc_stamps.stamp[e][0],
            Q_FP, watched && after_watched(Q_FC, Q_FP));
        fc_stamps_ok &= stamp_ok(u_dut.u_fc_stamps.reached[e][1], u_dut.u_fc_stamps.stamp[e][1],
            Q_LP, watched && after_watched(Q_FC, Q_LP));
      end
    end
    lp_stamps_ok = 1'b1;
    for (int p = 0; p < LP_ENTRIES; p++) begin
      logic [LP_IDX_W-1:0] e;
      logic watched;
      e = LP_IDX_W'(u_dut.u_lp_stamps.rd_idx + p);
      watched = watch_in[Q_LP] && watch_pos[Q_LP] == 4'(p);
      if (4'(p) < in_queue[Q_LP]) begin
        lp_stamps_ok &= stamp_ok(u_dut.u_lp_stamps.reached[e][0], u_dut.u_lp_stamps.stamp[e][0],
            Q_FP, watched && after_watched(Q_LP, Q_FP));
      end
    end
    lc_stamps_ok = 1'b1;
    for (int p = 0; p < LC_ENTRIES; p++) begin
      logic [LC_IDX_W-1:0] e;
      logic watched;
      e = LC_IDX_W'(u_dut.u_lc_stamps.rd_idx + p);
      watched = watch_in[Q_LC] && watch_pos[Q_LC] == 4'(p);
      if (4'(p) < in_queue[Q_LC]) begin
        lc_stamps_ok &= stamp_ok(u_dut.u_lc_stamps.reached[e][0], u_dut.u_lc_stamps.stamp[e][0],
            Q_FP, watched && after_watched(Q_LC, Q_FP));
        lc_stamps_ok &= stamp_ok(u_dut.u_lc_stamps.reached[e][1], u_dut.u_lc_stamps.stamp[e][1],
            Q_LP, watched && after_watched(Q_LC, Q_LP));
        lc_stamps_ok &= stamp_ok(u_dut.u_lc_stamps.reached[e][2], u_dut.u_lc_stamps.stamp[e][2],
            Q_FC, watched && after_watched(Q_LC, Q_FC));
      end
    end
  end

  // Each stamp table's head copy is its head entry, and its registered eligibility is that
  // of the head entry.
`define NK_MET(inst, s, q) \
    (inst.reached[inst.rd_idx][s] || inst.stamp[inst.rd_idx][s] == granted[q])

  logic heads_ok;

  assign heads_ok =
      u_dut.u_np_stamps.head_ready ==
          (`NK_MET(u_dut.u_np_stamps, 0, Q_FP) && `NK_MET(u_dut.u_np_stamps, 1, Q_LP)) &&
      u_dut.u_fc_stamps.head_ready ==
          (`NK_MET(u_dut.u_fc_stamps, 0, Q_FP) && `NK_MET(u_dut.u_fc_stamps, 1, Q_LP)) &&
      u_dut.u_lp_stamps.head_ready == `NK_MET(u_dut.u_lp_stamps, 0, Q_FP) &&
      u_dut.u_lc_stamps.head_ready ==
          (`NK_MET(u_dut.u_lc_stamps, 0, Q_FP) && `NK_MET(u_dut.u_lc_stamps, 1, Q_LP) &&
           `NK_MET(u_dut.u_lc_stamps, 2, Q_FC)) &&
      u_dut.u_np_stamps.head_stamp == u_dut.u_np_stamps.stamp[u_dut.u_np_stamps.rd_idx] &&
      u_dut.u_np_stamps.head_flag == u_dut.u_np_stamps.reached[u_dut.u_np_stamps.rd_idx] &&
      u_dut.u_fc_stamps.head_stamp == u_dut.u_fc_stamps.stamp[u_dut.u_fc_stamps.rd_idx] &&
      u_dut.u_fc_stamps.head_flag == u_dut.u_fc_stamps.reached[u_dut.u_fc_stamps.rd_idx] &&
      u_dut.u_lp_stamps.head_stamp == u_dut.u_lp_stamps.stamp[u_dut.u_lp_stamps.rd_idx] &&
      u_dut.u_lp_stamps.head_flag == u_dut.u_lp_stamps.reached[u_dut.u_lp_stamps.rd_idx] &&
      u_dut.u_lc_stamps.head_stamp == u_dut.u_lc_stamps.stamp[u_dut.u_lc_stamps.rd_idx] &&
      u_dut.u_lc_stamps.head_flag == u_dut.u_lc_stamps.reached[u_dut.u_lc_stamps.rd_idx];

`undef NK_MET

  // The beats held in each queue, oldest first: output buffer, RAM read in flight, RAM. Each
  // beat after an eop has sop, the first has sop unless its TLP holds the port, and the last
  // has eop unless more of its TLP will be stored. The buffer's ring stays within its three
  // entries, and the harness's beat counts match.
  localparam int unsigned SOP_BIT = $bits(beat_t) - 1;
  localparam int unsigned EOP_BIT = $bits(beat_t) - 2;
  localparam int unsigned RAM_COUNT_W = $clog2(RAM_BEATS) + 1;
  localparam int unsigned SEQ = RAM_BEATS + 4;

`define NK_RAM_Q_BEATS(inst, sop_bit, eop_bit, sops, eops, marks, srcs, count, shape) \
    shape = inst.slot_count + 2'(inst.in_flight) <= 2'd3 && inst.g_head_index.slot_rd < 2'd3 && \
        inst.slot_wr < 2'd3 && 2'((inst.g_head_index.slot_rd + inst.slot_count) % 3) == inst.slot_wr && \
        inst.ram_count <= RAM_COUNT_W'(RAM_BEATS); \
    count = '0; \
    for (int i = 0; i < 3; i++) begin \
      if (2'(i) < inst.slot_count) begin \
        sops[count] = inst.slot[(inst.g_head_index.slot_rd + i) % 3][sop_bit]; \
        eops[count] = inst.slot[(inst.g_head_index.slot_rd + i) % 3][eop_bit]; \
        marks[count] = inst.slot[(inst.g_head_index.slot_rd + i) % 3][MARK_BIT]; \
        srcs[count] = inst.slot[(inst.g_head_index.slot_rd + i) % 3][SRC_BIT]; \
        count += 4'd1; \
      end \
    end \
    if (inst.in_flight) begin \
      sops[count] = inst.g_bank[0].u_ram.rd_data[sop_bit]; \
      eops[count] = inst.g_bank[0].u_ram.rd_data[eop_bit]; \
      marks[count] = inst.g_bank[0].u_ram.rd_data[MARK_BIT]; \
      srcs[count] = inst.g_bank[0].u_ram.rd_data[SRC_BIT]; \
      count += 4'd1; \
    end \
    for (int i = 0; i < RAM_BEATS; i++) begin \
      if (RAM_COUNT_W'(i) < inst.ram_count) begin \
        sops[count] = inst.g_bank[0].u_ram.mem[$clog2(RAM_BEATS)'(inst.fetch_ptr + i)][sop_bit]; \
        eops[count] = inst.g_bank[0].u_ram.mem[$clog2(RAM_BEATS)'(inst.fetch_ptr + i)][eop_bit]; \
        marks[count] = inst.g_bank[0].u_ram.mem[$clog2(RAM_BEATS)'(inst.fetch_ptr + i)][MARK_BIT]; \
        srcs[count] = inst.g_bank[0].u_ram.mem[$clog2(RAM_BEATS)'(inst.fetch_ptr + i)][SRC_BIT]; \
        count += 4'd1; \
      end \
    end

  // the same for a FIFO in flops, whose entries are one-beat TLPs
`define NK_FIFO_BEATS(inst, entries, seq_mark, seq_src, held, shape) \
    shape = inst.rd_sel != '0 && (inst.rd_sel & (inst.rd_sel - 1'b1)) == '0 && \
        inst.count <= 3'(entries); \
    held = 4'(inst.count); \
    for (int i = 0; i < entries; i++) begin \
      if (inst.rd_sel[i]) begin \
        shape &= inst.wr_ptr == $clog2(entries)'(i + inst.count); \
        for (int j = 0; j < entries; j++) begin \
          if (4'(j) < held) begin \
            seq_mark[j] = inst.store[(i + j) % entries][MARK_BIT]; \
            seq_src[j] = inst.store[(i + j) % entries][SRC_BIT]; \
          end \
        end \
      end \
    end

  logic [NUM_QUEUES-1:0][SEQ-1:0] seq_mark;
  logic [NUM_QUEUES-1:0][SEQ-1:0] seq_src;
  logic [NUM_QUEUES-1:0][SEQ-1:0] seq_sop;
  logic [NUM_QUEUES-1:0][SEQ-1:0] seq_eop;
  logic [NUM_QUEUES-1:0][3:0] seq_count;
  logic [NUM_QUEUES-1:0] shape_ok;
  logic [NUM_QUEUES-1:0] writing;
  logic [NUM_QUEUES-1:0] holds_port;
  logic [NUM_QUEUES-1:0] seq_ok;
  logic [NUM_QUEUES-1:0][3:0] seq_sops;
  logic trims_ok;
  logic queues_ok;

  always_comb begin
    seq_sop = '0;
    seq_eop = '0;
    seq_mark = '0;
    seq_src = '0;
    seq_count = '0;
    shape_ok = '1;
    `NK_RAM_Q_BEATS(u_dut.u_fp, SOP_BIT, EOP_BIT, seq_sop[Q_FP], seq_eop[Q_FP], seq_mark[Q_FP],
                    seq_src[Q_FP], seq_count[Q_FP], shape_ok[Q_FP])
    `NK_RAM_Q_BEATS(u_dut.u_fc, SOP_BIT, EOP_BIT, seq_sop[Q_FC], seq_eop[Q_FC], seq_mark[Q_FC],
                    seq_src[Q_FC], seq_count[Q_FC], shape_ok[Q_FC])
    // an NP entry is one TLP, and its header's bit 1 sits in the same place
    `NK_RAM_Q_BEATS(u_dut.u_np, MARK_BIT, MARK_BIT, seq_sop[Q_NP], seq_eop[Q_NP],
                    seq_mark[Q_NP], seq_src[Q_NP],
                    seq_count[Q_NP], shape_ok[Q_NP])
    seq_sop[Q_NP] = '1;
    seq_eop[Q_NP] = '1;
    `NK_FIFO_BEATS(u_dut.u_lc, LC_ENTRIES, seq_mark[Q_LC], seq_src[Q_LC], seq_count[Q_LC],
                   shape_ok[Q_LC])
    seq_sop[Q_LC] = '1;
    seq_eop[Q_LC] = '1;
`ifdef LP_FLOPS
    `NK_FIFO_BEATS(u_dut.u_lp.g_flops.u_queue, LP_MSG_ENTRIES, seq_mark[Q_LP], seq_src[Q_LP],
                   seq_count[Q_LP], shape_ok[Q_LP])
    seq_sop[Q_LP] = '1;
    seq_eop[Q_LP] = '1;
`else
    `NK_RAM_Q_BEATS(u_dut.u_lp.g_ram.u_queue, SOP_BIT, EOP_BIT, seq_sop[Q_LP], seq_eop[Q_LP],
                    seq_mark[Q_LP], seq_src[Q_LP], seq_count[Q_LP], shape_ok[Q_LP])
`endif
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      writing[q] = in_open[q] && in_beats[q] < in_allowed[q];
      holds_port[q] = u_dut.u_arb.busy && u_dut.u_arb.current[q];
      seq_ok[q] = shape_ok[q] && (seq_count[q] == '0 ? holds_port[q] == writing[q] :
          seq_sop[q][0] == !holds_port[q] && seq_eop[q][seq_count[q]-1] == !writing[q]);
      seq_sops[q] = '0;
      for (int i = 0; i < SEQ; i++) begin
        if (4'(i) < seq_count[q]) seq_sops[q] += 4'(seq_sop[q][i]);
        if (i > 0 && 4'(i) < seq_count[q]) seq_ok[q] &= seq_sop[q][i] == seq_eop[q][i-1];
      end
    end
    queues_ok = seq_ok == '1 && seq_sops == in_queue;
    queues_ok &= (!u_dut.u_arb.busy || (u_dut.u_arb.current != '0 &&
        (u_dut.u_arb.current & (u_dut.u_arb.current - 1'b1)) == '0));
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queues_ok &= beats_held[q] == seq_count[q];
    end
    // room was taken for every beat a TLP being written may still bring
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [3:0] due;
      due = beats_held[q] + (writing[q] ? 4'(in_allowed[q] - in_beats[q]) : 4'd0);
      if (q == Q_FP || q == Q_FC || (q == Q_LP && LP_RAM)) queues_ok &= due <= 4'(ROOM_BEATS);
    end
    queues_ok &= beats_held[Q_NP] <= 4'(TLP_ENTRIES) && (LP_RAM || beats_held[Q_LP] <=
        4'(LP_ENTRIES));
    // With at most three beats held, every beat goes straight into the output buffer, and
    // the RAM itself is never written.
    if (ROOM_BEATS <= 3) queues_ok &= u_dut.u_fp.ram_count == '0 && !u_dut.u_fp.in_flight &&
        u_dut.u_fc.ram_count == '0 && !u_dut.u_fc.in_flight &&
        u_dut.u_np.ram_count == '0 && !u_dut.u_np.in_flight;
`ifndef LP_FLOPS
    if (ROOM_BEATS <= 3) begin
      queues_ok &= u_dut.u_lp.g_ram.u_queue.ram_count == '0 &&
          !u_dut.u_lp.g_ram.u_queue.in_flight && !u_dut.u_lp.g_ram.stored_done;
    end
`endif
    // a TLP that holds the port, or is being written, has a beat in its queue
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queues_ok &= seq_count[q] != '0 || (!holds_port[q] && !writing[q]);
    end
    // a TLP being written has one beat in, which is the last beat held, and only FP, FC and
    // the log writer's records have more than one
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queues_ok &= !writing[q] || (seq_count[q] != '0 && seq_sop[q][seq_count[q]-1]);
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queues_ok &= !in_open[q] || (in_beats[q] == 3'd1 && in_allowed[q] inside {3'd1, 3'd2} &&
          (q == Q_FP || q == Q_FC || (q == Q_LP && LP_RAM)));
    end
    queues_ok &= !in_open[Q_LP] || in_allowed[Q_LP] == 3'(MAX_BEATS);
    // the trims drop beats past the harness's count exactly when it does
    trims_ok = (!in_open[Q_FP] || (u_dut.u_fp_trim.state.dropping == !writing[Q_FP] &&
        (u_dut.u_fp_trim.state.dropping || u_dut.u_fp_trim.state.beats_left != '0))) &&
        (!in_open[Q_FC] || (u_dut.u_fc_trim.state.dropping == !writing[Q_FC] &&
        (u_dut.u_fc_trim.state.dropping || u_dut.u_fc_trim.state.beats_left != '0)));
    trims_ok &= log_open == in_open[Q_LP] && (!log_open || log_beats == 3'd1);
`ifndef LP_FLOPS
    // LP counts what it holds, and a record TLP is complete once its last beat is in, the
    // count coming a cycle late when that beat went into the RAM
    trims_ok &= in_open[Q_LP] == u_dut.u_lp.g_ram.log_busy &&
        8'(u_dut.u_lp.g_ram.beats) == 8'(seq_count[Q_LP]) &&
        8'(u_dut.u_lp.g_ram.tlps) == 8'(in_queue[Q_LP]) &&
        count_t'(u_dut.u_lp.g_ram.done_count - u_dut.u_lp.g_ram.read_count +
        count_t'(u_dut.u_lp.g_ram.stored_done)) == count_t'(in_queue[Q_LP] - 4'(in_open[Q_LP]));
`endif
  end

  // Marks: a beat is marked exactly when it belongs to the watched TLP, by the first beats in
  // front of it. Beats before the first one with sop belong to the TLP that holds the port,
  // and are left out while it is being flushed. The watched TLP's beats stored, sent and
  // still held add up.
  logic [NUM_QUEUES-1:0] watch_going;
  logic [NUM_QUEUES-1:0] marks_ok;
  logic sources_ok;

  // every beat held carries its queue's source bit
  always_comb begin
    sources_ok = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int i = 0; i < SEQ; i++) begin
        if (4'(i) < seq_count[q]) sources_ok &= seq_src[q][i] == (q == Q_LP || q == Q_LC);
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [3:0] tlp;
      logic [3:0] marked;
      logic [2:0] sent_now;
      watch_going[q] = (watch_wait[q] && !watch_in[q] && sent[q]) || watch_send[q];
      marks_ok[q] = !(watch_wait[q] && watch_send[q]) && tlps_held[q] >= 4'(leave[q]) &&
          (!watch_in[q] || watch_pos[q] < in_queue[q]);
      marks_ok[q] &= !(watch_going[q] && !tx.eop) ||
          (holds_port[q] && !u_dut.u_arb.current_drop);
      marks_ok[q] &= ((watch_wait[q] || watch_send[q]) && !watch_closed[q]) ==
          (writing[q] && in_mark[q]);
      tlp = '0;
      marked = '0;
      for (int i = 0; i < SEQ; i++) begin
        if (4'(i) < seq_count[q]) begin
          tlp += 4'(seq_sop[q][i]);
          marked += 4'(seq_mark[q][i]);
          if (tlp == '0) begin
            if (!u_dut.u_arb.current_drop) marks_ok[q] &= seq_mark[q][i] == watch_going[q];
          end else begin
            marks_ok[q] &= seq_mark[q][i] == (watch_in[q] && tlp == watch_pos[q] + 4'd1);
          end
          if (4'(i) == seq_count[q] - 4'd1 && writing[q]) begin
            marks_ok[q] &= seq_mark[q][i] == in_mark[q];
          end
        end
      end
      sent_now = watch_beat[q] ? sent_next[q] : 3'd0;
      if (watch_in[q] || watch_going[q]) begin
        marks_ok[q] &= 4'(watch_written[q]) == marked + 4'(sent_now) &&
            watch_written[q] != '0 && watch_written[q] <= 3'(MAX_BEATS);
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // nothing passes an older posted write
      read_after_posted : assert (!(watch_start[Q_NP] && passed[Q_NP]));
      completion_after_posted : assert (!(watch_start[Q_FC] && passed[Q_FC]));
      local_completion_after_older : assert (!(watch_start[Q_LC] && passed[Q_LC]));
      local_write_after_forwarded : assert (!(watch_start[Q_LP] && passed[Q_LP]));

      // supporting invariants of the ordering proofs
      stamps_consistent :
      assert (counts_ok && heads_ok && np_stamps_ok && fc_stamps_ok && lp_stamps_ok &&
          lc_stamps_ok);
      queues_consistent : assert (queues_ok && trims_ok);
      marks_consistent : assert ((marks_ok | ~WATCH) == '1 && sources_ok);

      queue_order : assert ((order_ok | ~WATCH) == '1);
      leaves_once : assert ((once_ok | ~WATCH) == '1);
      beats_whole : assert ((beats_ok | ~WATCH) == '1);
      // a first beat on TX is the TLP granted in the last cycle, and names its queue
      tx_names_grant : assert ((tx.valid && tx.sop) == (sent != '0) && (sent & ~tx_beat) == '0);
      // a head that requests in every cycle starts within six TLPs of the longest length
      request_served :
      assert (request_count[0] < 5'(6 * MAX_BEATS) && request_count[1] < 5'(6 * MAX_BEATS) &&
          request_count[2] < 5'(6 * MAX_BEATS) && request_count[3] < 5'(6 * MAX_BEATS) &&
          request_count[4] < 5'(6 * MAX_BEATS));
    end
  end

  // data credits of every beat held in FP, FC and LP
  localparam int unsigned NEED_LSB = DATA_W + DW_CNT_W;
  localparam logic [CR_DATA_W-1:0] NEED_MAX = data_credits(11'd1024);

`define NK_RAM_Q_NEEDS(inst, ok) \
    for (int i = 0; i < 3; i++) begin \
      if (2'(i) < inst.slot_count) \
        ok &= inst.slot[(inst.g_head_index.slot_rd + i) % 3][NEED_LSB+:CR_DATA_W] <= NEED_MAX; \
    end \
    if (inst.in_flight) ok &= inst.g_bank[0].u_ram.rd_data[NEED_LSB+:CR_DATA_W] <= NEED_MAX; \
    for (int i = 0; i < RAM_BEATS; i++) begin \
      if (RAM_COUNT_W'(i) < inst.ram_count) \
        ok &= inst.g_bank[0].u_ram.mem[$clog2(RAM_BEATS)'(inst.fetch_ptr + i)][NEED_LSB+:CR_DATA_W] <= \
            NEED_MAX; \
    end

  logic needs_ok;

  always_comb begin
    needs_ok = 1'b1;
    `NK_RAM_Q_NEEDS(u_dut.u_fp, needs_ok)
    `NK_RAM_Q_NEEDS(u_dut.u_fc, needs_ok)
`ifndef LP_FLOPS
    `NK_RAM_Q_NEEDS(u_dut.u_lp.g_ram.u_queue, needs_ok)
`endif
  end

`undef NK_RAM_Q_NEEDS

  if (PROGRESS) begin : g_progress
    always_comb begin
      if (rst_n) begin
        head_leaves_in_time :
        assert (wait_count[0] <= 6'(WAIT_BOUND) && wait_count[1] <= 6'(WAIT_BOUND) &&
            wait_count[2] <= 6'(WAIT_BOUND) && wait_count[3] <= 6'(WAIT_BOUND) &&
            wait_count[4] <= 6'(WAIT_BOUND));
        // supporting invariants: the class mask holds the classes above the last grant, and
        // no beat held needs more data credits than a Length of 1,024 dwords
        class_mask_consistent :
        assert (u_dut.u_arb.class_mask inside {3'b111, 3'b110, 3'b100, 3'b000});
        needs_legal : assert (needs_ok);
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover_read_behind_write : cover (watch_start[Q_NP] && after[Q_NP][Q_FP]);
      cover_completion_behind_local_write : cover (watch_start[Q_FC] && after[Q_FC][Q_LP]);
      cover_write_passes_read : cover (watch_start[Q_FP] && watch_wait[Q_NP]);
      cover_trimmed_write : cover (watch_start[Q_FP] && tx.eop && tx.nullify && !fp_bad);
      cover_watched_dropped : cover (dropped[Q_FC] && dropped_mark[Q_FC]);
      cover_queue_full : cover (beats_held[Q_FP] == 4'(ROOM_BEATS) && u_dut.start[Q_FP]);
      // a beat read back from the RAM, which needs a room of four beats
      cover_ram_path : cover (u_dut.u_fp.in_flight && u_dut.start[Q_FP]);
    end
  end

endmodule

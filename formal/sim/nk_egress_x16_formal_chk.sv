// Simulation twin of the x16 egress ordering proof, bound to the unit by its ports

// the unit the twin is bound to, with the parameter LANES
`ifndef NK_EGRESS_X16_UNIT
`define NK_EGRESS_X16_UNIT nk_egress_q
`endif

module nk_egress_x16_formal_chk
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    parameter int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] fp_valid,
    input logic [LANES-1:0] fp_sop,
    input logic [LANES-1:0] fp_eop,
    input logic [LANES-1:0][DATA_W-1:0] fp_data,
    input logic [LANES-1:0][10:0] fp_payload_dw,
    input logic [LANES-1:0] fp_bad,
    input logic [LANES-1:0] fc_valid,
    input logic [LANES-1:0] fc_sop,
    input logic [LANES-1:0] fc_eop,
    input logic [LANES-1:0][DATA_W-1:0] fc_data,
    input logic [LANES-1:0][10:0] fc_payload_dw,
    input logic [LANES-1:0] fc_bad,
    input logic [LANES-1:0] np_valid,
    input logic [LANES-1:0][HDR_W-1:0] np_hdr,
    input logic msg_take,
    input logic [HDR_W-1:0] msg_hdr,
    input logic [10:0] msg_payload_dw,
    input logic msg_bad,
    input logic log_take,
    input logic log_sop,
    input logic log_eop,
    input logic [HDR_W-1:0] log_hdr,
    input logic [10:0] log_payload_dw,
    input logic log_bad,
    input logic lc_take,
    input logic [HDR_W-1:0] lc_hdr,
    input logic [1:0] lc_data_dw,
    input logic contained,
    input logic peer_contained,
    input logic [LANES-1:0] tx_valid,
    input logic [LANES-1:0] tx_sop,
    input logic [LANES-1:0] tx_eop,
    input logic [LANES*DATA_W-1:0] tx_data,
    input logic [LANES-1:0] tx_nullify,
    input logic [LANES-1:0][1:0] tx_cr_type,
    input logic [LANES-1:0][CR_DATA_W-1:0] tx_cr_data,
    input logic [2:0][$clog2(LANES+1)-1:0] tx_charge,
    input logic [2:0][CR_DATA_W+LANES-2:0] tx_charge_data,
    input logic [2:0][LANES-1:0] tx_hdr_ok,
    input logic [2:0][CR_DATA_W:0] tx_data_next,
    input logic [2:0] tx_data_inf,
    input logic tx_data_clear
);

  if (LANES == 2) begin : g_x16

    function automatic int halves_allowed(input logic [10:0] payload_dw);
      int tail_bytes;
      tail_bytes = int'(payload_dw) * 4 - 48;
      return (tail_bytes <= 0) ? 1 : 1 + (tail_bytes + 63) / 64;
    endfunction

    function automatic int credits_of(input logic [10:0] payload_dw);
      return (int'(payload_dw) * 4 + 15) / 16;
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

    function automatic logic [1:0] queue_type(input int q);
      case (q)
        Q_FP, Q_LP: return CR_P;
        Q_NP: return CR_NP;
        default: return CR_CPL;
      endcase
    endfunction

    // Framing on TX: a TLP's halves follow each other with no gap, low, high, next low, and
    // nullify comes only with an eop. NP starts at most once per beat.
    logic tx_open;
    logic frame_ok;
    logic reads_ok;

    always_comb begin
      logic open;
      open = tx_open;
      frame_ok = 1'b1;
      for (int h = 0; h < LANES; h++) begin
        frame_ok &= (open ? tx_valid[h] && !tx_sop[h] : !tx_valid[h] || tx_sop[h]) &&
            (!tx_nullify[h] || (tx_valid[h] && tx_eop[h])) &&
            (!tx_valid[h] || tx_cr_type[h] != 2'd3);
        if (tx_valid[h]) open = !tx_eop[h];
      end
      reads_ok = !(tx_valid[0] && tx_sop[0] && tx_cr_type[0] == CR_NP && tx_valid[1] &&
          tx_sop[1] && tx_cr_type[1] == CR_NP);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tx_open <= 1'b0;
      end else begin
        for (int h = 0; h < LANES; h++) if (tx_valid[h]) tx_open <= !tx_eop[h];
      end
    end

    a_halves_back_to_back :
    assert property (@(posedge clk) disable iff (!rst_n) frame_ok)
    else $error("a TX half broke the framing of its TLP");

    a_one_read_per_beat :
    assert property (@(posedge clk) disable iff (!rst_n) reads_ok)
    else $error("two non-posted requests started in one beat");

    // Credits as the arbiter saw them when it granted what is on TX now
    logic [2:0][1:0] sop_count;
    logic [2:0][CR_DATA_W+1:0] sop_data;
    logic [2:0][1:0] hdr_allowed;
    logic [2:0][CR_DATA_W+1:0] data_allowed;
    logic [2:0] inf_at_grant;
    logic [2:0][CR_DATA_W:0] data_next_q;
    logic clear_q;
    logic header_ok;
    logic data_ok;
    logic charge_ok;

    always_comb begin
      header_ok = 1'b1;
      data_ok   = 1'b1;
      charge_ok = 1'b1;
      for (int t = 0; t < 3; t++) begin
        sop_count[t] = '0;
        sop_data[t]  = '0;
        for (int h = 0; h < LANES; h++) begin
          if (tx_valid[h] && tx_sop[h] && tx_cr_type[h] == 2'(t)) begin
            sop_count[t] += 2'd1;
            sop_data[t] += (CR_DATA_W + 2)'(tx_cr_data[h]);
          end
        end
        header_ok &= sop_count[t] <= hdr_allowed[t];
        data_ok &= inf_at_grant[t] || sop_data[t] <= data_allowed[t];
        charge_ok &= 2'(tx_charge[t]) == sop_count[t] &&
            (CR_DATA_W + 2)'(tx_charge_data[t]) == sop_data[t];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hdr_allowed <= '0;
        data_allowed <= '0;
        inf_at_grant <= '0;
        data_next_q <= '0;
        clear_q <= 1'b1;
      end else begin
        data_next_q <= tx_data_next;
        clear_q <= tx_data_clear;
        for (int t = 0; t < 3; t++) begin
          logic [CR_DATA_W+1:0] held;
          hdr_allowed[t] <= tx_hdr_ok[t][1] ? 2'd2 : (tx_hdr_ok[t][0] ? 2'd1 : 2'd0);
          held = clear_q ? '0 : (CR_DATA_W + 2)'(data_next_q[t]);
          data_allowed[t] <= (held >= sop_data[t]) ? held - sop_data[t] : '0;
          inf_at_grant[t] <= tx_data_inf[t];
        end
      end
    end

    a_header_credit :
    assert property (@(posedge clk) disable iff (!rst_n) header_ok)
    else $error("a beat started more TLPs of a type than its header credits allowed");

    a_data_credit :
    assert property (@(posedge clk) disable iff (!rst_n) data_ok)
    else $error("a beat started TLPs whose data credits exceeded those held at the grant");

    a_charge_named :
    assert property (@(posedge clk) disable iff (!rst_n) charge_ok)
    else $error("the beat's charges differ from the TLPs that start in it");

    // Order. Every TLP that enters a queue is recorded with its header, the halves the trim
    // keeps, its charge, and the FP, LP and FC TLPs that entered before it in ingress order
    // (the low half before the high half, and a bridge-made TLP after the forwarded ones of
    // its cycle). A TLP that starts on TX must be the oldest record of its queue, and every
    // TLP it must not pass must have started before it, so every pair is checked that the
    // proof checks for its two watched TLPs. A flush drops TLPs that TX never shows, so the
    // records stop at the first cycle in which the side or its peer is contained.
    typedef struct {
      logic [HDR_W-1:0] hdr;
      int halves;
      bit closed;
      bit nullify;
      int need;
      int fp;
      int lp;
      int fc;
    } entry_t;

    entry_t held_q[NUM_QUEUES][$];
    int entered[NUM_QUEUES];
    int left[NUM_QUEUES];
    // the TLP being written in FP, FC and LP: halves its Length still allows, and whether it
    // already left its record for TX
    int allowed_left[NUM_QUEUES];
    bit writing[NUM_QUEUES];
    bit written_on_tx[NUM_QUEUES];
    // the TLP on TX
    int sending;
    int sent;
    int stored;
    bit stored_all;
    bit sent_nullify;
    bit recording;
    logic order_ok;
    logic whole_ok;

    function automatic void add_half(input int q, input bit last, input bit nullify);
      if (written_on_tx[q]) begin
        stored++;
        stored_all   = last;
        sent_nullify = nullify;
      end else if (held_q[q].size() > 0) begin
        held_q[q][$].halves++;
        held_q[q][$].closed  = last;
        held_q[q][$].nullify = nullify;
      end
      writing[q] = !last;
    endfunction

    function automatic void enter(input int q, input logic [HDR_W-1:0] hdr, input int halves,
                                  input bit last, input bit nullify, input int need, input int fp,
                                  input int lp, input int fc);
      entry_t entry;
      entry.hdr = hdr;
      entry.halves = halves;
      entry.closed = last;
      entry.nullify = nullify;
      entry.need = need;
      entry.fp = fp;
      entry.lp = lp;
      entry.fc = fc;
      held_q[q].push_back(entry);
      entered[q]++;
      writing[q] = !last;
      written_on_tx[q] = 1'b0;
    endfunction

    // a forwarded half into FP or FC through the trim
    function automatic void forwarded_half(
        input int q, input logic sop, input logic eop, input logic [HDR_W-1:0] hdr, input logic bad,
        input logic [10:0] payload_dw, input int fp, input int lp);
      if (sop) begin
        int allowed;
        int need;
        allowed = halves_allowed(payload_dw);
        need = credits_of(payload_dw);
        allowed_left[q] = allowed - 1;
        enter(q, hdr, 1, eop || allowed == 1, (eop && bad) || (!eop && allowed == 1), need, fp, lp,
              0);
      end else if (writing[q] && allowed_left[q] > 0) begin
        allowed_left[q]--;
        add_half(q, eop || allowed_left[q] == 0, (eop && bad) || (!eop && allowed_left[q] == 0));
      end else if (eop) begin
        writing[q] = 1'b0;
      end
    endfunction

    always @(posedge clk) begin
      if (!rst_n) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          held_q[q].delete();
          entered[q] = 0;
          left[q] = 0;
          allowed_left[q] = 0;
          writing[q] = 0;
          written_on_tx[q] = 0;
        end
        sending = -1;
        sent = 0;
        stored = 0;
        stored_all = 0;
        sent_nullify = 0;
        recording = 1;
        order_ok <= 1'b1;
        whole_ok <= 1'b1;
      end else if (recording) begin
        logic order_now;
        logic whole_now;
        logic [1:0] sending_type;
        int fp_seen;
        int lp_seen;
        order_now = 1'b1;
        whole_now = 1'b1;

        // TX, half by half
        for (int h = 0; h < LANES; h++) begin
          logic [HDR_W-1:0] seen;
          seen = tx_data[h*DATA_W+:HDR_W];
          if (sending >= 0) begin
            sent++;
            sending_type = queue_type(sending);
            whole_now &= tx_valid[h] && !tx_sop[h] && tx_cr_type[h] == sending_type &&
                sent <= stored && tx_eop[h] == (stored_all && sent == stored) &&
                (!tx_eop[h] || tx_nullify[h] == sent_nullify);
            if (!tx_valid[h] || tx_eop[h]) begin
              if (written_on_tx[sending]) written_on_tx[sending] = 1'b0;
              sending = -1;
            end
          end else if (tx_valid[h] && tx_sop[h]) begin
            int q;
            entry_t entry;
            // the queue by credit type, and by header between forwarded and bridge-made
            q = -1;
            for (int c = 0; c < NUM_QUEUES; c++) begin
              logic [1:0] type_c;
              logic [HDR_W-1:0] form;
              type_c = queue_type(c);
              form   = (held_q[c].size() > 0) ? sent_form(c, held_q[c][0].hdr, seen) : ~seen;
              if (q < 0 && type_c == tx_cr_type[h] && form == seen) q = c;
            end
            if (q < 0) begin
              order_now = 1'b0;
            end else begin
              entry = held_q[q].pop_front();
              if (q != Q_FP) order_now &= left[Q_FP] >= entry.fp;
              if (q inside {Q_NP, Q_FC, Q_LC}) order_now &= left[Q_LP] >= entry.lp;
              if (q == Q_LC) order_now &= left[Q_FC] >= entry.fc;
              whole_now &= int'(tx_cr_data[h]) == entry.need && entry.halves >= 1 &&
                  tx_eop[h] == (entry.closed && entry.halves == 1) &&
                  (!tx_eop[h] || tx_nullify[h] == entry.nullify);
              left[q]++;
              sent = 1;
              stored = entry.halves;
              stored_all = entry.closed;
              sent_nullify = entry.nullify;
              written_on_tx[q] = held_q[q].size() == 0 && writing[q];
              sending = tx_eop[h] ? -1 : q;
              if (tx_eop[h]) written_on_tx[q] = 1'b0;
            end
          end
        end

        // entries, lane by lane, then the bridge's own
        fp_seen = entered[Q_FP];
        lp_seen = entered[Q_LP] + int'(msg_take || (log_take && log_sop));
        for (int l = 0; l < LANES; l++) begin
          if (fp_valid[l]) begin
            forwarded_half(Q_FP, fp_sop[l], fp_eop[l], fp_data[l][HDR_W-1:0], fp_bad[l],
                           fp_payload_dw[l], 0, 0);
          end
          fp_seen = entered[Q_FP];
          if (fc_valid[l]) begin
            forwarded_half(Q_FC, fc_sop[l], fc_eop[l], fc_data[l][HDR_W-1:0], fc_bad[l],
                           fc_payload_dw[l], fp_seen, lp_seen);
          end
          if (np_valid[l]) begin
            enter(Q_NP, np_hdr[l], 1, 1'b1, 1'b0, 0, fp_seen, lp_seen, 0);
          end
        end
        if (msg_take) begin
          enter(Q_LP, msg_hdr, 1, 1'b1, msg_bad, credits_of(msg_payload_dw), entered[Q_FP], 0, 0);
        end else if (log_take && log_sop) begin
          enter(Q_LP, log_hdr, 1, log_eop, log_eop && log_bad, credits_of(log_payload_dw),
                entered[Q_FP], 0, 0);
        end else if (log_take) begin
          add_half(Q_LP, log_eop, log_eop && log_bad);
        end
        if (lc_take) begin
          enter(Q_LC, lc_hdr, 1, 1'b1, 1'b0, int'(lc_data_dw != 2'd0), entered[Q_FP], entered[Q_LP],
                entered[Q_FC]);
        end

        if (contained || peer_contained) recording = 0;
        order_ok <= order_now;
        whole_ok <= whole_now;
      end else begin
        order_ok <= 1'b1;
        whole_ok <= 1'b1;
      end
    end

    a_order_kept :
    assert property (@(posedge clk) disable iff (!rst_n) order_ok)
    else $error("a TLP left before a TLP it must not pass, or out of its queue's order");

    a_watched_whole :
    assert property (@(posedge clk) disable iff (!rst_n) whole_ok)
    else $error("a TLP left with the wrong halves, charge, eop or nullify");

  end

endmodule

bind `NK_EGRESS_X16_UNIT nk_egress_x16_formal_chk #(
    .LANES(LANES)
) u_x16_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fp_valid(fp.valid),
    .fp_sop(fp.sop),
    .fp_eop(fp.eop),
    .fp_data(fp.data),
    .fp_payload_dw(fp.payload_dw),
    .fp_bad(fp.bad),
    .fc_valid(fc.valid),
    .fc_sop(fc.sop),
    .fc_eop(fc.eop),
    .fc_data(fc.data),
    .fc_payload_dw(fc.payload_dw),
    .fc_bad(fc.bad),
    .np_valid(np.valid),
    .np_hdr(np.hdr),
    .msg_take(lp_msg.valid[0] && lp_msg.ready),
    .msg_hdr(lp_msg.data[0][HDR_W-1:0]),
    .msg_payload_dw(lp_msg.payload_dw[0]),
    .msg_bad(lp_msg.bad[0]),
    .log_take(lp_log.valid[0] && lp_log.ready),
    .log_sop(lp_log.sop[0]),
    .log_eop(lp_log.eop[0]),
    .log_hdr(lp_log.data[0][HDR_W-1:0]),
    .log_payload_dw(lp_log.payload_dw[0]),
    .log_bad(lp_log.bad[0]),
    .lc_take(lc.valid && lc.ready),
    .lc_hdr(lc.hdr),
    .lc_data_dw(lc.data_dw),
    .contained(contained),
    .peer_contained(peer_contained),
    .tx_valid(tx.valid),
    .tx_sop(tx.sop),
    .tx_eop(tx.eop),
    .tx_data(tx.data),
    .tx_nullify(tx.nullify),
    .tx_cr_type(tx.cr_type),
    .tx_cr_data(tx.cr_data),
    .tx_charge(tx.charge),
    .tx_charge_data(tx.charge_data),
    .tx_hdr_ok(tx.hdr_ok),
    .tx_data_next(tx.data_next),
    .tx_data_inf(tx.data_inf),
    .tx_data_clear(tx.data_clear)
);

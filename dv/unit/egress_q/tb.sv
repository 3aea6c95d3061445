// Unit testbench of the egress queues with TX framing, one TX port at a time
module tb #(
    parameter bit X16_EN = 1'b0
);
  import nk_pkg::*;
  import egq_tb_pkg::*;

  localparam int unsigned LANES = X16_EN ? 2 : 1;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned GRANT_DELAY = 3;
  localparam int unsigned LATENCY_BUDGET = 3;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  string test_name;
  int unsigned side;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    nk_report::fatal("tb", $sformatf("watchdog after %0d cycles", WATCHDOG_CYCLES));
  end

  // two ports: side 0 holds LP in RAM (as H TX), side 1 in flops (as C TX)
  nk_qwr_if fp[2] ();
  nk_qwr_if fc[2] ();
  nk_qwr_if lp_log[2] ();
  nk_qwr_if lp_msg[2] ();
  nk_npwr_if np[2] ();
  nk_lcwr_if lc[2] ();
  nk_tag_if tag[2] ();
  nk_tx_if tx[2] ();
  nk_refuse_if refuse[2] ();

  cr_rel_t cr_rel[2];
  logic trk_fp_left[2];
  err_event_t err[2];
  logic link_up[2];
  logic contained[2];
  logic peer_contained[2];
  logic flush_busy[2];
  logic peer_flush_busy[2];
  logic tx_valid[2];
  logic tx_sop[2];
  logic tx_eop[2];
  logic [DATA_W-1:0] tx_data[2];
  logic [DW_CNT_W-1:0] tx_dw_count[2];
  logic tx_nullify[2];
  logic tx_prefix_valid[2];
  logic [PFX_W-1:0] tx_prefix[2];
  logic [2:0][CR_HDR_W-1:0] grant_hdr[2];
  logic [2:0][CR_DATA_W-1:0] grant_data[2];
  logic [2:0] hdr_inf[2];
  logic [2:0] data_inf[2];

  for (genvar s = 0; s < 2; s++) begin : g_port
    nk_egress_q #(
        .SIDE  (s == 0 ? SIDE_H : SIDE_C),
        .LP_RAM(s == 0),
        .LANES (1)
    ) u_egq (
        .clk(clk),
        .rst_n(rst_n),
        .fp(fp[s]),
        .np(np[s]),
        .fc(fc[s]),
        .lp_log(lp_log[s]),
        .lp_log_request(lp_log[s].valid[0]),
        .lp_msg(lp_msg[s]),
        .lc(lc[s]),
        .tag(tag[s]),
        .tx(tx[s]),
        .contained(contained[s]),
        .peer_contained(peer_contained[s]),
        .link_up(link_up[s]),
        .refuse(refuse[s]),
        .cr_rel(cr_rel[s]),
        .trk_fp_left(trk_fp_left[s]),
        .err(err[s]),
        .flush_busy(flush_busy[s]),
        .peer_flush_busy(peer_flush_busy[s])
    );

    nk_tx_frame u_txf (
        .clk(clk),
        .rst_n(rst_n),
        .link_up(link_up[s]),
        .tx(tx[s]),
        .tx_valid(tx_valid[s]),
        .tx_sop(tx_sop[s]),
        .tx_eop(tx_eop[s]),
        .tx_data(tx_data[s]),
        .tx_dw_count(tx_dw_count[s]),
        .tx_nullify(tx_nullify[s]),
        .tx_prefix_valid(tx_prefix_valid[s]),
        .tx_prefix(tx_prefix[s]),
        .cr_p_hdr(grant_hdr[s][0]),
        .cr_p_data(grant_data[s][0]),
        .cr_np_hdr(grant_hdr[s][1]),
        .cr_np_data(grant_data[s][1]),
        .cr_cpl_hdr(grant_hdr[s][2]),
        .cr_cpl_data(grant_data[s][2]),
        .cr_p_hdr_inf(hdr_inf[s][0]),
        .cr_p_data_inf(data_inf[s][0]),
        .cr_np_hdr_inf(hdr_inf[s][1]),
        .cr_np_data_inf(data_inf[s][1]),
        .cr_cpl_hdr_inf(hdr_inf[s][2]),
        .cr_cpl_data_inf(data_inf[s][2])
    );
  end

  // the port under test
  virtual nk_qwr_if vfp;
  virtual nk_qwr_if vfc;
  virtual nk_qwr_if vlog;
  virtual nk_qwr_if vmsg;
  virtual nk_npwr_if vnp;
  virtual nk_lcwr_if vlc;
  virtual nk_tag_if vtag;
  virtual nk_tx_if vtx;
  virtual nk_refuse_if vrefuse;

  // ---------------------------------------------------------------- expectations
  egq_tlp expected[int unsigned];
  egq_tlp order[KINDS][$];
  egq_tlp written_order[KINDS][$];
  int unsigned next_seq[KINDS];
  int unsigned sent_count;
  int unsigned seen_count;

  function automatic egq_tlp new_tlp(kind_e kind, int unsigned payload_dw, bit bad = 1'b0,
                                     bit tracked = 1'b0);
    egq_tlp tlp;
    tlp = make_tlp(kind, next_seq[kind], payload_dw, bad, tracked, kind == K_LP && side == 1);
    next_seq[kind]++;
    expected[tlp.id] = tlp;
    order[kind].push_back(tlp);
    sent_count++;
    return tlp;
  endfunction

  // ---------------------------------------------------------------- peer RX credits
  int p_hdr_cr;
  int p_data_cr;
  int np_hdr_cr;
  int cpl_hdr_cr;
  int cpl_data_cr;

  function automatic bit rx_credit_ok(egq_tlp tlp);
    case (tlp.kind)
      K_FP: return p_hdr_cr >= 1 && p_data_cr >= int'(credits_of(tlp.payload_dw));
      K_NP: return np_hdr_cr >= 1;
      K_FC: return cpl_hdr_cr >= 1 && cpl_data_cr >= int'(credits_of(tlp.payload_dw));
      default: return 1'b1;
    endcase
  endfunction

  function automatic void rx_credit_take(egq_tlp tlp);
    case (tlp.kind)
      K_FP: begin
        p_hdr_cr--;
        p_data_cr -= credits_of(tlp.payload_dw);
      end
      K_NP: np_hdr_cr--;
      K_FC: begin
        cpl_hdr_cr--;
        cpl_data_cr -= credits_of(tlp.payload_dw);
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------- drivers
  mailbox #(egq_tlp) fp_box = new();
  mailbox #(egq_tlp) fc_box = new();
  mailbox #(egq_tlp) np_box = new();
  mailbox #(egq_tlp) lc_box = new();
  mailbox #(egq_tlp) log_box = new();
  mailbox #(egq_tlp) msg_box = new();
  int unsigned log_gap_percent;
  int unsigned stream_gap_max;

  // drivers change their outputs at the falling edge; a TLP that is already waiting follows
  // the previous one without a gap
  task automatic drive_stream(virtual nk_qwr_if vif, mailbox#(egq_tlp) box);
    egq_tlp tlp;
    forever begin
      if (!box.try_get(tlp)) begin
        vif.valid[0] <= 1'b0;
        vif.sop[0] <= 1'b0;
        vif.eop[0] <= 1'b0;
        vif.bad[0] <= 1'b0;
        vif.tracked[0] <= 1'b0;
        box.get(tlp);
        @(negedge clk);
      end
      while (!rx_credit_ok(
          tlp
      )) begin
        vif.valid[0] <= 1'b0;
        @(negedge clk);
      end
      rx_credit_take(tlp);
      for (int unsigned k = 0; k < tlp.beats.size() + tlp.extra_beats.size(); k++) begin
        bit last;
        last = (k == tlp.beats.size() + tlp.extra_beats.size() - 1);
        vif.valid[0] <= 1'b1;
        vif.sop[0] <= (k == 0);
        vif.eop[0] <= last;
        // FC and the later beats of a write carry stray prefix state, which must not leave
        vif.pfx[0] <= (k == 0 && tlp.kind == K_FP) ? tlp.pfx : junk_pfx();
        vif.data[0] <= (k < tlp.beats.size()) ? tlp.beats[k] : tlp.extra_beats[k-tlp.beats.size()];
        vif.dw_count[0] <= (k < tlp.beats.size()) ? tlp.dw_counts[k] : DW_CNT_W'(BEAT_DW);
        vif.payload_dw[0] <= 11'(tlp.payload_dw);
        vif.bad[0] <= last && tlp.bad;
        vif.tracked[0] <= last && tlp.tracked;
        @(negedge clk);
      end
      if (stream_gap_max > 0) begin
        int unsigned gap;
        gap = $urandom_range(stream_gap_max);
        if (gap > 0) vif.valid[0] <= 1'b0;
        repeat (gap) @(negedge clk);
      end
    end
  endtask

  task automatic drive_np();
    egq_tlp tlp;
    forever begin
      if (!np_box.try_get(tlp)) begin
        vnp.valid[0] <= 1'b0;
        np_box.get(tlp);
        @(negedge clk);
      end
      while (!rx_credit_ok(
          tlp
      )) begin
        vnp.valid[0] <= 1'b0;
        @(negedge clk);
      end
      rx_credit_take(tlp);
      vnp.valid[0] <= 1'b1;
      vnp.hdr[0] <= tlp.beats[0][HDR_W-1:0];
      vnp.orig_req_id[0] <= tlp.orig_req_id;
      vnp.orig_tag[0] <= tlp.orig_tag;
      vnp.pfx[0] <= tlp.pfx;
      @(negedge clk);
    end
  endtask

  task automatic drive_lc();
    egq_tlp tlp;
    forever begin
      if (!lc_box.try_get(tlp)) begin
        vlc.valid <= 1'b0;
        lc_box.get(tlp);
        @(negedge clk);
      end
      vlc.valid <= 1'b1;
      vlc.hdr <= tlp.beats[0][HDR_W-1:0];
      vlc.data <= tlp.lc_data;
      vlc.data_dw <= 2'(tlp.lc_data_dw);
      @(posedge clk);
      while (!vlc.ready) @(posedge clk);
      @(negedge clk);
    end
  endtask

  // a log TLP may pause between beats, a message is one beat
  task automatic drive_handshake(virtual nk_qwr_if vif, mailbox#(egq_tlp) box, bit gaps);
    egq_tlp tlp;
    forever begin
      if (!box.try_get(tlp)) begin
        vif.valid[0] <= 1'b0;
        box.get(tlp);
        @(negedge clk);
      end
      for (int unsigned k = 0; k < tlp.beats.size(); k++) begin
        if (gaps && k > 0) begin
          while ($urandom_range(
              99
          ) < log_gap_percent) begin
            vif.valid[0] <= 1'b0;
            @(negedge clk);
          end
        end
        vif.valid[0] <= 1'b1;
        vif.sop[0] <= (k == 0);
        vif.eop[0] <= (k == tlp.beats.size() - 1);
        vif.data[0] <= tlp.beats[k];
        vif.dw_count[0] <= tlp.dw_counts[k];
        vif.payload_dw[0] <= 11'(tlp.payload_dw);
        vif.bad[0] <= 1'b0;
        vif.tracked[0] <= 1'b0;
        vif.pfx[0] <= junk_pfx();
        @(posedge clk);
        while (!vif.ready) @(posedge clk);
        @(negedge clk);
      end
    end
  endtask

  // ---------------------------------------------------------------- controller credits
  int avail_hdr[3];
  int avail_data[3];
  int pend_hdr[3];
  int pend_data[3];
  int delayed_hdr[GRANT_DELAY][3];
  int delayed_data[GRANT_DELAY][3];
  bit return_credits;
  int unsigned return_delay_max;
  typedef struct {
    int unsigned due;
    int unsigned cr_type;
    int unsigned data;
  } credit_return_t;
  credit_return_t returns[$];

  // credits granted in a cycle reach the pins' accounting GRANT_DELAY cycles later
  function automatic void give(int unsigned t, int unsigned hdr, int unsigned data);
    pend_hdr[t] += hdr;
    pend_data[t] += data;
  endfunction

  always @(negedge clk) begin
    for (int t = 0; t < 3; t++) begin
      int h;
      int d;
      h = (pend_hdr[t] > 255) ? 255 : pend_hdr[t];
      d = (pend_data[t] > 4095) ? 4095 : pend_data[t];
      grant_hdr[side][t]  <= CR_HDR_W'(h);
      grant_data[side][t] <= CR_DATA_W'(d);
      pend_hdr[t] -= h;
      pend_data[t] -= d;
      delayed_hdr[0][t] += h;
      delayed_data[0][t] += d;
    end
  end

  // ---------------------------------------------------------------- write monitor
  int unsigned fp_written;
  int unsigned lp_written;
  int unsigned fc_written;
  int unsigned lp_complete_seen;
  egq_tlp log_open;

  function automatic egq_tlp lookup(logic [DATA_W-1:0] data, string where);
    int unsigned id;
    id = data[127:96];
    if (!expected.exists(id)) begin
      nk_report::error("tb", $sformatf("%s: unknown id %h", where, id));
      return null;
    end
    return expected[id];
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      egq_tlp fresh[$];
      egq_tlp tlp;
      fresh.delete();
      if (vfp.valid[0] && vfp.sop[0]) begin
        tlp = lookup(vfp.data[0], "fp write");
        if (tlp != null) fresh.push_back(tlp);
        fp_written++;
      end
      if (vfc.valid[0] && vfc.sop[0]) begin
        tlp = lookup(vfc.data[0], "fc write");
        if (tlp != null) fresh.push_back(tlp);
        fc_written++;
      end
      if (vlog.valid[0] && vlog.ready) begin
        if (vlog.sop[0]) begin
          log_open = lookup(vlog.data[0], "lp_log write");
          if (log_open != null) fresh.push_back(log_open);
          lp_written++;
        end
        if (vlog.eop[0] && log_open != null) log_open.complete_cycle = cycle;
      end
      if (vmsg.valid[0] && vmsg.ready) begin
        tlp = lookup(vmsg.data[0], "lp_msg write");
        if (tlp != null) begin
          fresh.push_back(tlp);
          tlp.complete_cycle = cycle;
        end
        lp_written++;
      end
      if (vnp.valid[0]) begin
        tlp = lookup({384'b0, vnp.hdr[0]}, "np write");
        if (tlp != null) fresh.push_back(tlp);
      end
      if (vlc.valid && vlc.ready) begin
        tlp = lookup({384'b0, vlc.hdr}, "lc write");
        if (tlp != null) fresh.push_back(tlp);
      end
      foreach (fresh[i]) begin
        written_order[fresh[i].kind].push_back(fresh[i]);
        fresh[i].write_cycle = cycle;
        fresh[i].fp_before   = fp_written;
        fresh[i].lp_before   = lp_written;
        fresh[i].fc_before   = fc_written;
      end
    end
  end

  // ---------------------------------------------------------------- tags
  logic [TAG_W-1:0] next_tag;
  bit tag_random;

  always @(negedge clk) begin
    vtag.tag <= next_tag;
    if (tag_random) vtag.avail <= ($urandom_range(99) < 60);
  end

  always @(posedge clk) begin
    if (rst_n && vtag.take) begin
      egq_tlp head;
      head = null;
      for (int i = 0; i < order[K_NP].size(); i++) begin
        if (!order[K_NP][i].taken) begin
          head = order[K_NP][i];
          break;
        end
      end
      if (head == null) begin
        nk_report::error("tb", "tag taken with no read waiting");
      end else begin
        if (vtag.hdr !== head.beats[0][HDR_W-1:0] || vtag.orig_req_id !== head.orig_req_id ||
            vtag.orig_tag !== head.orig_tag)
          nk_report::error("tb", $sformatf("tag take for %h carries other fields", head.id));
        head.given_tag = vtag.tag;
        head.taken = 1'b1;
      end
      next_tag = next_tag + 1'b1;
    end
  end

  // ---------------------------------------------------------------- TX pin monitor
  egq_tlp current;
  int unsigned beat_index;
  int unsigned fp_seen;
  int unsigned lp_seen;
  int unsigned fc_seen;
  int unsigned cut_count;
  int unsigned first_sop_cycle[int unsigned];
  int unsigned last_beat_cycle[int unsigned];

  // credit releases the bench expects, and those it has seen
  int unsigned exp_p_hdr;
  int unsigned exp_p_data;
  int unsigned exp_np_hdr;
  int unsigned exp_cpl_hdr;
  int unsigned exp_cpl_data;
  int unsigned exp_trk;
  int unsigned got_p_hdr;
  int unsigned got_p_data;
  int unsigned got_np_hdr;
  int unsigned got_cpl_hdr;
  int unsigned got_cpl_data;
  int unsigned got_trk;

  task automatic pin_sop(egq_tlp tlp);
    int unsigned t;
    egq_tlp oldest;
    oldest = (written_order[tlp.kind].size() > 0) ? written_order[tlp.kind].pop_front() : null;
    if (oldest != tlp)
      nk_report::error("tb", $sformatf("%h left out of its queue's order", tlp.id));
    if (tlp.write_cycle == 0 || tlp.write_cycle >= cycle)
      nk_report::error("tb", $sformatf("%h on TX before it was written", tlp.id));

    // ordering against older posted writes and, for LC, forwarded completions
    if (tlp.kind != K_FP && fp_seen < tlp.fp_before)
      nk_report::error("tb", $sformatf("%h passed an older FP write", tlp.id));
    if ((tlp.kind == K_NP || tlp.kind == K_FC || tlp.kind == K_LC) && lp_seen < tlp.lp_before)
      nk_report::error("tb", $sformatf("%h passed an older LP write", tlp.id));
    if (tlp.kind == K_LC && fc_seen < tlp.fc_before)
      nk_report::error("tb", $sformatf("%h passed an older forwarded completion", tlp.id));
    if (tlp.kind == K_LP && (tlp.complete_cycle == 0 || tlp.complete_cycle >= cycle))
      nk_report::error("tb", $sformatf("LP %h sent before its last beat was in", tlp.id));
    if (tlp.kind == K_NP && !tlp.taken)
      nk_report::error("tb", $sformatf("NP %h sent without a tag", tlp.id));

    // one header and all data credits, as the controller counts them
    t = kind_cr_type(tlp.kind);
    if (!hdr_inf[side][t]) begin
      if (avail_hdr[t] < 1)
        nk_report::error("tb", $sformatf("%h sent without a header credit", tlp.id));
      avail_hdr[t]--;
    end
    if (!data_inf[side][t]) begin
      if (avail_data[t] < int'(tlp.cr_data()))
        nk_report::error("tb", $sformatf("%h sent without its data credits", tlp.id));
      avail_data[t] -= tlp.cr_data();
    end

    case (tlp.kind)
      K_FP: fp_seen++;
      K_LP: lp_seen++;
      K_FC: fc_seen++;
      default: ;
    endcase
    first_sop_cycle[tlp.id] = cycle;
  endtask

  task automatic pin_eop(egq_tlp tlp);
    int unsigned t;
    t = kind_cr_type(tlp.kind);
    if (tx_nullify[side]) begin
      // the controller returns nothing for it; TX framing restores what it charged
      if (!hdr_inf[side][t]) delayed_hdr[1][t] += 1;
      if (!data_inf[side][t]) delayed_data[1][t] += tlp.cr_data();
    end else if (return_credits) begin
      returns.push_back('{due: cycle + $urandom_range(return_delay_max), cr_type: t,
                        data: tlp.cr_data()});
    end
    case (tlp.kind)
      K_FP: begin
        if (tlp.tracked) exp_trk++;
        else exp_p_hdr++;
        exp_p_data += credits_of(tlp.payload_dw);
      end
      K_NP: exp_np_hdr++;
      K_FC: begin
        exp_cpl_hdr++;
        exp_cpl_data += credits_of(tlp.payload_dw);
      end
      default: ;
    endcase
    // header releases are seen one cycle ahead of the last beat on the pins
    if (got_p_hdr != exp_p_hdr || got_trk != exp_trk || got_np_hdr != exp_np_hdr ||
        got_cpl_hdr != exp_cpl_hdr)
      nk_report::error("tb", $sformatf(
                       "header releases at %h: P %0d/%0d tracked %0d/%0d NP %0d/%0d CPL %0d/%0d",
                       tlp.id,
                       got_p_hdr,
                       exp_p_hdr,
                       got_trk,
                       exp_trk,
                       got_np_hdr,
                       exp_np_hdr,
                       got_cpl_hdr,
                       exp_cpl_hdr
                       ));
    if (got_p_data > exp_p_data || got_cpl_data > exp_cpl_data)
      nk_report::error("tb", "data credits released ahead of their TLPs");
    seen_count++;
  endtask

  always @(posedge clk) begin
    watch_pins();
    if (rst_n) count_releases();
    credit_update();
  end

  // a TLP cut off by link down has left its queue, so its releases are still due
  task automatic cut_at_link_down();
    case (current.kind)
      K_FP: begin
        if (current.tracked) exp_trk++;
        else exp_p_hdr++;
        exp_p_data += credits_of(current.payload_dw);
      end
      K_NP: exp_np_hdr++;
      K_FC: begin
        exp_cpl_hdr++;
        exp_cpl_data += credits_of(current.payload_dw);
      end
      default: ;
    endcase
    cut_count++;
    seen_count++;
    current = null;
  endtask

  // cycles seen with the reset low
  int unsigned reset_cycles;

  task automatic watch_pins();
    // from the second cycle on, also in reset and with the link down
    if (cycle > 1 && tx_prefix_valid[side] !== 1'b0 && !(tx_valid[side] && tx_sop[side]))
      nk_report::error("tb", "TX prefix valid off a first beat");
    if (!rst_n) begin
      reset_cycles++;
      if (tx_valid[side] !== 1'b0)
        nk_report::error("tb", $sformatf("TX beat valid in reset, cycle %0d", cycle));
      if (tx_prefix_valid[side] !== 1'b0)
        nk_report::error("tb", $sformatf("TX prefix valid in reset, cycle %0d", cycle));
    end
    if (rst_n && !link_up[side] && (tx_valid[side] !== 1'b0 || tx_prefix_valid[side] !== 1'b0))
      nk_report::error("tb", "TX beat or prefix valid while the link is down");
    if (rst_n && !link_up[side] && current != null) cut_at_link_down();
    if (rst_n && link_up[side] && tx_valid[side]) begin
      if (tx_sop[side]) begin
        if (current != null) nk_report::error("tb", "sop inside a TLP on TX");
        current = lookup(tx_data[side], "TX");
        beat_index = 0;
        if (current != null) pin_sop(current);
      end else if (current == null) begin
        nk_report::error("tb", "TX beat outside a TLP");
      end
      if (current != null) begin
        if (beat_index >= current.beats.size()) begin
          nk_report::error("tb", $sformatf("%h has too many beats on TX", current.id));
        end else begin
          if (tx_data[side] !== current.expected_beat(beat_index))
            nk_report::error("tb", $sformatf("%h beat %0d data differs", current.id, beat_index));
          if (tx_dw_count[side] !== current.dw_counts[beat_index])
            nk_report::error("tb", $sformatf(
                             "%h beat %0d dw_count %0d, expected %0d",
                             current.id,
                             beat_index,
                             tx_dw_count[side],
                             current.dw_counts[beat_index]
                             ));
        end
        if (tx_eop[side] != (beat_index == current.beats.size() - 1))
          nk_report::error("tb", $sformatf("%h eop on beat %0d", current.id, beat_index));
        if (tx_prefix_valid[side] !== (tx_sop[side] && current.pfx.present))
          nk_report::error("tb", $sformatf(
                           "%h prefix valid %0b on beat %0d", current.id, tx_prefix_valid[side],
                           beat_index));
        else if (tx_prefix_valid[side] && tx_prefix[side] !== pfx_dword(current.pfx))
          nk_report::error("tb", $sformatf(
                           "%h prefix %h, expected %h", current.id, tx_prefix[side],
                           pfx_dword(current.pfx)));
        if (tx_nullify[side] !== (tx_eop[side] && current.bad))
          nk_report::error("tb", $sformatf(
                           "%h nullify %0b on beat %0d", current.id, tx_nullify[side], beat_index));
        beat_index++;
        if (tx_eop[side]) begin
          last_beat_cycle[current.id] = cycle;
          pin_eop(current);
          current = null;
        end
      end
    end else if (rst_n && current != null && link_up[side]) begin
      nk_report::error("tb", $sformatf("gap inside %h on TX", current.id));
    end
  endtask

  // containment reports and refused reads, collected for the tests that expect them
  bit expect_drop_events;
  err_event_t drop_events[$];
  logic [HDR_W-1:0] refused_hdr[$];
  logic [15:0] refused_req_id[$];
  logic [PCIE_TAG_W-1:0] refused_tag[$];

  always @(posedge clk) begin
    if (rst_n && vrefuse != null && vrefuse.valid && vrefuse.ready) begin
      refused_hdr.push_back(vrefuse.hdr);
      refused_req_id.push_back(vrefuse.orig_req_id);
      refused_tag.push_back(vrefuse.orig_tag);
    end
  end

  // releases, counted after the pins of the same cycle
  function automatic void count_releases();
    begin
      got_p_hdr += cr_rel[side].p_hdr;
      got_p_data += cr_rel[side].p_data;
      got_np_hdr += cr_rel[side].np_hdr;
      got_cpl_hdr += cr_rel[side].cpl_hdr;
      got_cpl_data += cr_rel[side].cpl_data;
      got_trk += trk_fp_left[side];
      p_hdr_cr += cr_rel[side].p_hdr + trk_fp_left[side];
      p_data_cr += cr_rel[side].p_data;
      np_hdr_cr += cr_rel[side].np_hdr;
      cpl_hdr_cr += cr_rel[side].cpl_hdr;
      cpl_data_cr += cr_rel[side].cpl_data;
      if (cr_rel[side].np_data != 0) nk_report::error("tb", "NP data credits released");
      if (err[side].valid) begin
        if (expect_drop_events) drop_events.push_back(err[side]);
        else nk_report::error("tb", "unexpected error event");
      end
    end
  endfunction

  // after the pins of the same cycle, so a grant reaches a TLP on the pins GRANT_DELAY cycles on
  function automatic void credit_update();
    if (!rst_n || !link_up[side]) begin
      for (int t = 0; t < 3; t++) begin
        avail_hdr[t]  = 0;
        avail_data[t] = 0;
        pend_hdr[t]   = 0;
        pend_data[t]  = 0;
        for (int i = 0; i < GRANT_DELAY; i++) begin
          delayed_hdr[i][t]  = 0;
          delayed_data[i][t] = 0;
        end
      end
      returns.delete();
    end else begin
      for (int t = 0; t < 3; t++) begin
        avail_hdr[t] += delayed_hdr[GRANT_DELAY-1][t];
        avail_data[t] += delayed_data[GRANT_DELAY-1][t];
        for (int i = GRANT_DELAY - 1; i > 0; i--) begin
          delayed_hdr[i][t]  = delayed_hdr[i-1][t];
          delayed_data[i][t] = delayed_data[i-1][t];
        end
        delayed_hdr[0][t]  = 0;
        delayed_data[0][t] = 0;
      end
      while (returns.size() > 0 && returns[0].due <= cycle) begin
        give(returns[0].cr_type, 1, returns[0].data);
        void'(returns.pop_front());
      end
    end
  endfunction


  // beat trace for debugging, with +trace
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      $display(
          "%0d: fp v%b s%b e%b | tx v%b s%b e%b t%0d d%0d | hdr_ok %b avail %0d/%0d/%0d | pins v%b s%b e%b n%b id %h",
          cycle, vfp.valid[0], vfp.sop[0], vfp.eop[0], vtx.valid, vtx.sop, vtx.eop, vtx.cr_type,
          vtx.cr_data, vtx.hdr_ok, vtx.data_avail[0], vtx.data_avail[1], vtx.data_avail[2],
          tx_valid[side], tx_sop[side], tx_eop[side], tx_nullify[side], tx_data[side][127:96]);
    end
  end

  // ---------------------------------------------------------------- helpers
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_sent(int unsigned limit = 20000);
    int unsigned start;
    start = cycle;
    while (seen_count < sent_count && cycle - start < limit) @(posedge clk);
    if (seen_count < sent_count)
      nk_report::error("tb", $sformatf(
                       "%0d of %0d TLPs never left", sent_count - seen_count, sent_count));
    wait_cycles(8);
  endtask

  function automatic void check_tx_pins(egq_tlp tlp, int unsigned expected_latency);
    if (!first_sop_cycle.exists(tlp.id)) begin
      nk_report::error("tb", $sformatf("%h not seen", tlp.id));
    end else if (first_sop_cycle[tlp.id] - tlp.write_cycle != expected_latency) begin
      nk_report::error("tb", $sformatf(
                       "%h took %0d cycles from its queue input to the pins",
                       tlp.id,
                       first_sop_cycle[tlp.id] - tlp.write_cycle
                       ));
    end
  endfunction

  function automatic void set_infinite(bit hdr, bit data);
    hdr_inf[side]  = {3{hdr}};
    data_inf[side] = {3{data}};
  endfunction

  task automatic send(egq_tlp tlp);
    case (tlp.kind)
      K_FP: fp_box.put(tlp);
      K_FC: fc_box.put(tlp);
      K_NP: np_box.put(tlp);
      K_LC: lc_box.put(tlp);
      default: begin
        if (tlp.beats.size() == 1 && (side == 1 || $urandom_range(1))) msg_box.put(tlp);
        else log_box.put(tlp);
      end
    endcase
  endtask

  // ---------------------------------------------------------------- tests
  `include "egq_tests.svh"

  // ---------------------------------------------------------------- run
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "latency";
    side = $test$plusargs("side=c") ? 1 : 0;
    if (side == 0) begin
      vfp = fp[0];
      vfc = fc[0];
      vlog = lp_log[0];
      vmsg = lp_msg[0];
      vnp = np[0];
      vlc = lc[0];
      vtag = tag[0];
      vtx = tx[0];
      vrefuse = refuse[0];
    end else begin
      vfp = fp[1];
      vfc = fc[1];
      vlog = lp_log[1];
      vmsg = lp_msg[1];
      vnp = np[1];
      vlc = lc[1];
      vtag = tag[1];
      vtx = tx[1];
      vrefuse = refuse[1];
    end

    // both ports idle until the test starts
    for (int s = 0; s < 2; s++) begin
      link_up[s] = 1'b0;
      contained[s] = 1'b0;
      peer_contained[s] = 1'b0;
      grant_hdr[s] = '0;
      grant_data[s] = '0;
      hdr_inf[s] = '0;
      data_inf[s] = '0;
    end
    refuse[0].ready = 1'b1;
    refuse[1].ready = 1'b1;
    init_port(fp[0], fc[0], lp_log[0], lp_msg[0], np[0], lc[0], tag[0]);
    init_port(fp[1], fc[1], lp_log[1], lp_msg[1], np[1], lc[1], tag[1]);
    p_hdr_cr = RX_P_HDR_CREDITS;
    p_data_cr = RX_P_DATA_CREDITS;
    np_hdr_cr = RX_NP_HDR_CREDITS;
    cpl_hdr_cr = RX_CPL_HDR_CREDITS;
    cpl_data_cr = RX_CPL_DATA_CREDITS;
    return_delay_max = 8;
    next_tag = '0;

    rst_n = 1'b0;
    // the x16 bench below runs the test on its own ports, these stay in reset
    if (X16_EN) wait (1'b0);
    wait_cycles(RESET_CYCLES);
    @(negedge clk);
    rst_n = 1'b1;
    link_up[side] = 1'b1;
    vtag.avail <= 1'b1;

    fork
      drive_stream(vfp, fp_box);
      drive_stream(vfc, fc_box);
      drive_np();
      drive_lc();
      drive_handshake(vlog, log_box, 1'b1);
      drive_handshake(vmsg, msg_box, 1'b0);
    join_none

    run_test(test_name);
    wait_sent();
    final_checks();
    $display("%0d TLPs sent and checked on TX (FP %0d, LP %0d, NP %0d, FC %0d, LC %0d), %0d cut",
             seen_count, next_seq[K_FP], next_seq[K_LP], next_seq[K_NP], next_seq[K_FC],
             next_seq[K_LC], cut_count);
    nk_report::finish();
    $finish;
  end

  if (X16_EN) begin : g_x16
    egq_wide_bench #(
        .LANES(LANES)
    ) u_bench (
        .clk(clk)
    );
  end

  task automatic init_port(virtual nk_qwr_if f, virtual nk_qwr_if c, virtual nk_qwr_if l,
                           virtual nk_qwr_if m, virtual nk_npwr_if n, virtual nk_lcwr_if q,
                           virtual nk_tag_if t);
    f.valid[0] = 1'b0;
    f.sop[0] = 1'b0;
    f.eop[0] = 1'b0;
    f.bad[0] = 1'b0;
    f.tracked[0] = 1'b0;
    f.data[0] = '0;
    f.dw_count[0] = '0;
    f.payload_dw[0] = '0;
    f.pfx[0] = '0;
    c.valid[0] = 1'b0;
    c.sop[0] = 1'b0;
    c.eop[0] = 1'b0;
    c.bad[0] = 1'b0;
    c.tracked[0] = 1'b0;
    c.data[0] = '0;
    c.dw_count[0] = '0;
    c.payload_dw[0] = '0;
    c.pfx[0] = '0;
    l.valid[0] = 1'b0;
    l.sop[0] = 1'b0;
    l.eop[0] = 1'b0;
    l.bad[0] = 1'b0;
    l.tracked[0] = 1'b0;
    l.data[0] = '0;
    l.dw_count[0] = '0;
    l.payload_dw[0] = '0;
    l.pfx[0] = '0;
    m.valid[0] = 1'b0;
    m.sop[0] = 1'b0;
    m.eop[0] = 1'b0;
    m.bad[0] = 1'b0;
    m.tracked[0] = 1'b0;
    m.data[0] = '0;
    m.dw_count[0] = '0;
    m.payload_dw[0] = '0;
    m.pfx[0] = '0;
    n.valid[0] = 1'b0;
    n.hdr[0] = '0;
    n.orig_req_id[0] = '0;
    n.orig_tag[0] = '0;
    n.pfx[0] = '0;
    q.valid = 1'b0;
    q.hdr = '0;
    q.data = '0;
    q.data_dw = '0;
    t.avail = 1'b0;
    t.tag = '0;
  endtask

  task automatic final_checks();
    if (p_hdr_cr != RX_P_HDR_CREDITS || p_data_cr != RX_P_DATA_CREDITS ||
        np_hdr_cr != RX_NP_HDR_CREDITS || cpl_hdr_cr != RX_CPL_HDR_CREDITS ||
        cpl_data_cr != RX_CPL_DATA_CREDITS)
      nk_report::error("tb", $sformatf(
                       "RX credits not all returned: P %0d/%0d NP %0d CPL %0d/%0d",
                       p_hdr_cr,
                       p_data_cr,
                       np_hdr_cr,
                       cpl_hdr_cr,
                       cpl_data_cr
                       ));
    if (got_p_data != exp_p_data || got_cpl_data != exp_cpl_data)
      nk_report::error(
          "tb", $sformatf(
          "data releases P %0d/%0d CPL %0d/%0d", got_p_data, exp_p_data, got_cpl_data, exp_cpl_data
          ));
    foreach (expected[id]) begin
      if (!first_sop_cycle.exists(id)) nk_report::error("tb", $sformatf("%h never reached TX", id));
    end
  endtask

endmodule

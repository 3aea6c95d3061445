// Unit testbench of the x16 egress queues with TX framing, one TX port at a time
module egq_wide_bench
  import nk_pkg::*;
  import egq_tb_pkg::*;
#(
    parameter int unsigned LANES = 2
) (
    input logic clk
);

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned GRANT_DELAY = 3;
  localparam int unsigned LATENCY_BUDGET = 3;

  // credits the bridge advertises, per port
  localparam int P_HDR = LANES * RX_P_HDR_CREDITS;
  localparam int P_DATA = LANES * RX_P_DATA_CREDITS;
  localparam int NP_HDR = LANES * RX_NP_HDR_CREDITS;
  localparam int CPL_HDR = LANES * RX_CPL_HDR_CREDITS;
  localparam int CPL_DATA = LANES * RX_CPL_DATA_CREDITS;

  logic rst_n;
  int unsigned cycle;
  string test_name;
  int unsigned side;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------- ports
  // Named apart from the 512-bit bench's interface arrays, because Verilator 5.052 aborts on
  // interface arrays of one name in a module and in a module placed inside it.
  nk_qwr_if #(.LANES(LANES)) fp_port[2] ();
  nk_qwr_if #(.LANES(LANES)) fc_port[2] ();
  nk_qwr_if #(.LANES(1)) log_port[2] ();
  nk_qwr_if #(.LANES(1)) msg_port[2] ();
  nk_npwr_if #(.LANES(LANES)) np_port[2] ();
  nk_lcwr_if lc_port[2] ();
  nk_tag_if tag_port[2] ();
  nk_tx_if #(.LANES(LANES)) tx_port[2] ();
  nk_refuse_if refuse_port[2] ();

  // bench side of the port under test; the other port stays idle
  logic [LANES-1:0] fp_valid;
  logic [LANES-1:0] fp_sop;
  logic [LANES-1:0] fp_eop;
  logic [LANES-1:0][DATA_W-1:0] fp_data;
  logic [LANES-1:0][DW_CNT_W-1:0] fp_dw_count;
  logic [LANES-1:0][10:0] fp_payload_dw;
  logic [LANES-1:0] fp_bad;
  logic [LANES-1:0] fp_tracked;
  pfx_t [LANES-1:0] fp_pfx;
  logic [LANES-1:0] fc_valid;
  logic [LANES-1:0] fc_sop;
  logic [LANES-1:0] fc_eop;
  logic [LANES-1:0][DATA_W-1:0] fc_data;
  logic [LANES-1:0][DW_CNT_W-1:0] fc_dw_count;
  logic [LANES-1:0][10:0] fc_payload_dw;
  logic [LANES-1:0] fc_bad;
  logic [LANES-1:0] np_valid;
  logic [LANES-1:0][HDR_W-1:0] np_hdr;
  logic [LANES-1:0][15:0] np_req_id;
  logic [LANES-1:0][PCIE_TAG_W-1:0] np_tag;
  pfx_t [LANES-1:0] np_pfx;
  logic log_valid;
  logic log_sop;
  logic log_eop;
  logic [DATA_W-1:0] log_data;
  logic [DW_CNT_W-1:0] log_dw_count;
  logic [10:0] log_payload_dw;
  logic msg_valid;
  logic [DATA_W-1:0] msg_data;
  logic [DW_CNT_W-1:0] msg_dw_count;
  logic [10:0] msg_payload_dw;
  logic lc_valid;
  logic [HDR_W-1:0] lc_hdr;
  logic [63:0] lc_data;
  logic [1:0] lc_data_dw;
  logic tag_avail;
  logic [TAG_W-1:0] tag_value;

  logic log_ready;
  logic msg_ready;
  logic lc_ready;
  logic tag_take;
  logic [HDR_W-1:0] tag_hdr;
  logic [15:0] tag_req_id;
  logic [PCIE_TAG_W-1:0] tag_orig;
  logic refuse_valid;
  logic [HDR_W-1:0] refuse_hdr;

  cr_rel_t cr_rel[2];
  logic [LANES-1:0] trk_fp_left[2];
  err_event_t [LANES-1:0] err[2];
  logic lp_drop_log[2];
  logic lp_drop_msg[2];
  logic link_up[2];
  logic contained[2];
  logic peer_contained[2];
  logic flush_busy[2];
  logic peer_flush_busy[2];
  logic [LANES-1:0] tx_valid[2];
  logic [LANES-1:0] tx_sop[2];
  logic [LANES-1:0] tx_eop[2];
  logic [LANES*DATA_W-1:0] tx_data[2];
  logic [LANES*DW_CNT_W-1:0] tx_dw_count[2];
  logic [LANES-1:0] tx_nullify[2];
  logic [LANES-1:0] tx_prefix_valid[2];
  logic [LANES*PFX_W-1:0] tx_prefix[2];
  logic [2:0][CR_HDR_W-1:0] grant_hdr;
  logic [2:0][CR_DATA_W-1:0] grant_data;
  logic [2:0] hdr_inf;
  logic [2:0] data_inf;

  for (genvar s = 0; s < 2; s++) begin : g_port
    logic here;

    assign here = side == s;

    assign fp_port[s].valid = here ? fp_valid : '0;
    assign fp_port[s].sop = fp_sop;
    assign fp_port[s].eop = fp_eop;
    assign fp_port[s].data = fp_data;
    assign fp_port[s].dw_count = fp_dw_count;
    assign fp_port[s].payload_dw = fp_payload_dw;
    assign fp_port[s].bad = fp_bad;
    assign fp_port[s].tracked = fp_tracked;
    assign fp_port[s].pfx = fp_pfx;
    assign fc_port[s].valid = here ? fc_valid : '0;
    assign fc_port[s].sop = fc_sop;
    assign fc_port[s].eop = fc_eop;
    assign fc_port[s].data = fc_data;
    assign fc_port[s].dw_count = fc_dw_count;
    assign fc_port[s].payload_dw = fc_payload_dw;
    assign fc_port[s].bad = fc_bad;
    assign fc_port[s].tracked = '0;
    assign fc_port[s].pfx = {LANES{pfx_t'('1)}};
    assign np_port[s].valid = here ? np_valid : '0;
    assign np_port[s].hdr = np_hdr;
    assign np_port[s].orig_req_id = np_req_id;
    assign np_port[s].orig_tag = np_tag;
    assign np_port[s].pfx = np_pfx;
    assign log_port[s].valid[0] = here && log_valid;
    assign log_port[s].sop[0] = log_sop;
    assign log_port[s].eop[0] = log_eop;
    assign log_port[s].data[0] = log_data;
    assign log_port[s].dw_count[0] = log_dw_count;
    assign log_port[s].payload_dw[0] = log_payload_dw;
    assign log_port[s].bad[0] = 1'b0;
    assign log_port[s].tracked[0] = 1'b0;
    assign log_port[s].pfx[0] = pfx_t'('1);
    assign msg_port[s].valid[0] = here && msg_valid;
    assign msg_port[s].sop[0] = 1'b1;
    assign msg_port[s].eop[0] = 1'b1;
    assign msg_port[s].data[0] = msg_data;
    assign msg_port[s].dw_count[0] = msg_dw_count;
    assign msg_port[s].payload_dw[0] = msg_payload_dw;
    assign msg_port[s].bad[0] = 1'b0;
    assign msg_port[s].tracked[0] = 1'b0;
    assign msg_port[s].pfx[0] = '0;
    assign lc_port[s].valid = here && lc_valid;
    assign lc_port[s].hdr = lc_hdr;
    assign lc_port[s].data = lc_data;
    assign lc_port[s].data_dw = lc_data_dw;
    assign tag_port[s].avail = here && tag_avail;
    assign tag_port[s].tag = tag_value;
    assign refuse_port[s].ready = 1'b1;

    nk_egress_q #(
        .SIDE  (s == 0 ? SIDE_H : SIDE_C),
        .LP_RAM(s == 0),
        .LANES (LANES)
    ) u_egq (
        .clk(clk),
        .rst_n(rst_n),
        .fp(fp_port[s]),
        .np(np_port[s]),
        .fc(fc_port[s]),
        .lp_log(log_port[s]),
        .lp_log_request(log_port[s].valid[0]),
        .lp_msg(msg_port[s]),
        .lc(lc_port[s]),
        .tag(tag_port[s]),
        .tx(tx_port[s]),
        .contained(contained[s]),
        .peer_contained(peer_contained[s]),
        .link_up(link_up[s]),
        .refuse(refuse_port[s]),
        .cr_rel(cr_rel[s]),
        .trk_fp_left(trk_fp_left[s]),
        .err(err[s]),
        .lp_drop_log(lp_drop_log[s]),
        .lp_drop_msg(lp_drop_msg[s]),
        .flush_busy(flush_busy[s]),
        .peer_flush_busy(peer_flush_busy[s])
    );

    nk_tx_frame #(
        .LANES(LANES)
    ) u_txf (
        .clk(clk),
        .rst_n(rst_n),
        .link_up(link_up[s]),
        .tx(tx_port[s]),
        .tx_valid(tx_valid[s]),
        .tx_sop(tx_sop[s]),
        .tx_eop(tx_eop[s]),
        .tx_data(tx_data[s]),
        .tx_dw_count(tx_dw_count[s]),
        .tx_nullify(tx_nullify[s]),
        .tx_prefix_valid(tx_prefix_valid[s]),
        .tx_prefix(tx_prefix[s]),
        .cr_p_hdr(here ? grant_hdr[0] : '0),
        .cr_p_data(here ? grant_data[0] : '0),
        .cr_np_hdr(here ? grant_hdr[1] : '0),
        .cr_np_data(here ? grant_data[1] : '0),
        .cr_cpl_hdr(here ? grant_hdr[2] : '0),
        .cr_cpl_data(here ? grant_data[2] : '0),
        .cr_p_hdr_inf(hdr_inf[0]),
        .cr_p_data_inf(data_inf[0]),
        .cr_np_hdr_inf(hdr_inf[1]),
        .cr_np_data_inf(data_inf[1]),
        .cr_cpl_hdr_inf(hdr_inf[2]),
        .cr_cpl_data_inf(data_inf[2])
    );
  end

  assign log_ready = side ? log_port[1].ready : log_port[0].ready;
  assign msg_ready = side ? msg_port[1].ready : msg_port[0].ready;
  assign lc_ready = side ? lc_port[1].ready : lc_port[0].ready;
  assign tag_take = side ? tag_port[1].take : tag_port[0].take;
  assign tag_hdr = side ? tag_port[1].hdr : tag_port[0].hdr;
  assign tag_req_id = side ? tag_port[1].orig_req_id : tag_port[0].orig_req_id;
  assign tag_orig = side ? tag_port[1].orig_tag : tag_port[0].orig_tag;
  assign refuse_valid = side ? refuse_port[1].valid : refuse_port[0].valid;
  assign refuse_hdr = side ? refuse_port[1].hdr : refuse_port[0].hdr;

  // halves that the queues start toward TX framing, on the pins in the next cycle
  logic [LANES-1:0] granted_sop;

  assign granted_sop = side ? tx_port[1].valid & tx_port[1].sop : tx_port[0].valid & tx_port[0].sop;

  // ---------------------------------------------------------------- expectations
  egq_tlp expected[int unsigned];
  egq_tlp order[KINDS][$];
  egq_tlp written_order[KINDS][$];
  int unsigned next_seq[KINDS];
  int unsigned sent_count;
  int unsigned seen_count;
  // the half an ingress TLP must start in, and the idle halves ahead of it, when a test asks
  int unsigned start_lane[int unsigned];
  int unsigned idle_before[int unsigned];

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

  // ---------------------------------------------------------------- ingress driver
  // FP, FC and NP share one ingress stream of halves, as they come from one RX port. A TLP
  // takes consecutive halves; between TLPs a half may stay idle.
  egq_tlp ingress[$];
  int unsigned idle_percent;
  egq_tlp stream_tlp;
  int unsigned stream_half;
  // the half each forwarded TLP arrived in, and the cycle of its last half
  int unsigned arrival_lane[int unsigned];
  int unsigned last_half_cycle[int unsigned];

  function automatic void clear_lane(int unsigned l);
    fp_valid[l] = 1'b0;
    fp_sop[l] = 1'b0;
    fp_eop[l] = 1'b0;
    fp_bad[l] = 1'b0;
    fp_tracked[l] = 1'b0;
    fp_pfx[l] = pfx_t'($urandom);
    fc_valid[l] = 1'b0;
    fc_sop[l] = 1'b0;
    fc_eop[l] = 1'b0;
    fc_bad[l] = 1'b0;
    np_valid[l] = 1'b0;
    np_pfx[l] = pfx_t'($urandom);
  endfunction

  function automatic int unsigned halves_of(egq_tlp tlp);
    return tlp.beats.size() + tlp.extra_beats.size();
  endfunction

  // halves past those the Length allows carry their own data and a full dword count
  function automatic void drive_half(int unsigned l, egq_tlp tlp, int unsigned k);
    bit last;
    logic [DATA_W-1:0] data;
    logic [DW_CNT_W-1:0] dw_count;
    last = (k == halves_of(tlp) - 1);
    data = (k < tlp.beats.size()) ? tlp.beats[k] : tlp.extra_beats[k-tlp.beats.size()];
    dw_count = (k < tlp.beats.size()) ? tlp.dw_counts[k] : DW_CNT_W'(BEAT_DW);
    case (tlp.kind)
      K_FP: begin
        fp_valid[l] = 1'b1;
        fp_sop[l] = (k == 0);
        fp_eop[l] = last;
        fp_data[l] = data;
        fp_dw_count[l] = dw_count;
        fp_payload_dw[l] = 11'(tlp.payload_dw);
        fp_bad[l] = last && tlp.bad;
        fp_tracked[l] = last && tlp.tracked;
        // later halves carry stray prefix state, which must not leave
        fp_pfx[l] = (k == 0) ? tlp.pfx : pfx_t'($urandom);
      end
      K_FC: begin
        fc_valid[l] = 1'b1;
        fc_sop[l] = (k == 0);
        fc_eop[l] = last;
        fc_data[l] = data;
        fc_dw_count[l] = dw_count;
        fc_payload_dw[l] = 11'(tlp.payload_dw);
        fc_bad[l] = last && tlp.bad;
      end
      default: begin
        np_valid[l] = 1'b1;
        np_hdr[l] = tlp.beats[0][HDR_W-1:0];
        np_req_id[l] = tlp.orig_req_id;
        np_tag[l] = tlp.orig_tag;
        np_pfx[l] = tlp.pfx;
      end
    endcase
  endfunction

  always @(negedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      clear_lane(l);
      if (rst_n !== 1'b1) continue;
      if (stream_tlp == null && ingress.size() > 0 && $urandom_range(99) >= idle_percent) begin
        egq_tlp head;
        head = ingress[0];
        if (idle_before.exists(head.id) && idle_before[head.id] > 0) begin
          idle_before[head.id]--;
        end else if ((!start_lane.exists(head.id) || start_lane[head.id] == l) &&
                     rx_credit_ok(head)) begin
          rx_credit_take(head);
          stream_tlp = ingress.pop_front();
          stream_half = 0;
        end
      end
      if (stream_tlp != null) begin
        drive_half(l, stream_tlp, stream_half);
        if (stream_half == 0) arrival_lane[stream_tlp.id] = l;
        last_half_cycle[stream_tlp.id] = cycle;
        stream_half++;
        if (stream_half == halves_of(stream_tlp)) stream_tlp = null;
      end
    end
  end

  // LP writers and LC, one TLP at a time through their handshakes
  egq_tlp log_queue[$];
  egq_tlp msg_queue[$];
  egq_tlp lc_queue[$];
  int unsigned log_gap_percent;

  task automatic drive_log();
    forever begin
      egq_tlp tlp;
      log_valid <= 1'b0;
      wait (log_queue.size() > 0);
      @(negedge clk);
      tlp = log_queue.pop_front();
      for (int unsigned k = 0; k < tlp.beats.size(); k++) begin
        while (k > 0 && $urandom_range(99) < log_gap_percent) begin
          log_valid <= 1'b0;
          @(negedge clk);
        end
        log_valid <= 1'b1;
        log_sop <= (k == 0);
        log_eop <= (k == tlp.beats.size() - 1);
        log_data <= tlp.beats[k];
        log_dw_count <= tlp.dw_counts[k];
        log_payload_dw <= 11'(tlp.payload_dw);
        @(posedge clk);
        while (!log_ready) @(posedge clk);
        @(negedge clk);
      end
    end
  endtask

  task automatic drive_msg();
    forever begin
      egq_tlp tlp;
      msg_valid <= 1'b0;
      wait (msg_queue.size() > 0);
      @(negedge clk);
      tlp = msg_queue.pop_front();
      msg_valid <= 1'b1;
      msg_data <= tlp.beats[0];
      msg_dw_count <= tlp.dw_counts[0];
      msg_payload_dw <= 11'(tlp.payload_dw);
      @(posedge clk);
      while (!msg_ready) @(posedge clk);
      @(negedge clk);
    end
  endtask

  task automatic drive_lc();
    forever begin
      egq_tlp tlp;
      lc_valid <= 1'b0;
      wait (lc_queue.size() > 0);
      @(negedge clk);
      tlp = lc_queue.pop_front();
      lc_valid <= 1'b1;
      lc_hdr <= tlp.beats[0][HDR_W-1:0];
      lc_data <= tlp.lc_data;
      lc_data_dw <= 2'(tlp.lc_data_dw);
      @(posedge clk);
      while (!lc_ready) @(posedge clk);
      @(negedge clk);
    end
  endtask

  task automatic send(egq_tlp tlp, int lane = -1);
    if (lane >= 0) start_lane[tlp.id] = lane;
    case (tlp.kind)
      K_FP, K_FC, K_NP: ingress.push_back(tlp);
      K_LC: lc_queue.push_back(tlp);
      default: begin
        if (tlp.beats.size() == 1 && (side == 1 || $urandom_range(1))) msg_queue.push_back(tlp);
        else log_queue.push_back(tlp);
      end
    endcase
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

  function automatic void give(int unsigned t, int unsigned hdr, int unsigned data);
    pend_hdr[t] += hdr;
    pend_data[t] += data;
  endfunction

  function automatic void give_all(int unsigned hdr, int unsigned data);
    for (int t = 0; t < 3; t++) give(t, hdr, data);
  endfunction

  always @(negedge clk) begin
    for (int t = 0; t < 3; t++) begin
      int h;
      int d;
      h = (pend_hdr[t] > 255) ? 255 : pend_hdr[t];
      d = (pend_data[t] > 4095) ? 4095 : pend_data[t];
      grant_hdr[t]  <= CR_HDR_W'(h);
      grant_data[t] <= CR_DATA_W'(d);
      pend_hdr[t] -= h;
      pend_data[t] -= d;
      delayed_hdr[0][t] += h;
      delayed_data[0][t] += d;
    end
  end

  // ---------------------------------------------------------------- write monitor
  // Each TLP records how many posted writes, LP writes and forwarded completions were written
  // ahead of it in ingress order. Within a beat the low half is ahead of the high half, and a
  // bridge-made entry is behind every write of its cycle.
  int unsigned fp_written;
  int unsigned lp_written;
  int unsigned fc_written;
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

  function automatic void stamp(egq_tlp tlp, int unsigned fp_ahead, int unsigned lp_ahead,
                                int unsigned fc_ahead);
    written_order[tlp.kind].push_back(tlp);
    tlp.write_cycle = cycle;
    tlp.fp_before = fp_ahead;
    tlp.lp_before = lp_ahead;
    tlp.fc_before = fc_ahead;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned fp_cycle;
      int unsigned fc_cycle;
      int unsigned lp_cycle;
      int unsigned fp_lane;
      egq_tlp tlp;
      fp_cycle = 0;
      fc_cycle = 0;
      lp_cycle = 0;
      for (int l = 0; l < LANES; l++) begin
        fp_cycle += fp_valid[l] && fp_sop[l];
        fc_cycle += fc_valid[l] && fc_sop[l];
      end
      if ((log_valid && log_ready && log_sop) || (msg_valid && msg_ready)) lp_cycle = 1;

      fp_lane = fp_written;
      for (int l = 0; l < LANES; l++) begin
        if (fp_valid[l] && fp_sop[l]) begin
          fp_lane++;
          tlp = lookup(fp_data[l], "fp write");
          if (tlp != null) stamp(tlp, fp_lane, lp_written + lp_cycle, fc_written + fc_cycle);
        end
        if (fc_valid[l] && fc_sop[l]) begin
          tlp = lookup(fc_data[l], "fc write");
          if (tlp != null) stamp(tlp, fp_lane, lp_written + lp_cycle, fc_written + fc_cycle);
        end
        if (np_valid[l]) begin
          tlp = lookup({384'b0, np_hdr[l]}, "np write");
          if (tlp != null) stamp(tlp, fp_lane, lp_written + lp_cycle, fc_written + fc_cycle);
        end
      end
      if (log_valid && log_ready) begin
        if (log_sop) begin
          log_open = lookup(log_data, "lp_log write");
          if (log_open != null)
            stamp(log_open, fp_written + fp_cycle, lp_written + lp_cycle, fc_written + fc_cycle);
        end
        if (log_eop && log_open != null) log_open.complete_cycle = cycle;
      end
      if (msg_valid && msg_ready) begin
        tlp = lookup(msg_data, "lp_msg write");
        if (tlp != null) begin
          stamp(tlp, fp_written + fp_cycle, lp_written + lp_cycle, fc_written + fc_cycle);
          tlp.complete_cycle = cycle;
        end
      end
      if (lc_valid && lc_ready) begin
        tlp = lookup({384'b0, lc_hdr}, "lc write");
        if (tlp != null)
          stamp(tlp, fp_written + fp_cycle, lp_written + lp_cycle, fc_written + fc_cycle);
      end
      fp_written += fp_cycle;
      fc_written += fc_cycle;
      lp_written += lp_cycle;
    end
  end

  // ---------------------------------------------------------------- tags
  logic [TAG_W-1:0] next_tag;
  bit tag_random;

  always @(negedge clk) begin
    tag_value <= next_tag;
    if (tag_random) tag_avail <= ($urandom_range(99) < 60);
  end

  always @(posedge clk) begin
    if (rst_n && tag_take) begin
      egq_tlp head;
      head = null;
      foreach (order[K_NP][i]) begin
        if (!order[K_NP][i].taken) begin
          head = order[K_NP][i];
          break;
        end
      end
      if (head == null) begin
        nk_report::error("tb", "tag taken with no read waiting");
      end else begin
        if (tag_hdr !== head.beats[0][HDR_W-1:0] || tag_req_id !== head.orig_req_id ||
            tag_orig !== head.orig_tag)
          nk_report::error("tb", $sformatf("tag take for %h carries other fields", head.id));
        head.given_tag = tag_value;
        head.taken = 1'b1;
      end
      next_tag = next_tag + 1'b1;
    end
  end

  // ---------------------------------------------------------------- TX pin monitor
  egq_tlp current;
  int unsigned half_index;
  int unsigned fp_seen;
  int unsigned lp_seen;
  int unsigned fc_seen;
  int unsigned first_sop_cycle[int unsigned];
  int unsigned first_sop_half[int unsigned];
  int unsigned two_start_beats;
  int unsigned high_to_low_cut;
  int unsigned start_beats;
  int unsigned pair_seen[KINDS][KINDS];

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

  // what the ordering rules allow at the start of a beat: a TLP may not follow a posted
  // write that starts in the low half of the same beat when its stamp waits for that write
  task automatic pin_sop(egq_tlp tlp, int unsigned h, int unsigned fp_beat, int unsigned lp_beat,
                         int unsigned fc_beat);
    int unsigned t;
    if (written_order[tlp.kind].size() == 0 || written_order[tlp.kind][0] != tlp)
      nk_report::error("tb", $sformatf("%h left out of its queue's order", tlp.id));
    else void'(written_order[tlp.kind].pop_front());
    if (tlp.write_cycle == 0 || tlp.write_cycle >= cycle)
      nk_report::error("tb", $sformatf("%h on TX before it was written", tlp.id));
    if (tlp.kind != K_FP && fp_beat < tlp.fp_before)
      nk_report::error("tb", $sformatf(
                       "%h started before the posted write %0d it waits for (%0d at beat start)",
                       tlp.id, tlp.fp_before, fp_beat));
    if ((tlp.kind == K_NP || tlp.kind == K_FC || tlp.kind == K_LC) && lp_beat < tlp.lp_before)
      nk_report::error("tb", $sformatf("%h passed an LP write", tlp.id));
    if (tlp.kind == K_LC && fc_beat < tlp.fc_before)
      nk_report::error("tb", $sformatf("%h passed a forwarded completion", tlp.id));
    if (tlp.kind == K_LP && (tlp.complete_cycle == 0 || tlp.complete_cycle >= cycle))
      nk_report::error("tb", $sformatf("LP %h sent before its last half was in", tlp.id));
    if (tlp.kind == K_NP && !tlp.taken)
      nk_report::error("tb", $sformatf("NP %h sent without a tag", tlp.id));

    t = kind_cr_type(tlp.kind);
    if (!hdr_inf[t]) begin
      if (avail_hdr[t] < 1)
        nk_report::error("tb", $sformatf("%h sent without a header credit", tlp.id));
      avail_hdr[t]--;
    end
    if (!data_inf[t]) begin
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
    first_sop_half[tlp.id] = h;

    // the hardest cut-through case: in the high half, out in the low half, granted (two
    // cycles before the pins) while its last half had not yet been written
    if ((tlp.kind == K_FP || tlp.kind == K_FC) && tlp.beats.size() > 1 && h == 0 &&
        arrival_lane.exists(tlp.id) && arrival_lane[tlp.id] == 1 &&
        last_half_cycle[tlp.id] >= cycle - 2)
      high_to_low_cut++;
  endtask

  task automatic pin_eop(egq_tlp tlp, int unsigned h);
    int unsigned t;
    t = kind_cr_type(tlp.kind);
    if (tx_nullify[side][h]) begin
      if (!hdr_inf[t]) delayed_hdr[1][t] += 1;
      if (!data_inf[t]) delayed_data[1][t] += tlp.cr_data();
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
    seen_count++;
  endtask

  // a TLP cut off by link down has left its queue, so its releases are still due
  int unsigned cut_count;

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
    int unsigned fp_beat;
    int unsigned lp_beat;
    int unsigned fc_beat;
    int unsigned starts;
    kind_e start_kind[2];
    if (cycle > 1 && (tx_prefix_valid[side] & ~(tx_valid[side] & tx_sop[side])) !== '0)
      nk_report::error("tb", "TX prefix valid off a first half");
    if (!rst_n) begin
      reset_cycles++;
      if (tx_valid[side] !== '0)
        nk_report::error("tb", $sformatf("TX half valid in reset, cycle %0d", cycle));
      if (tx_prefix_valid[side] !== '0)
        nk_report::error("tb", $sformatf("TX prefix valid in reset, cycle %0d", cycle));
    end
    if (rst_n && !link_up[side] && (tx_valid[side] !== '0 || tx_prefix_valid[side] !== '0))
      nk_report::error("tb", "TX half or prefix valid while the link is down");
    if (rst_n && !link_up[side] && current != null) cut_at_link_down();
    if (!(rst_n && link_up[side])) return;
    fp_beat = fp_seen;
    lp_beat = lp_seen;
    fc_beat = fc_seen;
    starts = 0;
    for (int h = 0; h < LANES; h++) begin
      logic [DATA_W-1:0] data;
      logic [DW_CNT_W-1:0] dw_count;
      data = tx_data[side][h*DATA_W+:DATA_W];
      dw_count = tx_dw_count[side][h*DW_CNT_W+:DW_CNT_W];
      if (!tx_valid[side][h]) begin
        if (current != null)
          nk_report::error("tb", $sformatf("idle half %0d inside %h on TX", h, current.id));
        if (tx_prefix_valid[side][h] !== 1'b0)
          nk_report::error("tb", $sformatf("prefix valid on idle half %0d", h));
        continue;
      end
      if (tx_sop[side][h]) begin
        if (current != null) nk_report::error("tb", "sop inside a TLP on TX");
        current = lookup(data, "TX");
        half_index = 0;
        if (current != null) begin
          start_kind[starts] = current.kind;
          starts++;
          pin_sop(current, h, fp_beat, lp_beat, fc_beat);
        end
      end else if (current == null) begin
        nk_report::error("tb", $sformatf("TX half %0d outside a TLP", h));
      end
      if (current != null) begin
        if (half_index >= current.beats.size()) begin
          nk_report::error("tb", $sformatf("%h has too many halves on TX", current.id));
        end else begin
          if (data !== current.expected_beat(half_index))
            nk_report::error("tb", $sformatf("%h half %0d data differs", current.id, half_index));
          if (dw_count !== current.dw_counts[half_index])
            nk_report::error("tb", $sformatf("%h half %0d dw_count %0d, expected %0d", current.id,
                                             half_index, dw_count, current.dw_counts[half_index]));
        end
        if (tx_eop[side][h] != (half_index == current.beats.size() - 1))
          nk_report::error("tb", $sformatf("%h eop on half %0d", current.id, half_index));
        if (tx_prefix_valid[side][h] !== (tx_sop[side][h] && current.pfx.present))
          nk_report::error("tb", $sformatf("%h prefix valid %0b on half %0d", current.id,
                                           tx_prefix_valid[side][h], half_index));
        else if (tx_prefix_valid[side][h] &&
                 tx_prefix[side][h*PFX_W+:PFX_W] !== pfx_dword(current.pfx))
          nk_report::error("tb", $sformatf("%h prefix differs", current.id));
        if (tx_nullify[side][h] !== (tx_eop[side][h] && current.bad))
          nk_report::error("tb", $sformatf("%h nullify %0b on half %0d", current.id,
                                           tx_nullify[side][h], half_index));
        half_index++;
        if (tx_eop[side][h]) begin
          pin_eop(current, h);
          current = null;
        end
      end
    end
    if (starts > 0) start_beats++;
    if (starts == 2) begin
      two_start_beats++;
      pair_seen[start_kind[0]][start_kind[1]]++;
    end
  endtask

  // releases, counted after the pins of the same cycle
  bit expect_drop_events;
  err_event_t drop_events[$];
  logic [HDR_W-1:0] refused_hdr[$];

  function automatic void count_releases();
    got_p_hdr += cr_rel[side].p_hdr;
    got_p_data += cr_rel[side].p_data;
    got_np_hdr += cr_rel[side].np_hdr;
    got_cpl_hdr += cr_rel[side].cpl_hdr;
    got_cpl_data += cr_rel[side].cpl_data;
    got_trk += $countones(trk_fp_left[side]);
    p_hdr_cr += cr_rel[side].p_hdr + $countones(trk_fp_left[side]);
    p_data_cr += cr_rel[side].p_data;
    np_hdr_cr += cr_rel[side].np_hdr;
    cpl_hdr_cr += cr_rel[side].cpl_hdr;
    cpl_data_cr += cr_rel[side].cpl_data;
    if (cr_rel[side].np_data != 0) nk_report::error("tb", "NP data credits released");
    for (int l = 0; l < LANES; l++) begin
      if (err[side][l].valid) begin
        if (expect_drop_events) drop_events.push_back(err[side][l]);
        else nk_report::error("tb", "unexpected error event");
      end
    end
    if (refuse_valid) refused_hdr.push_back(refuse_hdr);
  endfunction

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

  always @(posedge clk) begin
    watch_pins();
    if (rst_n) count_releases();
    credit_update();
  end

  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      $display("%0d: fp v%b s%b e%b id %h %h fc v%b s%b np v%b | pins v%b s%b e%b n%b id %h %h",
               cycle, fp_valid, fp_sop, fp_eop, fp_data[0][127:96], fp_data[1][127:96], fc_valid,
               fc_sop, np_valid, tx_valid[side], tx_sop[side], tx_eop[side], tx_nullify[side],
               tx_data[side][127:96], tx_data[side][DATA_W+96+:32]);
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
      nk_report::error("tb", $sformatf("%0d of %0d TLPs never left", sent_count - seen_count,
                                       sent_count));
    wait_cycles(8);
  endtask

  task automatic wait_written(egq_tlp tlp);
    while (tlp.write_cycle == 0) @(posedge clk);
  endtask

  function automatic void expect_latency(egq_tlp tlp, int unsigned latency);
    if (!first_sop_cycle.exists(tlp.id))
      nk_report::error("tb", $sformatf("%h not seen", tlp.id));
    else if (first_sop_cycle[tlp.id] - tlp.write_cycle != latency)
      nk_report::error("tb", $sformatf("%h took %0d cycles from its queue input to the pins",
                                       tlp.id, first_sop_cycle[tlp.id] - tlp.write_cycle));
  endfunction

  task automatic expect_before(egq_tlp first, egq_tlp second);
    if (!first_sop_cycle.exists(first.id))
      nk_report::error("tb", $sformatf("%h has not reached TX", first.id));
    else if (first_sop_cycle.exists(second.id) &&
             first_sop_cycle[first.id] >= first_sop_cycle[second.id])
      nk_report::error("tb", $sformatf("%h was expected on TX in a beat before %h", first.id,
                                       second.id));
  endtask

  task automatic expect_none_sent(string why, int unsigned baseline = 0);
    if (seen_count != baseline || current != null)
      nk_report::error("tb", $sformatf("a TLP left while %s", why));
  endtask

  // ---------------------------------------------------------------- tests
  `include "egq_wide_tests.svh"

  // ---------------------------------------------------------------- run
  initial run();

  task automatic run();
    if (!$value$plusargs("test=%s", test_name)) test_name = "latency";
    side = $test$plusargs("side=c") ? 1 : 0;
    for (int s = 0; s < 2; s++) begin
      link_up[s] = 1'b0;
      contained[s] = 1'b0;
      peer_contained[s] = 1'b0;
    end
    grant_hdr = '0;
    grant_data = '0;
    hdr_inf = '0;
    data_inf = '0;
    for (int l = 0; l < LANES; l++) clear_lane(l);
    log_valid = 1'b0;
    msg_valid = 1'b0;
    lc_valid = 1'b0;
    tag_avail = 1'b0;
    p_hdr_cr = P_HDR;
    p_data_cr = P_DATA;
    np_hdr_cr = NP_HDR;
    cpl_hdr_cr = CPL_HDR;
    cpl_data_cr = CPL_DATA;
    return_delay_max = 8;
    next_tag = '0;

    rst_n = 1'b0;
    wait_cycles(RESET_CYCLES);
    @(negedge clk);
    rst_n = 1'b1;
    link_up[side] = 1'b1;
    tag_avail <= 1'b1;

    fork
      drive_log();
      drive_msg();
      drive_lc();
    join_none

    run_test(test_name);
    wait_sent();
    final_checks();
    $display("%0d TLPs sent and checked on TX (FP %0d, LP %0d, NP %0d, FC %0d, LC %0d)",
             seen_count, next_seq[K_FP], next_seq[K_LP], next_seq[K_NP], next_seq[K_FC],
             next_seq[K_LC]);
    $display("%0d beats with two starts, %0d TLPs in the high half out in the low half while still arriving",
             two_start_beats, high_to_low_cut);
    nk_report::finish();
    $finish;
  endtask

  task automatic final_checks();
    if (p_hdr_cr != P_HDR || p_data_cr != P_DATA || np_hdr_cr != NP_HDR ||
        cpl_hdr_cr != CPL_HDR || cpl_data_cr != CPL_DATA)
      nk_report::error("tb", $sformatf("RX credits not all returned: P %0d/%0d NP %0d CPL %0d/%0d",
                                       p_hdr_cr, p_data_cr, np_hdr_cr, cpl_hdr_cr, cpl_data_cr));
    if (got_p_hdr != exp_p_hdr || got_trk != exp_trk || got_np_hdr != exp_np_hdr ||
        got_cpl_hdr != exp_cpl_hdr || got_p_data != exp_p_data || got_cpl_data != exp_cpl_data)
      nk_report::error("tb", $sformatf(
                       "releases P %0d/%0d+%0d/%0d tracked %0d/%0d NP %0d/%0d CPL %0d/%0d+%0d/%0d",
                       got_p_hdr, exp_p_hdr, got_p_data, exp_p_data, got_trk, exp_trk, got_np_hdr,
                       exp_np_hdr, got_cpl_hdr, exp_cpl_hdr, got_cpl_data, exp_cpl_data));
    foreach (expected[id]) begin
      if (!first_sop_cycle.exists(id)) nk_report::error("tb", $sformatf("%h never reached TX", id));
    end
  endtask

endmodule

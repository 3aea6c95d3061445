// Egress queue checks. With one lane: ordering against posted writes, grants only of heads that
// have credit and a place in TX, tag takes, the containment flush and the credit releases. With
// two lanes the same on both halves, from the read counts at the start of the beat, with starts
// only into free halves, each TLP's halves back to back and the start limits per queue.
module nk_egress_q_chk
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    parameter  int unsigned LANES = 1,
    localparam int unsigned CNT_W = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] fp_write_sop,
    input logic [LANES-1:0] fc_write_sop,
    input logic [LANES-1:0] np_write,
    input logic lc_write,
    input logic lp_write_sop,
    input logic lp_write_eop,
    input logic lp_log_valid,
    input logic lp_log_ready,
    input logic lp_log_request,
    input logic [NUM_QUEUES-1:0][CNT_W-1:0] start,
    input logic [NUM_QUEUES-1:0] drop_start,
    input logic dropping,
    input logic contained,
    input logic peer_contained,
    input logic [NUM_QUEUES-1:0][CNT_W-1:0] pop,
    input logic [NUM_QUEUES-1:0][LANES-1:0] head_valid,
    input beat_t [NUM_QUEUES-1:0][LANES-1:0] lane_head,
    input pfx_t [NUM_QUEUES-1:0][LANES-1:0] lane_head_pfx,
    input pfx_t [LANES-1:0] lane_tx_pfx,
    input err_event_t [LANES-1:0] lane_err,
    input logic [LANES-1:0] slot_start,
    input logic [LANES-1:0][NUM_QUEUES-1:0] slot_queue,
    input logic [LANES-1:0] slot_drop,
    input logic [LANES-1:0] half_used,
    input logic [LANES-1:0][NUM_QUEUES-1:0] half_queue,
    input logic [LANES-1:0] half_position,
    input logic [LANES-1:0] half_drop,
    input logic [LANES-1:0] tx_valid,
    input logic [LANES-1:0] tx_sop,
    input logic [LANES-1:0] tx_eop,
    input logic tag_take,
    input logic tag_avail,
    input logic lc_ready,
    input logic lc_valid,
    input logic refuse_valid,
    input logic refuse_ready,
    input cr_rel_t cr_rel,
    input logic [LANES-1:0] trk_fp_left
);

  // a log beat is offered only while requested, and stays requested until LP takes it
  a_lp_log_requested :
  assert property (@(posedge clk) disable iff (!rst_n) lp_log_valid |-> lp_log_request);

  a_lp_log_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lp_log_request && !(lp_log_valid && lp_log_ready) |=> lp_log_request);

  if (LANES == 1) begin : g_one_lane
    beat_t [NUM_QUEUES-1:0] head;
    pfx_t [NUM_QUEUES-1:0] head_pfx;
    pfx_t tx_pfx;
    err_event_t err;

    always_comb begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        head[q] = lane_head[q][0];
        head_pfx[q] = lane_head_pfx[q][0];
      end
      tx_pfx = lane_tx_pfx[0];
      err = lane_err[0];
    end

    // independent ordering reference: the posted TLPs each entry must not pass
    typedef struct {
      int fp;
      int lp;
      int fc;
    } ahead_t;

    ahead_t np_ahead[$];
    ahead_t fc_ahead[$];
    ahead_t lc_ahead[$];
    ahead_t lp_ahead[$];
    int fp_written;
    int lp_written;
    int fc_written;
    int fp_started;
    int lp_started;
    int fc_started;
    int lp_complete;
    logic np_order_ok;
    logic fc_order_ok;
    logic lc_order_ok;
    logic lp_order_ok;
    logic lp_whole;
    logic port_busy;

    function automatic logic passed(input ahead_t entry, input int fp_sent, input int lp_sent,
                                    input int fc_sent, input logic use_lp, input logic use_fc);
      return fp_sent >= entry.fp && (!use_lp || lp_sent >= entry.lp) &&
          (!use_fc || fc_sent >= entry.fc);
    endfunction

    always_comb begin
      np_order_ok = np_ahead.size() > 0 &&
          passed(np_ahead[0], fp_started, lp_started, fc_started, 1'b1, 1'b0);
      fc_order_ok = fc_ahead.size() > 0 &&
          passed(fc_ahead[0], fp_started, lp_started, fc_started, 1'b1, 1'b0);
      lc_order_ok = lc_ahead.size() > 0 &&
          passed(lc_ahead[0], fp_started, lp_started, fc_started, 1'b1, 1'b1);
      lp_order_ok = lp_ahead.size() > 0 &&
          passed(lp_ahead[0], fp_started, lp_started, fc_started, 1'b0, 1'b0);
      lp_whole = lp_complete > lp_started;
    end

    // an entry written in a cycle waits for the posted TLPs started in that cycle too
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        np_ahead.delete();
        fc_ahead.delete();
        lc_ahead.delete();
        lp_ahead.delete();
        fp_written  <= 0;
        lp_written  <= 0;
        fc_written  <= 0;
        fp_started  <= 0;
        lp_started  <= 0;
        fc_started  <= 0;
        lp_complete <= 0;
      end else begin
        ahead_t now;
        now.fp = fp_written + int'(fp_write_sop);
        now.lp = lp_written + int'(lp_write_sop);
        now.fc = fc_written + int'(fc_write_sop);
        if (np_write) np_ahead.push_back(now);
        if (fc_write_sop) fc_ahead.push_back(now);
        if (lc_write) lc_ahead.push_back(now);
        if (lp_write_sop) lp_ahead.push_back(now);
        if (start[Q_NP]) void'(np_ahead.pop_front());
        if (start[Q_FC]) void'(fc_ahead.pop_front());
        if (start[Q_LC]) void'(lc_ahead.pop_front());
        if (start[Q_LP]) void'(lp_ahead.pop_front());
        fp_written  <= now.fp;
        lp_written  <= now.lp;
        fc_written  <= now.fc;
        fp_started  <= fp_started + int'(start[Q_FP]);
        lp_started  <= lp_started + int'(start[Q_LP]);
        fc_started  <= fc_started + int'(start[Q_FC]);
        lp_complete <= lp_complete + int'(lp_write_eop);
      end
    end

    a_np_order :
    assert property (@(posedge clk) disable iff (!rst_n) start[Q_NP] && !drop_start[Q_NP] |-> np_order_ok)
    else $error("NP request passed an older posted write");

    a_fc_order :
    assert property (@(posedge clk) disable iff (!rst_n) start[Q_FC] && !drop_start[Q_FC] |-> fc_order_ok)
    else $error("forwarded completion passed an older posted write");

    a_lc_order :
    assert property (@(posedge clk) disable iff (!rst_n) start[Q_LC] && !drop_start[Q_LC] |-> lc_order_ok)
    else $error("local completion passed an older posted write or forwarded completion");

    a_lp_order :
    assert property (@(posedge clk) disable iff (!rst_n) start[Q_LP] && !drop_start[Q_LP] |-> lp_order_ok)
    else $error("LP write passed an older forwarded posted write");

    a_lp_whole :
    assert property (@(posedge clk) disable iff (!rst_n) start[Q_LP] |-> lp_whole)
    else $error("LP TLP granted before its last beat was in");

    // a granted LP TLP has its next beat at the head in every cycle until its last
    logic lp_open;

    always_ff @(posedge clk) begin
      if (!rst_n) lp_open <= 1'b0;
      else if (pop[Q_LP]) lp_open <= !head[Q_LP].eop;
    end

    a_lp_beats_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) lp_open |-> head_valid[Q_LP])
    else $error("LP TLP granted before its beats could reach TX in consecutive cycles");

    // queue bounds of the stamp tables
    a_np_bound :
    assert property (@(posedge clk) disable iff (!rst_n) np_ahead.size() <= NP_ENTRIES)
    else $error("NP holds more requests than its stamp table");

    a_fc_bound :
    assert property (@(posedge clk) disable iff (!rst_n) fc_ahead.size() <= FC_TLPS)
    else $error("FC holds more TLPs than its stamp table");

    a_lp_bound :
    assert property (@(posedge clk) disable iff (!rst_n) lp_ahead.size() <= LP_TLPS)
    else $error("LP holds more TLPs than its stamp table");

    a_lc_bound :
    assert property (@(posedge clk) disable iff (!rst_n) lc_ahead.size() <= LC_ENTRIES)
    else $error("LC overflow");

    a_lc_handshake :
    assert property (@(posedge clk) disable iff (!rst_n) lc_write |-> lc_valid && lc_ready)
    else $error("LC written without its handshake");

    // grants
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_busy <= 1'b0;
      end else begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (pop[q]) port_busy <= !head[q].eop;
        end
      end
    end

    a_one_grant :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start) && $onehot0(pop))
    else $error("more than one queue granted or popped");

    a_grant_when_free :
    assert property (@(posedge clk) disable iff (!rst_n) start != '0 |-> !port_busy)
    else $error("grant while a TLP holds the port");

    logic [NUM_QUEUES-1:0] head_sop;

    always_comb begin
      for (int q = 0; q < NUM_QUEUES; q++) head_sop[q] = head[q].sop;
    end

    a_grant_sop :
    assert property (@(posedge clk) disable iff (!rst_n) (start & ~(pop & head_sop)) == '0)
    else $error("grant of a head that is not a first beat");

    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) (pop & ~head_valid) == '0)
    else $error("pop of an empty queue");

    a_busy_continues :
    assert property (@(posedge clk) disable iff (!rst_n) port_busy |-> pop != '0 && start == '0)
    else $error("TLP in progress stalled or interrupted");

    a_tx_sop_per_grant :
    assert property (@(posedge clk) disable iff (!rst_n) tx_valid && tx_sop |-> $past(
        (start & ~drop_start) != '0
    ))
    else $error("sop on TX without a grant");

    a_tx_grant_sop :
    assert property (@(posedge clk) disable iff (!rst_n)
        (start & ~drop_start) != '0 |=> tx_valid && tx_sop)
    else $error("grant without its sop on TX");

    // no gap inside a TLP on TX
    logic tx_open;

    always_ff @(posedge clk) begin
      if (!rst_n) tx_open <= 1'b0;
      else if (tx_valid) tx_open <= !tx_eop;
    end

    a_tx_no_gap :
    assert property (@(posedge clk) disable iff (!rst_n) tx_open |-> tx_valid && !tx_sop)
    else $error("gap or new sop inside a TLP on TX");

    a_tx_sop_first :
    assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_open |-> tx_sop)
    else $error("TX beat outside a TLP");

    // prefixes: only on the first beat of a sent FP or NP TLP, as its head held it
    logic [NUM_QUEUES-1:0] sent_start;
    pfx_t granted_pfx;

    assign sent_start = start & ~drop_start;

    always_comb begin
      granted_pfx = '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (sent_start[q]) granted_pfx = head_pfx[q];
      end
      if (!granted_pfx.present) granted_pfx = '0;
    end

    a_tx_pfx_at_sop :
    assert property (@(posedge clk) disable iff (!rst_n) tx_pfx.present |-> tx_valid && tx_sop && $past(
        sent_start[Q_FP] || sent_start[Q_NP]
    ))
    else $error("prefix on TX off the first beat of a forwarded write or read");

    a_tx_pfx_clear :
    assert property (@(posedge clk) disable iff (!rst_n) !tx_pfx.present |-> tx_pfx == '0)
    else $error("prefix fields on TX without a prefix");

    a_tx_pfx_granted :
    assert property (@(posedge clk) disable iff (!rst_n) sent_start != '0 |=> tx_pfx == $past(
        granted_pfx
    ))
    else $error("granted TLP left with another prefix than its head held");

    // a flushed write or read is reported with the prefix it was to be sent with
    pfx_t dropped_pfx;

    assign dropped_pfx = drop_start[Q_NP] ? head_pfx[Q_NP] : head_pfx[Q_FP];

    a_err_pfx :
    assert property (@(posedge clk) disable iff (!rst_n)
        drop_start[Q_FP] || drop_start[Q_NP] |=> err.valid &&
        err.pfx_valid == $past(
        dropped_pfx.present
    ) && err.pfx == ($past(
        dropped_pfx.present
    ) ? pfx_dword(
        $past(dropped_pfx)
    ) : '0))
    else $error("containment report without the prefix of the flushed TLP");

    a_err_pfx_valid :
    assert property (@(posedge clk) disable iff (!rst_n) err.pfx_valid |-> err.valid)
    else $error("report prefix without a report");

    // tags
    a_tag_take :
    assert property (@(posedge clk) disable iff (!rst_n) tag_take |-> tag_avail)
    else $error("tag taken while none is offered");

    a_no_tag_for_drop :
    assert property (@(posedge clk) disable iff (!rst_n) drop_start[Q_NP] |-> !tag_take)
    else $error("a flushed read took a tag");

    // containment flush
    a_drop_not_sent :
    assert property (@(posedge clk) disable iff (!rst_n) dropping |=> !tx_valid)
    else $error("a flushed entry left on TX");

    a_no_grant_contained :
    assert property (@(posedge clk) disable iff (!rst_n)
        contained |-> (start & ~drop_start & ~NUM_QUEUES'((1 << Q_LC) | (1 << Q_LP))) == '0)
    else $error("a forwarded TLP was granted toward a contained side");

    a_no_read_of_contained_peer :
    assert property (@(posedge clk) disable iff (!rst_n)
        peer_contained && start[Q_NP] |-> drop_start[Q_NP] && !refuse_valid)
    else $error("a read of a contained peer was sent or answered");

    a_refuse_handshake :
    assert property (@(posedge clk) disable iff (!rst_n) refuse_valid |-> refuse_ready)
    else $error("a refused read was handed over without ready");

    // Every TLP that leaves a forwarded queue, sent or flushed, returns its header credit in
    // the next cycle, once. A reset of one cycle clears the return, so the cycle after a reset
    // is left out.
    a_fp_credit :
    assert property (@(posedge clk) disable iff (!rst_n) pop[Q_FP] && head[Q_FP].eop |=> !$past(
        rst_n
    ) || 32'(cr_rel.p_hdr) + 32'(trk_fp_left) == 1)
    else $error("posted credit not returned exactly once");

    a_fp_credit_cause :
    assert property (@(posedge clk) disable iff (!rst_n) cr_rel.p_hdr != '0 || trk_fp_left |-> $past(
        pop[Q_FP] && head[Q_FP].eop
    ))
    else $error("posted credit returned without a TLP leaving");

    a_np_credit :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || cr_rel.np_hdr == 2'($past(
        start[Q_NP]
    )))
    else $error("non-posted credit not returned exactly once");

    a_cpl_credit :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || cr_rel.cpl_hdr == 2'($past(
        pop[Q_FC] && head[Q_FC].eop
    )))
    else $error("completion credit not returned exactly once");

    /* verilator lint_off UNUSEDSIGNAL */
    /* slang lint_off unused-but-set-variable */
    logic unused_two;
    assign unused_two = (^slot_start) ^ (^slot_queue) ^ (^slot_drop) ^ (^half_used) ^
        (^half_queue) ^ (^half_position) ^ (^half_drop);
    /* slang lint_on unused-but-set-variable */
    /* verilator lint_on UNUSEDSIGNAL */

  end else begin : g_two_lanes
    beat_t [NUM_QUEUES-1:0][LANES-1:0] head;

    assign head = lane_head;

    function automatic int unsigned queue_of(input logic [NUM_QUEUES-1:0] onehot);
      int unsigned index;
      index = 0;
      for (int q = 0; q < NUM_QUEUES; q++) if (onehot[q]) index = q;
      return index;
    endfunction

    // independent ordering reference: the posted TLPs each entry must not pass
    typedef struct {
      int fp;
      int lp;
      int fc;
    } ahead_t;

    ahead_t np_ahead[$];
    ahead_t fc_ahead[$];
    ahead_t lc_ahead[$];
    ahead_t lp_ahead[$];
    int fp_written;
    int lp_written;
    int fc_written;
    int fp_started;
    int lp_started;
    int fc_started;

    function automatic logic passed(input ahead_t entry, input logic use_lp, input logic use_fc);
      return fp_started >= entry.fp && (!use_lp || lp_started >= entry.lp) &&
          (!use_fc || fc_started >= entry.fc);
    endfunction

    // Entries are stamped lane by lane, and the bridge's own after the whole beat. A start is
    // checked against what had started before the beat, so a TLP never follows the posted write
    // it waits for within one beat.
    logic [1:0] order_ok;

    always_comb begin
      for (int h = 0; h < 2; h++) begin
        int unsigned index;
        index = (h == 1 && slot_start[0] && slot_queue[0] == slot_queue[1]) ? 1 : 0;
        order_ok[h] = 1'b1;
        if (slot_start[h] && !slot_drop[h]) begin
          if (slot_queue[h][Q_NP])
            order_ok[h] = np_ahead.size() > index && passed(np_ahead[index], 1'b1, 1'b0);
          if (slot_queue[h][Q_FC])
            order_ok[h] = fc_ahead.size() > index && passed(fc_ahead[index], 1'b1, 1'b0);
          if (slot_queue[h][Q_LC])
            order_ok[h] = lc_ahead.size() > index && passed(lc_ahead[index], 1'b1, 1'b1);
          if (slot_queue[h][Q_LP])
            order_ok[h] = lp_ahead.size() > index && passed(lp_ahead[index], 1'b0, 1'b0);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        np_ahead.delete();
        fc_ahead.delete();
        lc_ahead.delete();
        lp_ahead.delete();
        fp_written <= 0;
        lp_written <= 0;
        fc_written <= 0;
        fp_started <= 0;
        lp_started <= 0;
        fc_started <= 0;
      end else begin
        ahead_t lane;
        ahead_t beat;
        beat.fp = fp_written + int'(fp_write_sop[0]) + int'(fp_write_sop[1]);
        beat.lp = lp_written + int'(lp_write_sop);
        beat.fc = fc_written + int'(fc_write_sop[0]) + int'(fc_write_sop[1]);
        lane = beat;
        for (int l = 0; l < 2; l++) begin
          lane.fp = fp_written + int'(fp_write_sop[0]) + ((l == 1) ? int'(fp_write_sop[1]) : 0);
          if (np_write[l]) np_ahead.push_back(lane);
          if (fc_write_sop[l]) fc_ahead.push_back(lane);
        end
        if (lc_write) lc_ahead.push_back(beat);
        if (lp_write_sop) lp_ahead.push_back(beat);
        for (int k = 0; k < int'(start[Q_NP]); k++) void'(np_ahead.pop_front());
        for (int k = 0; k < int'(start[Q_FC]); k++) void'(fc_ahead.pop_front());
        for (int k = 0; k < int'(start[Q_LC]); k++) void'(lc_ahead.pop_front());
        for (int k = 0; k < int'(start[Q_LP]); k++) void'(lp_ahead.pop_front());
        fp_written <= beat.fp;
        lp_written <= beat.lp;
        fc_written <= beat.fc;
        fp_started <= fp_started + int'(start[Q_FP]);
        lp_started <= lp_started + int'(start[Q_LP]);
        fc_started <= fc_started + int'(start[Q_FC]);
      end
    end

    for (genvar h = 0; h < 2; h++) begin : g_half
      a_order :
      assert property (@(posedge clk) disable iff (!rst_n) order_ok[h])
      else $error("a TLP started before a posted write it waits for (half %0d)", h);

      // a start only into a half that no TLP in progress holds, with its head present
      a_start_free :
      assert property (@(posedge clk) disable iff (!rst_n) slot_start[h] |-> half_used[h] &&
          half_queue[h] == slot_queue[h])
      else $error("start into a half that another TLP holds (half %0d)", h);

      a_half_present :
      assert property (@(posedge clk) disable iff (!rst_n) half_used[h] |-> $onehot(
          half_queue[h]
      ) && (head_valid[queue_of(
          half_queue[h]
      )][half_position[h]]))
      else $error("half sent from an empty queue head (half %0d)", h);

      a_start_sop :
      assert property (@(posedge clk) disable iff (!rst_n) half_used[h] |-> head[queue_of(
          half_queue[h]
      )][half_position[h]].sop == slot_start[h])
      else $error("start off a first half, or a first half without a start (half %0d)", h);
    end

    // the halves of one TLP follow each other without a gap, beat after beat
    logic arb_open;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        arb_open <= 1'b0;
      end else if (half_used[1]) begin
        arb_open <= !head[queue_of(half_queue[1])][half_position[1]].eop;
      end else if (half_used[0]) begin
        arb_open <= !head[queue_of(half_queue[0])][half_position[0]].eop;
      end
    end

    a_back_to_back :
    assert property (@(posedge clk) disable iff (!rst_n) arb_open |-> half_used[0] && !slot_start[0])
    else $error("TLP in progress stalled or interrupted");

    a_low_then_high :
    assert property (@(posedge clk) disable iff (!rst_n) half_used[0] && !head[queue_of(
        half_queue[0]
    )][half_position[0]].eop |-> half_used[1] && !slot_start[1] && half_queue[1] == half_queue[0])
    else $error("TLP left an idle high half before its end");

    a_tx_valid :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> tx_valid == $past(
        half_used & ~half_drop
    ))
    else $error("a dropped half was sent, or a used half was not");

    // start limits: two per beat, one for NP, LP and LC
    a_start_limits :
    assert property (@(posedge clk) disable iff (!rst_n)
        start[Q_NP] <= 2'd1 && start[Q_LP] <= 2'd1 && start[Q_LC] <= 2'd1)
    else $error("NP, LP or LC started twice in one beat");

    a_pop_limits :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(pop[Q_FP]) + 32'(pop[Q_LP]) + 32'(pop[Q_NP]) + 32'(pop[Q_FC]) +
        32'(pop[Q_LC]) == 32'(half_used[0]) + 32'(half_used[1]))
    else $error("halves popped differ from halves used");

    a_tag_take :
    assert property (@(posedge clk) disable iff (!rst_n) tag_take |-> tag_avail)
    else $error("tag taken while none is offered");

    // nothing forwarded is sent toward a contained side
    a_no_grant_contained :
    assert property (@(posedge clk) disable iff (!rst_n) contained |->
        !(slot_start[0] && !slot_drop[0] && (slot_queue[0] & NUM_QUEUES'(
        (1 << Q_FP) | (1 << Q_NP) | (1 << Q_FC))) != '0) &&
        !(slot_start[1] && !slot_drop[1] && (slot_queue[1] & NUM_QUEUES'(
        (1 << Q_FP) | (1 << Q_NP) | (1 << Q_FC))) != '0))
    else $error("a forwarded TLP was granted toward a contained side");

    a_no_read_of_contained_peer :
    assert property (@(posedge clk) disable iff (!rst_n) peer_contained |->
        !(slot_start[0] && slot_queue[0][Q_NP] && !slot_drop[0]) &&
        !(slot_start[1] && slot_queue[1][Q_NP] && !slot_drop[1]))
    else $error("a read of a contained peer was sent");

    // TX halves without a gap inside a TLP
    logic [2:0] tx_open;
    logic tx_open_q;

    always_comb begin
      tx_open[0] = tx_open_q;
      for (int h = 0; h < 2; h++) tx_open[h+1] = tx_valid[h] ? !tx_eop[h] : tx_open[h];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) tx_open_q <= 1'b0;
      else tx_open_q <= tx_open[2];
    end

    for (genvar h = 0; h < 2; h++) begin : g_tx
      a_tx_no_gap :
      assert property (@(posedge clk) disable iff (!rst_n) tx_open[h] |-> tx_valid[h] && !tx_sop[h])
      else $error("gap or new sop inside a TLP on TX (half %0d)", h);

      a_tx_sop_first :
      assert property (@(posedge clk) disable iff (!rst_n) tx_valid[h] && !tx_open[h] |-> tx_sop[h])
      else $error("TX half outside a TLP (half %0d)", h);
    end

    // every forwarded TLP that leaves returns its header credit in the next cycle, once
    logic [1:0] fp_left;
    logic [1:0] fc_left;

    always_comb begin
      for (int h = 0; h < 2; h++) begin
        fp_left[h] = half_used[h] && half_queue[h][Q_FP] && head[Q_FP][half_position[h]].eop;
        fc_left[h] = half_used[h] && half_queue[h][Q_FC] && head[Q_FC][half_position[h]].eop;
      end
    end

    a_fp_credit :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> 32'(cr_rel.p_hdr) + 32'($countones(
        trk_fp_left
    )) == $past(
        32'($countones(fp_left))
    ))
    else $error("posted credits not returned exactly once per TLP");

    a_np_credit :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> cr_rel.np_hdr == $past(
        2'(start[Q_NP])
    ))
    else $error("non-posted credit not returned exactly once");

    a_cpl_credit :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> 32'(cr_rel.cpl_hdr) == $past(
        32'($countones(fc_left))
    ))
    else $error("completion credit not returned exactly once");

  end

endmodule

bind nk_egress_q nk_egress_q_chk #(
    .LANES(LANES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fp_write_sop(fp.valid & fp.sop),
    .fc_write_sop(fc.valid & fc.sop),
    .np_write(np.valid),
    .lc_write(lc.valid && lc.ready),
    .lp_write_sop(lp_wr_sop),
    .lp_write_eop((lp_msg.valid[0] && lp_msg.ready) || (lp_log.valid[0] && lp_log.ready && lp_log.eop[0])),
    .lp_log_valid(lp_log.valid[0]),
    .lp_log_ready(lp_log.ready),
    .lp_log_request(lp_log_request),
    .start(start),
    .drop_start(drop_start),
    .dropping(dropping),
    .contained(contained),
    .peer_contained(peer_contained),
    .pop(pop),
    .head_valid(head_valid),
    .lane_head(head),
    .lane_head_pfx(head_pfx),
    .lane_tx_pfx(tx.pfx),
    .lane_err(err),
    .slot_start(slot_start),
    .slot_queue(slot_queue),
    .slot_drop(slot_drop),
    .half_used(half_used),
    .half_queue(half_queue),
    .half_position(half_position),
    .half_drop(u_arb.half_drop),
    .tx_valid(tx.valid),
    .tx_sop(tx.sop),
    .tx_eop(tx.eop),
    .tag_take(tag.take),
    .tag_avail(tag.avail),
    .lc_ready(lc.ready),
    .lc_valid(lc.valid),
    .refuse_valid(refuse.valid),
    .refuse_ready(refuse.ready),
    .cr_rel(cr_rel),
    .trk_fp_left(trk_fp_left)
);

// x16 egress queue checks on both halves: ordering against posted writes from the read counts
// at the start of the beat, starts only into free halves, each TLP's halves back to back,
// start limits per queue, tag takes, the containment flush and the credit releases
module nk_egress_wide_chk
  import nk_pkg::*;
  import nk_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] fp_write_sop,
    input logic [1:0] fc_write_sop,
    input logic [1:0] np_write,
    input logic lc_write,
    input logic lp_write_sop,
    input logic [1:0] slot_start,
    input logic [1:0][NUM_QUEUES-1:0] slot_queue,
    input logic [1:0] slot_drop,
    input logic [1:0] half_used,
    input logic [1:0][NUM_QUEUES-1:0] half_queue,
    input logic [1:0] half_position,
    input logic [1:0] half_drop,
    input logic [NUM_QUEUES-1:0][1:0] head_valid,
    input beat_t [NUM_QUEUES-1:0][1:0] head,
    input logic [NUM_QUEUES-1:0][1:0] start_count,
    input logic [NUM_QUEUES-1:0][1:0] pop_count,
    input logic contained,
    input logic peer_contained,
    input logic tag_take,
    input logic tag_avail,
    input logic [1:0] tx_valid,
    input logic [1:0] tx_sop,
    input logic [1:0] tx_eop,
    input cr_rel_t cr_rel,
    input logic [1:0] trk_fp_left
);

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
      for (int k = 0; k < int'(start_count[Q_NP]); k++) void'(np_ahead.pop_front());
      for (int k = 0; k < int'(start_count[Q_FC]); k++) void'(fc_ahead.pop_front());
      for (int k = 0; k < int'(start_count[Q_LC]); k++) void'(lc_ahead.pop_front());
      for (int k = 0; k < int'(start_count[Q_LP]); k++) void'(lp_ahead.pop_front());
      fp_written <= beat.fp;
      lp_written <= beat.lp;
      fc_written <= beat.fc;
      fp_started <= fp_started + int'(start_count[Q_FP]);
      lp_started <= lp_started + int'(start_count[Q_LP]);
      fc_started <= fc_started + int'(start_count[Q_FC]);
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
      start_count[Q_NP] <= 2'd1 && start_count[Q_LP] <= 2'd1 && start_count[Q_LC] <= 2'd1)
  else $error("NP, LP or LC started twice in one beat");

  a_pop_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(pop_count[Q_FP]) + 32'(pop_count[Q_LP]) + 32'(pop_count[Q_NP]) + 32'(pop_count[Q_FC]) +
      32'(pop_count[Q_LC]) == 32'(half_used[0]) + 32'(half_used[1]))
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
      2'(start_count[Q_NP])
  ))
  else $error("non-posted credit not returned exactly once");

  a_cpl_credit :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> 32'(cr_rel.cpl_hdr) == $past(
      32'($countones(fc_left))
  ))
  else $error("completion credit not returned exactly once");

endmodule

bind nk_egress_wide nk_egress_wide_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fp_write_sop(fp.valid & fp.sop),
    .fc_write_sop(fc.valid & fc.sop),
    .np_write(np.valid),
    .lc_write(lc.valid && lc.ready),
    .lp_write_sop(lp_wr_sop),
    .slot_start(slot_start),
    .slot_queue(slot_queue),
    .slot_drop(slot_drop),
    .half_used(half_used),
    .half_queue(half_queue),
    .half_position(half_position),
    .half_drop(u_arb.half_drop),
    .head_valid(head_valid),
    .head(head),
    .start_count(start_count),
    .pop_count(pop_count),
    .contained(contained),
    .peer_contained(peer_contained),
    .tag_take(tag.take),
    .tag_avail(tag.avail),
    .tx_valid(tx.valid),
    .tx_sop(tx.sop),
    .tx_eop(tx.eop),
    .cr_rel(cr_rel),
    .trk_fp_left(trk_fp_left)
);

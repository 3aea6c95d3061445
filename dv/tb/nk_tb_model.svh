// Transaction-level reference model of the bridge. It sees every TLP as it arrives on RX,
// keeps the registers, windows, tables and tag state, and tells the scoreboard what each
// TX port must carry.

typedef struct {
  bit [15:0] bdf;
  bit [2:0] max_payload;
  bit [2:0] max_read_req;
  bit bus_master_en;
  bit mem_space_en;
  bit [63:0] reg_bar_base;
  bit msix_en;
  bit msix_fn_mask;
  bit link_up;
} nk_cfg_t;

typedef struct {
  bit [63:0] base;
  bit [63:0] limit;
  bit [63:0] xlat;
  bit [31:0] ctrl;
} nk_window_t;

// one tag of a non-posted tracker, as the model mirrors it
class nk_tag_state;
  bit live;
  bit quarantined;
  longint alloc_edge;
  longint expire_edge;
  longint release_edge;
  nk_expect request;
  bit [15:0] fwd_req_id;
  int unsigned remaining;
  bit [6:0] next_lower;
  // quarantined without an answer because its requester entered containment
  longint quiet_edge = -1;
  // parts of the read that a hold may have let through the retirement or not, oldest first
  nk_expect late_parts[$];
  // a completion that ended the tag leaves it due up to this cycle
  longint due_until = -1;
  // a completion cut short by link down, and the arrival of its first beat
  nk_tlp cut_cpl;
  longint cut_edge = -1;
endclass

// A completion's effect on its tag, kept until its last beat has arrived, because link
// down in the middle of it leaves the tag as it was.
class nk_cpl_commit;
  nk_tlp cpl;
  side_e egress;
  int tag;
  int unsigned remaining;
  bit [6:0] next_lower;
  bit releases;
endclass

typedef struct {
  longint arrival;
  longint start;
} nk_commit_t;

// a posted write through a window, kept for a few beats for the x16 cover points
typedef struct {
  side_e side;
  int window;
  longint rx_time;
} nk_window_write_t;

// a tracker register read whose value a later decision may change
typedef struct {
  nk_tlp cpl;
  int dword;
  int unsigned guest;
  bit [15:0] field;
  longint applied;
} nk_trk_probe_t;

// an EPOCHS_CNT read whose answer bounds the LP entry of a drain that a containment met
typedef struct {
  int dword;
  longint applied;
  bit [31:0] uncounted;
  nk_epoch_log log;
} nk_epochs_watch_t;

typedef struct {
  side_e side;
  bit [15:0] offset;
  bit [31:0] value;
  bit [3:0] enables;
  longint release_edge;
} nk_held_write_t;

// where the first error log may have come from
typedef struct {
  err_type_e etype;
  side_e side;
  bit [31:0] hdr[4];
  bit hdr_known;
  bit pfx_valid;
  bit [31:0] pfx;
  longint at_cycle;
} nk_err_candidate_t;

class nk_model;


  // TRK_CTRL may be read late in a write's path, so writes that arrived up to this many
  // cycles before it changed may be recorded or not.
  localparam int TRACK_SWITCH_BAND = 12;

  nk_scoreboard sb;
  nk_trk_model trk;
  bit tracker_en;
  bit segment_en;

  nk_cfg_t cfg[2];

  // arrivals not yet fully processed, in arrival order
  nk_tlp inflight[$];

  // translation
  nk_window_t windows[2][NUM_WIN];
  nk_window_t shadow[2][NUM_WIN];
  bit [31:0] seg_lo[2][NUM_SEG];
  bit [31:0] seg_hi[2][NUM_SEG];
  bit [31:0] rid_entry[2][NUM_RID];
  bit [31:0] rid_valid[2];
  bit [31:0] xctrl[2];
  bit [31:0] pasid_src[2][NUM_PASID];
  bit [31:0] pasid_rid[2][NUM_PASID];
  bit [31:0] pasid_xlat[2][NUM_PASID];
  bit [31:0] pasid_valid[2];
  int unsigned xlat_version[2];
  longint xlat_change_edge[2];
  // A commit or table write applied in a cycle governs TLPs whose first beat reaches the RX
  // pins in that cycle or later. With a band set (+XLAT_BAND), TLPs up to that many cycles
  // after a change may use either state, for looking at a design that is off by a little.
  int unsigned translate_band;
  int unsigned commit_band;
  int unsigned change_band[2];

  // Window commits. A CTRL write applied in W starts its commit in S = W, or in S + 5 of the
  // commit it was held behind, and WSTATUS reads 1 from W + 1 to S + 4. Writes to the
  // window in that span wait in held_writes and reach the shadow in S + 5, in arrival order.
  nk_commit_t commits[2][NUM_WIN][$];
  nk_held_write_t held_writes[$];
  nk_trk_probe_t trk_probes[$];
  nk_epochs_watch_t epochs_watch[int unsigned][$];
  longint host_ctrl_edge[2][NUM_WIN];
  side_e write_from;

  // counters and trackers
  bit [31:0] counters[2][NUM_CNT];
  bit [31:0] npt_prescale[2];
  bit [31:0] npt_limit[2];
  bit [31:0] npt_late[2];
  bit [31:0] npt_unexpected[2];
  bit [31:0] npt_timeouts[2];
  nk_tag_state tags[2][NUM_TAGS];


  // errors
  bit [31:0] err_status;
  bit [31:0] err_mask;
  bit first_valid;
  nk_err_candidate_t first_candidates[$];
  longint first_edge;
  int unsigned first_band = 16;
  bit [31:0] err_count[NUM_ERR_TYPES];
  bit contained[2];
  bit contain_on_fatal[2];

  // containment: entry edge, a software exit that waits for the flush, and the edge from
  // which the exit may have been taken
  localparam int CONTAIN_MIN_CYCLES = 15;
  localparam int SETTLE_MARGIN = 32;
  // Tags taken in the two cycles before the entry are live at the bridge but not yet seen
  // on TX, so they are added to the count of live tags that the exit waits for.
  localparam int TAKEN_UNSEEN = 2;
  longint contain_edge[2];
  // tags the exit waits for and the flushed beats before the entry
  int unsigned exit_tags[2];
  longint flushed_base[2];
  bit exit_pending[2];
  longint exit_write_edge[2];
  longint exit_ready[2];
  // expiries held back for the local request unit while the side is contained
  longint contain_held[2];
  // tracker registers and reports that move while tags are retired one per cycle
  longint tags_settle[2];
  longint timeout_settle;
  longint contained_drop_settle;
  bit late_uncertain[2];
  bit timeouts_uncertain[2];
  typedef struct {
    side_e side;
    int dword;
    int bit_index;
  } nk_exit_probe_t;
  nk_exit_probe_t exit_probes[int unsigned][$];
  nk_exit_probe_t probes_now[$];
  // Bridge-made writes that a containment flush drops, per side: LOG_DROP and MSIX_DROP.
  // A count is compared only once the model knows what waited in LP at the entry.
  localparam int DRAIN_SETTLED = 1500;
  localparam int MSIX_SETTLED = 16;
  localparam int LP_SLOTS_H = 32;
  localparam int LP_MESSAGES_C = 4;
  bit [31:0] cdrop[2][2];
  bit cdrop_open[2][2];
  longint cdrop_settle[2];

  // edges of unmasked reports per side and severity, for the pulse count
  longint report_edges[2][4][$];
  bit [2:0] mismatch_seen;

  // doorbells, scratchpads, MSI-X
  bit [31:0] db_status[2];
  bit [31:0] ring_now[2];
  bit [31:0] clear_now[2];
  bit [3:0] write_enables;
  bit [31:0] db_mask[2];
  bit [31:0] spad[2][NUM_SPAD];
  bit [31:0] msix_addr_lo[2][NUM_VEC];
  bit [31:0] msix_addr_hi[2][NUM_VEC];
  bit [31:0] msix_data[2][NUM_VEC];
  bit [31:0] msix_vctrl[2][NUM_VEC];
  bit [31:0] src_vec[2][IRQ_SOURCES];
  bit [31:0] db_vec[2][NUM_DOORBELL];

  longint edge_now;
  longint reset_edge;

  function new(bit tracker_en, bit segment_en);
    this.tracker_en = tracker_en;
    this.segment_en = segment_en;
    if ($value$plusargs("XLAT_BAND=%d", translate_band)) commit_band = translate_band;
    trk = new(tracker_en);
    foreach (tags[side, tag]) tags[side][tag] = new();
    reset(0);
  endfunction

  // global reset: every register to its reset value
  function void reset(longint release_edge);
    nk_window_t zero_window;
    inflight.delete();
    link_events.delete();
    uncommitted.delete();
    held_writes.delete();
    trk_probes.delete();
    epochs_watch.delete();
    zero_window.base  = 0;
    zero_window.limit = 64'hFFF;
    zero_window.xlat  = 0;
    zero_window.ctrl  = 0;
    for (int side = 0; side < 2; side++) begin
      for (int w = 0; w < NUM_WIN; w++) begin
        windows[side][w] = zero_window;
        shadow[side][w]  = zero_window;
        commits[side][w].delete();
        host_ctrl_edge[side][w] = -1;
      end
      for (int i = 0; i < NUM_SEG; i++) begin
        seg_lo[side][i] = 0;
        seg_hi[side][i] = 0;
      end
      for (int i = 0; i < NUM_RID; i++) rid_entry[side][i] = 0;
      rid_valid[side] = 0;
      xctrl[side] = 0;
      for (int i = 0; i < NUM_PASID; i++) begin
        pasid_src[side][i]  = 0;
        pasid_rid[side][i]  = 0;
        pasid_xlat[side][i] = 0;
      end
      pasid_valid[side] = 0;
      xlat_version[side]++;
      xlat_change_edge[side] = -100;
      for (int i = 0; i < NUM_CNT; i++) counters[side][i] = 0;
      npt_prescale[side] = 53300;
      tick_base[side] = release_edge - 1;
      npt_limit[side] = 100;
      npt_late[side] = 0;
      npt_unexpected[side] = 0;
      npt_timeouts[side] = 0;
      for (int tag = 0; tag < NUM_TAGS; tag++) tags[side][tag] = new();
      earliest[side] = -1;
      expiry_pick[side] = new();
      picks_may_lag[side] = 0;
      release_pointer[side] = NUM_TAGS - 1;
      contained[side] = 0;
      contain_on_fatal[side] = 0;
      contain_edge[side] = -1;
      exit_pending[side] = 0;
      exit_ready[side] = -1;
      contain_held[side] = 0;
      writes_due[side] = 0;
      wrote_last[side] = 0;
      tags_settle[side] = -1;
      late_uncertain[side] = 0;
      timeouts_uncertain[side] = 0;
      db_status[side] = 0;
      db_mask[side] = 0;
      for (int i = 0; i < NUM_SPAD; i++) spad[side][i] = 0;
      for (int v = 0; v < NUM_VEC; v++) begin
        msix_addr_lo[side][v] = 0;
        msix_addr_hi[side][v] = 0;
        msix_data[side][v] = 0;
        msix_vctrl[side][v] = 1;
      end
      for (int s = 0; s < IRQ_SOURCES; s++) src_vec[side][s] = s;
      for (int i = 0; i < NUM_DOORBELL; i++) db_vec[side][i] = i;
      for (int k = 0; k < 4; k++) report_edges[side][k].delete();
      for (int k = 0; k < 2; k++) begin
        cdrop[side][k] = 0;
        cdrop_open[side][k] = 0;
      end
      cdrop_settle[side] = -1;
    end
    err_status = 0;
    err_mask = 0;
    first_valid = 0;
    first_candidates.delete();
    for (int t = 0; t < NUM_ERR_TYPES; t++) begin
      err_count[t] = 0;
      err_uncertain[t] = 0;
      err_start_edge[t] = -1;
      err_set_edge[t] = -1;
      err_clear_edge[t] = -1;
    end
    pulses_open[SIDE_H] = 0;
    pulses_open[SIDE_C] = 0;
    first_uncertain = 0;
    counters_uncertain = 0;
    mismatch_seen = 0;
    timeout_settle = -1;
    contained_drop_settle = -1;
    exit_probes.delete();
    overrun_raised.delete();
    pool_open = 0;
    trk.reset(release_edge);
    reset_edge = release_edge;
    check_cfg(release_edge);
  endfunction

  // Link changes, applied in the cycle the bridge first sees them
  typedef struct {
    side_e side;
    bit up;
    longint at_cycle;
  } nk_link_event_t;
  nk_link_event_t link_events[$];

  function void link_event(side_e side, bit up, longint at_cycle);
    nk_link_event_t change;
    change.side = side;
    change.up = up;
    change.at_cycle = at_cycle;
    link_events.push_back(change);
  endfunction

  function void apply_link_events(longint at_cycle);
    while (link_events.size() != 0 && link_events[0].at_cycle <= at_cycle) begin
      nk_link_event_t change = link_events.pop_front();
      if (change.up) begin
        cfg[change.side].link_up = 1;
        check_cfg(at_cycle);
      end else link_down(change.side, at_cycle);
    end
  endfunction

  // Link down of one side: its RX and TX credit state go, and the side is contained.
  function void link_down(side_e side, longint at_cycle);
    bit [31:0] none[4];
    nk_report::debug("model", $sformatf("link of %s down at %0d", side_name(side), at_cycle));
    edge_now = at_cycle;
    cfg[side].link_up = 0;
    log_error(ERR_LINK_DOWN, side, none, 1, at_cycle);
    enter_containment(side, null, 1);
    check_cfg(at_cycle);
  endfunction

  // Entry flushes what waits toward the side, retires the tags of reads toward it and
  // quarantines the tags of its own reads. A new entry cancels a waiting exit.
  function void enter_containment(side_e side, nk_tlp cause, bit by_link = 0);
    side_e peer = other_side(side);
    int unsigned retired;
    if (contained[side]) begin
      exit_pending[side] = 0;
      return;
    end
    nk_report::debug("model", $sformatf("%s contained at %0d", side_name(side), edge_now));
    contained[side] = 1;
    contain_edge[side] = edge_now;
    contain_held[side] = 0;
    exit_pending[side] = 0;
    exit_tags[side] = live_tags(SIDE_H);
    if (live_tags(SIDE_C) > exit_tags[side]) exit_tags[side] = live_tags(SIDE_C);
    exit_tags[side] += TAKEN_UNSEEN;
    flushed_base[side] = sb.flushed_beats[side];
    predict_bridge_drops(side);
    sb.contain_flush(side, edge_now, by_link);
    irq_trigger(side, IRQ_CONTAIN, edge_now, cause);
    if (side == SIDE_H) trk_declare_overflow();

    plan_retirement(side);
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (tags[side][tag].live) begin
        retire(side, tag, edge_now);
        sb.coverage.sample_contain(nk_coverage::CONTAIN_TAG_RETIRED, side, by_link);
        retired++;
      end
      if (tags[peer][tag].live && tags[peer][tag].request.src.rx_side == side) begin
        quarantine_quietly(peer, tag);
        sb.coverage.sample_contain(nk_coverage::CONTAIN_TAG_QUARANTINED, side, by_link);
      end
    end
    tags_settle[side] = edge_now + NUM_TAGS + SETTLE_MARGIN;
    tags_settle[peer] = edge_now + NUM_TAGS + SETTLE_MARGIN;
    if (retired != 0) timeout_settle = edge_now + retired + SETTLE_MARGIN;
  endfunction

  // Containment takes effect in C, the cycle after the entry, and the tags toward the side
  // are due from C. The last completion of a tag that arrived in cycle t before the entry
  // keeps the tag live up to t + 5, so it is late when the retirement reaches the tag in or
  // before t + 5. We step the round-robin pick through C + 1 to C + 3 with nothing held back:
  // a race whose tag is picked in time is late, every other one is forwarded. A hold only
  // makes a retirement later, so the late ones are decided in C + 3, once the queued answers
  // of the requester that could have held it are known.
  typedef struct {
    side_e egress;
    int tag;
    longint arrival;
    longint effect;
    longint retire_at;
  } nk_race_t;
  nk_race_t races[$];
  // a beat on the requester's TX port this close before C may leave LC without room
  localparam int RACE_QUIET = 8;

  function void plan_retirement(side_e side);
    longint effect = edge_now + 1;
    longint arrival[NUM_TAGS];
    bit due_set[NUM_TAGS];
    int candidate = -1;
    int pointer = expiry_pick[side].pointer;
    int last = -1;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      nk_tag_state state = tags[side][tag];
      arrival[tag] = -1;
      due_set[tag] = state.live;
      if (!state.live && !state.quarantined && state.request != null &&
          state.release_edge >= edge_now - LATE_WINDOW) begin
        nk_expect last_cpl = last_forwarded_cpl(side, tag);
        if (last_cpl == null) continue;
        if (last_cpl.src.eop_time != last_cpl.src.rx_time) begin
          // a multi-beat completion keeps its tag from being due until its last beat
          retire_may_catch(side, tag, edge_now);
          continue;
        end
        arrival[tag] = state.release_edge;
        due_set[tag] = state.release_edge + LATE_WINDOW >= effect;
      end
    end

    // the pick made in cycle c - 1 expires in c if the tag is still due in c
    for (longint c = effect + 1; c <= effect + NUM_TAGS + 1; c++) begin
      int pick = -1;
      for (int step = 1; step <= NUM_TAGS; step++) begin
        int tag = (pointer + step) % NUM_TAGS;
        if (tag == candidate || !due_set[tag]) continue;
        if (arrival[tag] >= 0 && arrival[tag] + LATE_WINDOW < c - 1) continue;
        pick = tag;
        break;
      end
      if (pick < 0) break;
      pointer = pick;
      candidate = pick;
      last = pick;
      if (arrival[pick] < 0) partial_late(side, pick, c);
      if (tags[side][pick].cut_edge >= 0 && tags[side][pick].cut_edge + LATE_WINDOW >= c)
        cut_late(side, pick);
      if (arrival[pick] >= 0 && arrival[pick] + LATE_WINDOW >= c) begin
        nk_race_t race;
        race.egress = side;
        race.tag = pick;
        race.arrival = arrival[pick];
        race.effect = effect;
        race.retire_at = c;
        races.push_back(race);
      end
      due_set[pick] = 0;
    end
    if (last >= 0) expiry_pick[side].pointer = last;
    expiry_pick[side].cand_valid = 0;
    foreach (arrival[tag])
    if (arrival[tag] >= 0)
      nk_report::debug("model", $sformatf(
                       "completion for tag %0d of %s TX from %0d races the containment: %s",
                       tag, side_name(side), arrival[tag],
                       (races.size() != 0 && races[$].tag == tag && races[$].egress == side) ?
                       "late" : "forwarded"));
  endfunction

  // Forwarded parts of the read on a tag, whole and not yet sent, whose first beat is close
  // enough to a pick in cycle c to be late, oldest first. Every part after a late one is late
  // too, because it arrived later.
  function void racing_parts(side_e egress, int tag, longint c, output nk_expect parts[$]);
    nk_tlp request = tags[egress][tag].request.src;
    parts.delete();
    foreach (sb.forwarded[request.rx_side][2][i]) begin
      nk_expect entry = sb.forwarded[request.rx_side][2][i];
      if (entry.exp.req_id != request.req_id || entry.exp.tag != request.tag) continue;
      if (entry.src.aborted || entry.src.eop_time < 0 || entry.src.eop_time > edge_now) continue;
      if (entry.src.rx_time + LATE_WINDOW >= c) parts.push_back(entry);
    end
  endfunction

  function void drop_parts(side_e requester, nk_expect parts[$]);
    foreach (parts[p])
    foreach (sb.forwarded[requester][2][i])
    if (sb.forwarded[requester][2][i] == parts[p]) begin
      sb.forwarded[requester][2].delete(i);
      break;
    end
  endfunction

  static function int unsigned owed(bit [11:0] byte_count);
    return (byte_count == 0) ? 4096 : byte_count;
  endfunction

  // Parts of a split read that arrived just before the entry and are reached by the
  // retirement in time are late: they must not leave, and the CA covers their bytes too.
  // Where a hold may have let some through, every outcome is taken. The CA then tells which
  // came, by its byte count, and the reports and counts stay open.
  function void partial_late(side_e egress, int tag, longint c);
    nk_tag_state state = tags[egress][tag];
    side_e requester = state.request.src.rx_side;
    nk_tx_monitor port = sb.monitor[requester];
    nk_expect parts[$];
    racing_parts(egress, tag, c, parts);
    if (parts.size() == 0) return;
    if (sb.local_request_waiting(requester, edge_now) ||
        port != null && port.beat_edge >= edge_now + 1 - RACE_QUIET && !port.beat_of_abort) begin
      nk_report::debug("model", $sformatf("%0d parts of the read on tag %0d may be late",
                                          parts.size(), tag));
      foreach (parts[i]) parts[i].may_vanish = 1;
      state.late_parts = parts;
      open_race_reports(egress);
      return;
    end
    drop_parts(requester, parts);
    nk_report::debug("model", $sformatf("%0d parts of the read on tag %0d are late",
                                        parts.size(), tag));
    state.remaining = owed(parts[0].exp.byte_count);
    state.next_lower = parts[0].exp.lower_addr;
    open_race_reports(egress);
  endfunction

  // A completion cut short by the link drop that contains its completer was counted as
  // forwarded at its first beat. When the retirement reaches its tag within five cycles of
  // that beat it was late instead. Where a hold may have delayed the retirement, the reports
  // and counts stay open.
  function void cut_late(side_e egress, int tag);
    nk_tag_state state = tags[egress][tag];
    side_e requester = state.request.src.rx_side;
    nk_tx_monitor port = sb.monitor[requester];
    state.cut_edge = -1;
    if (sb.local_request_waiting(requester, edge_now) ||
        port != null && port.beat_edge >= edge_now + 1 - RACE_QUIET && !port.beat_of_abort) begin
      open_race_reports(egress);
      return;
    end
    nk_report::debug("model", $sformatf("completion cut on tag %0d is late", tag));
    counters[egress][CNT_FWD_CPL]--;
    late_completion(state.cut_cpl, egress);
  endfunction

  function nk_expect last_forwarded_cpl(side_e egress, int tag);
    nk_tlp request = tags[egress][tag].request.src;
    nk_expect last;
    foreach (sb.forwarded[request.rx_side][2][i])
    if (sb.forwarded[request.rx_side][2][i].exp.req_id == request.req_id &&
        sb.forwarded[request.rx_side][2][i].exp.tag == request.tag)
      last = sb.forwarded[request.rx_side][2][i];
    return last;
  endfunction

  // Races found late at the entry, decided in the retirement's cycle: late unless a queued
  // answer of the requester or a recent beat on its TX port could have held the retirement
  // back, and then either.
  function void decide_races(longint at_cycle);
    for (int i = races.size() - 1; i >= 0; i--) begin
      nk_race_t race = races[i];
      side_e requester;
      nk_tx_monitor port;
      if (at_cycle < race.retire_at) continue;
      races.delete(i);
      if (tags[race.egress][race.tag].request == null) continue;
      requester = tags[race.egress][race.tag].request.src.rx_side;
      port = sb.monitor[requester];
      if (sb.local_request_waiting(requester, race.retire_at) ||
          port != null && port.beat_edge >= race.effect - RACE_QUIET && !port.beat_of_abort)
        retire_may_catch(race.egress, race.tag, race.retire_at);
      else
        retire_late(race.egress, race.tag, race.retire_at);
    end
  endfunction

  // The completion of a race lost to the retirement is late: it is dropped, and the read is
  // answered with CA for the bytes it carried. The reports and counts it moves are left open.
  function void retire_late(side_e egress, int tag, longint retire_at);
    nk_tlp request = tags[egress][tag].request.src;
    nk_outstanding open = sb.find_outstanding(request);
    nk_expect last = last_forwarded_cpl(egress, tag);
    nk_expect parts[$];
    nk_tlp answer;
    if (open == null || last == null) return;
    racing_parts(egress, tag, retire_at, parts);
    if (parts.size() == 0) parts.push_back(last);
    drop_parts(request.rx_side, parts);
    answer = make_local_cpl(request, CPL_CA, 0);
    answer.byte_count = parts[0].exp.byte_count;
    answer.lower_addr = parts[0].exp.lower_addr;
    open.local_answer = new(EXP_LOCAL_CPL, request.rx_side, request, answer);
    open.local_answer.expiry_edge = retire_at;
    open.timeout_allowed = 1;
    request.model_expiry = retire_at;
    tags[egress][tag].quarantined = npt_limit[egress][7:0] != 0;
    tags[egress][tag].expire_edge = limit_edge(egress, retire_at);
    note_deadline(egress, tags[egress][tag].expire_edge);
    open_race_reports(egress);
  endfunction

  // The retirement of a tag whose last completion arrived just before the containment may
  // find that completion late. The read is then answered with CA for the bytes the completion
  // carried, and the completion is dropped, or nullified if it had started on TX. Both
  // outcomes are taken, with the reports and counts they move left open.
  function void retire_may_catch(side_e egress, int tag, longint retire_at);
    nk_tlp request = tags[egress][tag].request.src;
    side_e requester = request.rx_side;
    nk_outstanding open = sb.find_outstanding(request);
    nk_expect last = last_forwarded_cpl(egress, tag);
    nk_expect parts[$];
    nk_tlp answer;
    if (open == null || last == null) return;
    racing_parts(egress, tag, retire_at, parts);
    if (parts.size() == 0) parts.push_back(last);
    foreach (parts[i]) parts[i].may_vanish = 1;
    answer = make_local_cpl(request, CPL_CA, 0);
    answer.byte_count = parts[0].exp.byte_count;
    answer.lower_addr = parts[0].exp.lower_addr;
    open.local_answer = new(EXP_LOCAL_CPL, requester, request, answer);
    open.local_answer.late_parts = parts;
    open.local_answer.expiry_edge = retire_at;
    open.timeout_allowed = 1;
    open_race_reports(egress);
  endfunction

  function void open_race_reports(side_e egress);
    late_uncertain[egress] = 1;
    timeouts_uncertain[egress] = 1;
    err_uncertain[ERR_CPL_LATE] = 1;
    err_uncertain[ERR_CPL_TIMEOUT] = 1;
    counters_uncertain = 1;
    if (!first_valid) first_uncertain = 1;
    for (int s = 0; s < 2; s++) begin
      pulses_open[s] = 1;
      sb.optional_trigger(side_e'(s), src_vec[s][IRQ_ERROR][4:0]);
    end
  endfunction

  // What the flush of a side drops from LP: the messages chosen for its vectors and, on the
  // host, the log writes of an epoch that drains. A message of a vector that could send is in
  // LP some cycles after its trigger, and a drain long past its cut has written everything
  // into LP while H TX lacked credit. Anything less settled leaves the count open.
  function void predict_bridge_drops(side_e side);
    int unsigned messages;
    int unsigned log_writes;
    nk_tx_monitor port = sb.monitor[side];
    // With posted credit, or a TLP on the pins, a message may still leave within the start
    // band, so what waits in LP is known only on a port that is stalled and quiet.
    bit stalled = port != null && !port.inf_hdr[CR_P] &&
        port.granted_hdr[CR_P] <= port.charged_hdr[CR_P] && port.beat_edge < edge_now - 4;
    cdrop_settle[side] = edge_now + MSIX_SETTLED;
    for (int vector = 0; vector < NUM_VEC; vector++) begin
      longint changed = sb.mask_from[side][vector];
      if (sb.unmask_from[side][vector] > changed) changed = sb.unmask_from[side][vector];
      if (sb.block_from[side] > changed) changed = sb.block_from[side];
      if (sb.unblock_from[side] > changed) changed = sb.unblock_from[side];
      if (sb.triggers[side][vector].size() == 0) continue;
      if (sb.triggers[side][vector].size() > 1 || sb.triggers[side][vector][0].maybe_covered ||
          sb.triggers[side][vector][0].at_cycle > edge_now - MSIX_SETTLED ||
          changed >= sb.triggers[side][vector][0].at_cycle)
        cdrop_open[side][CDROP_MSIX] = 1;
      else if (!vector_masked(side, vector)) messages++;
    end
    if (side == SIDE_H && trk.built) begin
      foreach (trk.guests[g]) begin
        nk_trk_model own = trk.guests[g];
        foreach (own.logs[number]) begin
          nk_epoch_log log = own.logs[number];
          int unsigned writes;
          int unsigned slots;
          if (!log.closed || log.completed) continue;
          if (!stalled || log.cut_edge > edge_now - DRAIN_SETTLED || log.seen_crec ||
              !own.log_writes(log, size_code_bytes(cfg[SIDE_H].max_payload), writes, slots)) begin
            cdrop_open[side][CDROP_LOG] = 1;
            cdrop_open[side][CDROP_MSIX] = 1;
            continue;
          end
          log_writes += writes - log.writes_seen;
          if (!vector_masked(SIDE_H, src_vec[SIDE_H][epoch_source(g)][4:0])) messages++;
          nk_report::debug("model", $sformatf(
                           "log writes of guest %0d epoch %0d dropped by the flush", g, log.number));
          log.lost_in_flush = 1;
          log.completed = 1;
          own.records_open = 1;
          own.producer = (own.producer + slots) & (own.ring_size - 1);
          own.overflow_pending[log.number%2] = 0;
        end
      end
    end
    if (messages + log_writes > ((side == SIDE_H) ? LP_SLOTS_H : LP_MESSAGES_C) ||
        messages != 0 && !stalled) begin
      cdrop_open[side][CDROP_LOG] = 1;
      cdrop_open[side][CDROP_MSIX] = 1;
    end
    cdrop[side][CDROP_LOG] += log_writes;
    cdrop[side][CDROP_MSIX] += messages;
  endfunction

  // a live tag of a read that a contained side made: no answer, no report
  function void quarantine_quietly(side_e egress, int tag);
    release_tag(egress, tag, 1);
    tags[egress][tag].quiet_edge = edge_now;
    sb.ledger.quarantine(egress, tag, quarantine_end_bound(egress, edge_now),
                         "requester contained");
  endfunction

  // A flushed forwarded write, refused read or dropped read of a contained side, reported
  // on the side it came from. The report comes as the flush reaches the TLP, so the count
  // is left open for a while.
  function void contained_flush_report(nk_tlp tlp, longint entry_edge, nk_tlp form = null);
    bit [31:0] dw[4];
    tlp.header_dwords(dw);
    counters_uncertain = 1;
    // The egress queue holds the forwarded form, so the logged header may be either form.
    // The prefix logged is the one it was to be sent with.
    if (form == null) form = tlp;
    log_error(ERR_CONTAINED_DROP, tlp.rx_side, dw, 0, entry_edge, 1, form.pfx_valid, form.pfx);
    if (contained_drop_settle < edge_now + NUM_TAGS + SETTLE_MARGIN)
      contained_drop_settle = edge_now + NUM_TAGS + SETTLE_MARGIN;
    contained_drop_settle += tlp.beats();
  endfunction

  // A containment report that may or may not come: the count, the pulses and the first-error
  // log of the side are left open. withdraw takes out the pulse of a report just logged.
  function void open_contained_report(side_e side, bit withdraw);
    err_uncertain[ERR_CONTAINED_DROP] = 1;
    pulses_open[side] = 1;
    if (!first_valid) first_uncertain = 1;
    if (withdraw && !err_mask[ERR_CONTAINED_DROP] && report_edges[side][SEV_COR].size() != 0)
      void'(report_edges[side][SEV_COR].pop_back());
    sb.optional_trigger(side, src_vec[side][IRQ_ERROR][4:0]);
  endfunction

  // A software exit is taken once the side has been contained long enough and its flush is
  // done. The model knows the earliest edge; after it, a read of the bit that sees 0 takes
  // the exit. The latest edge is the specification's max(W + 1, C + 16, R + 3), with the
  // containment in effect from C, one cycle after the entry, the write of 0 applied in W and
  // the last tag retired in R = C + n + h + 2 at the latest. Every expiry that may have been
  // held back since the entry counts in h, and every flushed beat adds a cycle for the rest
  // of the flush and for the drops of queued reads, which take the arbiter's turns.
  function void contain_exits(longint at_cycle);
    for (int side = 0; side < 2; side++) begin
      if (!exit_pending[side]) continue;
      if (exit_ready[side] < 0 && exit_may_go(side_e'(side), at_cycle)) begin
        exit_ready[side] = at_cycle;
        nk_report::debug("model", $sformatf(
                         "%s may leave containment from %0d", side_name(side_e'(side)), at_cycle));
      end
      if (exit_ready[side] >= 0 && at_cycle >= exit_deadline(side_e'(side)))
        leave_containment(side_e'(side));
    end
  endfunction

  function bit exit_may_go(side_e side, longint at_cycle);
    return at_cycle >= contain_edge[side] + CONTAIN_MIN_CYCLES &&
        at_cycle >= exit_write_edge[side] && sb.flush_pending_edge[side] < 0 &&
        live_tags(SIDE_H) == 0 && live_tags(SIDE_C) == 0;
  endfunction

  function longint exit_deadline(side_e side);
    longint effect = contain_edge[side] + 1;
    longint deadline = exit_write_edge[side] + 1;
    if (effect + CONTAIN_MIN_CYCLES + 1 > deadline) deadline = effect + CONTAIN_MIN_CYCLES + 1;
    if (effect + exit_tags[side] + contain_held[side] + 5 > deadline)
      deadline = effect + exit_tags[side] + contain_held[side] + 5;
    return deadline + sb.flushed_beats[side] - flushed_base[side];
  endfunction

  function void leave_containment(side_e side);
    nk_report::debug("model", $sformatf("%s leaves containment at %0d", side_name(side), edge_now));
    contained[side] = 0;
    exit_pending[side] = 0;
    exit_ready[side] = -1;
  endfunction

  // An EPOCHS_CNT read while a host containment has met the guest's drain. The answer
  // counts the epoch or not, and so bounds E: a read applied in N that counts it has
  // E <= N - 2, and one that does not has E >= N - 1.
  function void watch_epochs_read(nk_trk_probe_t probe);
    nk_epochs_watch_t watch;
    watch.log = trk.guests[probe.guest].contained_drain();
    if (watch.log == null) return;
    watch.dword = probe.dword;
    watch.applied = probe.applied;
    watch.uncounted = trk.guests[probe.guest].epochs_count;
    epochs_watch[probe.cpl.id].push_back(watch);
  endfunction

  function void epochs_read_seen(int unsigned id, nk_tlp seen);
    foreach (epochs_watch[id][i]) begin
      nk_epochs_watch_t watch = epochs_watch[id][i];
      nk_epoch_log log = watch.log;
      bit [31:0] value;
      if (4 * watch.dword + 4 > seen.payload.size()) continue;
      for (int b = 0; b < 4; b++) value[8*b+:8] = seen.payload[4*watch.dword+b];
      if (value == watch.uncounted) begin
        if (log.entry_lowest < watch.applied - 1) log.entry_lowest = watch.applied - 1;
      end else if (value == watch.uncounted + 1) begin
        if (log.entry_highest < 0 || log.entry_highest > watch.applied - 2)
          log.entry_highest = watch.applied - 2;
      end else begin
        nk_report::error("tracker", $sformatf(
                         "EPOCHS_CNT of guest %0d applied in %0d reads %0d, expected %0d or %0d",
                         log.guest, watch.applied, value, watch.uncounted, watch.uncounted + 1));
        continue;
      end
      if (log.seen_crec) sb.revisit_contained_drain(log);
    end
    epochs_watch.delete(id);
  endfunction

  // a read of CONTAIN or STATUS whose contained bit was open: a 0 seen takes the exit
  function void register_read_seen(int unsigned id, nk_tlp seen);
    if (epochs_watch.exists(id)) epochs_read_seen(id, seen);
    if (!exit_probes.exists(id)) return;
    for (int i = 0; i < exit_probes[id].size(); i++) begin
      nk_exit_probe_t probe = exit_probes[id][i];
      int unsigned byte_index = 4 * probe.dword + probe.bit_index / 8;
      if (byte_index >= seen.payload.size()) continue;
      if (!seen.payload[byte_index][probe.bit_index%8] && exit_pending[probe.side])
        leave_containment(probe.side);
    end
    exit_probes.delete(id);
  endfunction

  // contained bit of a side as a register read sees it
  function bit contained_bit(side_e side, int bit_index, inout bit [31:0] known);
    if (exit_pending[side]) begin
      sb.coverage.sample_contain(nk_coverage::CONTAIN_EXIT_HELD, side, !cfg[side].link_up);
      // In the x16 build a read can follow the exit's write in the cycle it is applied.
      if (exit_ready[side] >= 0 && edge_now >= exit_ready[side] ||
          nk_build::lanes > 1 && exit_write_edge[side] == edge_now &&
          exit_may_go(side, edge_now)) begin
        nk_exit_probe_t probe;
        known[bit_index] = 0;
        probe.side = side;
        probe.bit_index = bit_index;
        probes_now.push_back(probe);
      end
    end
    return contained[side];
  endfunction

  function bit [2:0] mismatch_bits();
    bit both_up = cfg[SIDE_H].link_up && cfg[SIDE_C].link_up;
    return {
      both_up && size_code_bytes(
          cfg[SIDE_H].max_read_req
      ) != size_code_bytes(
          cfg[SIDE_C].max_read_req
      ),
      both_up && size_code_bytes(
          cfg[SIDE_H].max_payload
      ) != size_code_bytes(
          cfg[SIDE_C].max_payload
      ),
      1'b0
    };
  endfunction

  // at_cycle is the cycle whose edge first samples the new value
  function void set_cfg(side_e side, nk_cfg_t value, longint at_cycle);
    cfg[side] = value;
    sb.msix_function_changed(side, value.msix_fn_mask || !value.msix_en, at_cycle + 2);
    check_cfg(at_cycle);
  endfunction

  function void check_cfg(longint at_cycle);
    bit [2:0] now_bits = mismatch_bits();
    edge_now = at_cycle;
    if ((now_bits[1] && !mismatch_seen[1]) || (now_bits[2] && !mismatch_seen[2])) begin
      bit [31:0] none[4];
      log_error(ERR_CFG_MISMATCH, SIDE_H, none, 1, at_cycle);
    end
    mismatch_seen = now_bits;
  endfunction

  // ---------------------------------------------------------------------------------------
  // arrivals and the cycle-by-cycle order of decisions

  function void arrive(nk_tlp tlp);
    inflight.push_back(tlp);
  endfunction

  // Work of the cycle that ends at this edge: register accesses and cuts, then the decisions
  // on TLPs whose first beat is on the RX pins in it, because a register write applied in a
  // cycle governs those. Then timeouts.
  // x16 build: a containment entered by the low half of a beat is not seen by its high half
  bit beat_contained[2];
  int beat_side;

  function bit contained_at_decode(side_e side);
    return (nk_build::lanes > 1) ? beat_contained[side] : contained[side];
  endfunction

  function void advance(longint at_cycle);
    edge_now = at_cycle;
    beat_side = -1;
    apply_link_events(at_cycle);
    register_cycle(at_cycle);
    if (trk.compare_fires(at_cycle)) begin
      fire_cuts(trk.timer_guests, at_cycle, 1);
      trk.after_compare_cut();
    end
    // A TLP arriving now is decoded in the next cycle, so a cut that fires in this cycle or
    // earlier puts it in the new epoch, and one that fires in the next cycle does not. Every
    // guest's epoch and own enable are taken here, and the write uses its guest's.
    foreach (inflight[i]) begin
      if (inflight[i].rx_time != at_cycle) continue;
      if (inflight[i].rx_side != beat_side) begin
        beat_side = inflight[i].rx_side;
        beat_contained = contained;
      end
      if (inflight[i].rx_side == SIDE_C) begin
        inflight[i].epoch = trk.epoch;
        foreach (trk.guests[g]) inflight[i].guest_epoch[g] = trk.guests[g].epoch;
      end
      decide(inflight[i]);
    end
    while (inflight.size() != 0 && inflight[0].rx_time + 7 <= at_cycle) void'(inflight.pop_front());
    settle_completions();
    expire_tags(at_cycle);
    pace_timeout_writes(at_cycle);
    hold_for_full_lc(at_cycle);
    contain_exits(at_cycle);
    decide_races(at_cycle);
  endfunction

  // Cuts of a set of guests in one cycle. Each draining guest of the set is refused on its
  // own, and the cut-overrun interrupt is raised once if any of them sets its cut overrun.
  function void fire_cuts(bit [MAX_GUESTS-1:0] set, longint at_cycle, bit from_timer,
                          bit by_enable = 0);
    bit raised;
    bit [MAX_GUESTS-1:0] taken;
    int unsigned discarded;
    if (!trk.built) return;
    foreach (trk.guests[g]) begin
      nk_trk_model own = trk.guests[g];
      bit overrun_before = own.cut_overrun;
      if (!set[g] || g >= TRK_GUESTS) continue;
      if (beat_cut[g]) begin
        own.refuse(at_cycle, by_enable);
        if (!overrun_before) raised = 1;
        continue;
      end
      if (own.last_cut_edge == at_cycle) continue;
      if (g == 0) sb.coverage.sample_cut(own.draining(), from_timer);
      sb.coverage.sample_guest_cut(g, own.draining(), $countones(set) > 1, from_timer,
                                   by_enable);
      if (own.cut(at_cycle)) begin
        taken[g] = 1;
        sb.cut_taken(g, own.epoch - 1, at_cycle);
      end else if (!overrun_before && own.last_cut_edge == at_cycle && !own.last_cut_taken)
        raised = 1;
    end
    if (raised) raise_overrun(at_cycle);
    if (taken != 0) begin
      cut_taken_edge = at_cycle;
      if (tracked_pair_edge == at_cycle - 1) sb.coverage.sample_cut_gap(1);
    end
    if (taken == 0 || trk.parked.size() == 0) return;
    trk.map.now = at_cycle;
    trk.settle_parked(taken, discarded);
    if (discarded != 0) sb.coverage.sample_guest_event(nk_coverage::GUEST_PARKED_DISCARD);
  endfunction

  // x16 build: the last beat with a tracked write in the low half, and in both halves, and the
  // last cycle in which a cut was taken. A beat is decided after the cuts of its first cycle.
  longint tracked_low_edge = -1;
  longint tracked_pair_edge = -1;
  longint cut_taken_edge = -1;

  function void note_tracked_half(nk_tlp tlp);
    if (nk_build::lanes == 1) return;
    if (tlp.rx_half == 0) begin
      tracked_low_edge = tlp.rx_time;
      return;
    end
    if (tracked_low_edge != tlp.rx_time) return;
    tracked_pair_edge = tlp.rx_time;
    if (cut_taken_edge == tlp.rx_time) sb.coverage.sample_cut_gap(0);
  endfunction

  // a register cut of guest 0 in the cycle that ends now
  function bit fire_cut(longint at_cycle);
    fire_cuts(1, at_cycle, 0);
    return trk.last_cut_edge == at_cycle && trk.last_cut_taken;
  endfunction

  // An own-enable clear cuts its guest in the same cycle and is refused while the guest
  // drains. A set takes effect at the next TLP boundary and is no cut.
  function void set_guest_enables(bit [MAX_GUESTS-1:0] value);
    bit raised;
    bit [MAX_GUESTS-1:0] clearing;
    foreach (trk.guests[g]) begin
      nk_trk_model own = trk.guests[g];
      if (g >= TRK_GUESTS) continue;
      if (value[g]) begin
        own.own_enable = 1;
        continue;
      end
      if (!own.own_enable) continue;
      if (beat_cut[g]) begin
        if (!own.cut_overrun) raised = 1;
        own.refuse(edge_now, 1);
        sb.coverage.sample_guest_event(nk_coverage::GUEST_ENABLE_REFUSED);
        continue;
      end
      // a cut of the guest in this cycle already: the clear is that cut
      if (own.last_cut_edge == edge_now) begin
        if (own.last_cut_taken) own.own_enable = 0;
        continue;
      end
      if (own.draining()) begin
        own.last_cut_edge = edge_now;
        own.last_cut_taken = 0;
        if (!own.cut_overrun) raised = 1;
        own.refuse(edge_now, 1);
        sb.coverage.sample_guest_event(nk_coverage::GUEST_ENABLE_REFUSED);
        continue;
      end
      own.own_enable = 0;
      clearing[g] = 1;
    end
    if (raised) raise_overrun(edge_now);
    fire_cuts(clearing, edge_now, 0, 1);
  endfunction

  function bit [MAX_GUESTS-1:0] guest_enables();
    bit [MAX_GUESTS-1:0] value;
    foreach (trk.guests[g]) value[g] = trk.guests[g].own_enable;
    return value;
  endfunction

  // End of a drain
  //
  // The drain ends in cycle E + 1, E being the cycle in which the completion record entered
  // LP, and the record is on H TX in E + 3 at the earliest. The model sees only the TX
  // cycle T, so a cut refused in T - 1 or T was in fact taken. A cut in T - 2 or earlier
  // stays refused, which is exact when the record waited for nothing in LP.
  function void drain_ended(int unsigned g, longint tx_edge);
    nk_trk_model own = trk.guests[g];
    int unsigned discarded;
    longint taken_at = -1;
    // A record that waited in LP entered it in E, somewhere after its epoch's cut, and the
    // ports do not show when. The first refused cut after E + 1 opened the next epoch.
    longint earliest = tx_edge - 1;
    foreach (own.logs[number])
      if (own.logs[number].seen_crec && own.logs[number].crec_time == tx_edge)
        earliest = own.logs[number].cut_edge + 2;
    for (int i = 0; i < own.refused_edges.size(); i++) begin
      longint at_cycle = own.refused_edges[i];
      bit by_clear = own.refused_clears[i];
      // A refusal after the one found taken stands, and it sets the cut overrun that the
      // taken one no longer set, raising the interrupt there instead.
      if (taken_at >= 0 && at_cycle > taken_at && !own.cut_overrun) begin
        own.cut_overrun = 1;
        overrun_reads_from(g, at_cycle);
        raise_overrun(at_cycle);
      end
      if (at_cycle < tx_edge - 1 || own.draining()) continue;
      taken_at = at_cycle;
      own.cut_overrun = own.refused_overrun_before[i];
      correct_trk_reads(g, at_cycle, own.cut_overrun, by_clear);
      own.refused_cuts--;
      if (by_clear) own.own_enable = 0;
      if (!own.cut_overrun) withdraw_overrun(at_cycle);
      own.close_epoch(at_cycle);
      if (earliest < at_cycle) own.logs[own.epoch-1].cut_earliest = earliest;
      sb.cut_taken(g, own.epoch - 1, at_cycle);
      nk_report::debug("model", $sformatf(
                       "cut of guest %0d at edge %0d taken, record on H TX at %0d", g, at_cycle,
                       tx_edge));
      move_late_writes(own, at_cycle, by_clear);
      if (trk.parked.size() != 0) trk.settle_parked(MAX_GUESTS'(1) << g, discarded);
    end
    own.refused_edges.delete();
    own.refused_clears.delete();
    own.refused_overrun_before.delete();
    begin
      longint keep_from = tx_edge - 1;
      foreach (own.logs[number])
        if (!own.logs[number].completed && own.logs[number].cut_earliest >= 0 &&
            own.logs[number].cut_earliest < keep_from)
          keep_from = own.logs[number].cut_earliest;
      foreach (own.refused_at[at_cycle]) if (at_cycle < keep_from) own.refused_at.delete(at_cycle);
    end
    foreach (overrun_raised[at_cycle]) if (at_cycle < tx_edge - 16) overrun_raised.delete(at_cycle);
  endfunction

  // One cut-overrun interrupt per cycle in which some guest's cut overrun goes from 0 to 1.
  // overrun_raised counts those guests, so that a refusal found taken later withdraws the
  // interrupt only when no other guest raised it in that cycle.
  int unsigned overrun_raised[longint];

  function void raise_overrun(longint at_cycle);
    if (!overrun_raised.exists(at_cycle) || overrun_raised[at_cycle] == 0)
      sb.trigger_at(SIDE_H, src_vec[SIDE_H][IRQ_CUT_OVERRUN][4:0], at_cycle);
    overrun_raised[at_cycle]++;
  endfunction

  function void withdraw_overrun(longint at_cycle);
    if (!overrun_raised.exists(at_cycle) || overrun_raised[at_cycle] == 0) return;
    if (--overrun_raised[at_cycle] == 0)
      sb.withdraw_trigger(SIDE_H, src_vec[SIDE_H][IRQ_CUT_OVERRUN][4:0], at_cycle);
  endfunction

  // reads of TRK_OVF and GUEST_OVERRUN applied after at_cycle see guest g's cut overrun set
  function void overrun_reads_from(int unsigned g, longint at_cycle);
    foreach (trk_probes[i]) begin
      nk_trk_probe_t probe = trk_probes[i];
      bit [31:0] value = probe_value(probe);
      if (probe.applied <= at_cycle) continue;
      if (probe.field == R_GUEST_OVERRUN) value[g] = 1;
      else if (probe.guest == g && probe.field == R_TRK_OVF) value[1] = 1;
      else continue;
      set_probe_value(probe, value);
    end
  endfunction

  // Chassis TLPs that arrived in or after the cycle of a cut taken late belong to the new
  // epoch, or are not tracked when the cut was an own-enable clear.
  function void move_late_writes(nk_trk_model own, longint at_cycle, bit by_clear);
    nk_epoch_log closing = own.logs[own.epoch-1];
    nk_epoch_log opened = own.log_of(own.epoch);
    foreach (inflight[i]) begin
      if (inflight[i].rx_side != SIDE_C || inflight[i].rx_time < at_cycle) continue;
      inflight[i].guest_epoch[own.guest] = own.epoch;
      if (own.guest == 0) inflight[i].epoch = own.epoch;
    end
    for (int i = closing.writes.size() - 1; i >= 0; i--) begin
      nk_expect write = closing.writes[i];
      if (write.src.rx_time < at_cycle) continue;
      closing.writes.delete(i);
      if (by_clear) begin
        write.tracked = 0;
        continue;
      end
      write.epoch = own.epoch;
      opened.writes.push_front(write);
      opened.regions[{3'(write.window), write.exp.addr[63:21]}] = 1;
    end
  endfunction

  // EPOCHS_CNT counts the epoch in E + 1. A read applied in T - 1 or T, computed before the
  // record was seen, is given the count, and so is the register unless a clear followed it.
  function void epoch_counted(int unsigned g, longint tx_edge);
    nk_trk_model own = trk.guests[g];
    bit cleared_after = own.epochs_clear_edge >= tx_edge - 1;
    if (!cleared_after) own.epochs_count++;
    foreach (trk_probes[i]) begin
      nk_trk_probe_t probe = trk_probes[i];
      if (probe.guest != g || probe.field != R_EPOCHS_CNT || probe.applied < tx_edge - 1) continue;
      if (cleared_after && own.epochs_clear_edge < probe.applied) continue;
      set_probe_value(probe, probe_value(probe) + 1);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // translation

  // With memory space disabled the register BAR decodes nothing and its range is translated.
  function bit bar_hit(side_e side, bit [63:0] addr);
    return cfg[side].mem_space_en && addr[63:16] == cfg[side].reg_bar_base[63:16];
  endfunction

  function bit window_lookup(side_e side, bit [63:0] addr, output int window,
                             output bit [63:0] translated);
    window = -1;
    translated = 0;
    for (int w = 0; w < NUM_WIN; w++) begin
      nk_window_t win = windows[side][w];
      if (!win.ctrl[0]) continue;
      if (addr < win.base || addr > win.limit) continue;
      window = w;
      if (w == 0 && segment_en && win.ctrl[2]) begin
        int unsigned shift = (win.ctrl[13:8] < SEG_SHIFT_MIN) ? SEG_SHIFT_MIN :
            (win.ctrl[13:8] > SEG_SHIFT_MAX) ? SEG_SHIFT_MAX : int'(win.ctrl[13:8]);
        bit [63:0] offset = addr - win.base;
        bit [63:0] index = offset >> shift;
        if (index >= NUM_SEG || !seg_lo[side][index][0]) return 0;
        translated = {seg_hi[side][index], seg_lo[side][index][31:12], 12'h000} +
            (offset & ((64'h1 << shift) - 1));
        return 1;
      end
      translated = win.xlat + (addr - win.base);
      return 1;
    end
    return 0;
  endfunction

  function bit rid_lookup(side_e side, bit [15:0] req_id, output bit [15:0] translated);
    for (int i = 0; i < NUM_RID; i++) begin
      if (rid_valid[side][i] && rid_entry[side][i][15:0] == req_id) begin
        translated = rid_entry[side][i][31:16];
        return 1;
      end
    end
    translated = 0;
    return 0;
  endfunction

  // The key is the original requester ID and the PASID, and the lowest valid match wins.
  function bit pasid_lookup(side_e side, bit [15:0] req_id, bit [19:0] pasid, output int index);
    for (int i = 0; i < NUM_PASID; i++) begin
      if (pasid_valid[side][i] && pasid_rid[side][i][15:0] == req_id &&
          pasid_src[side][i][19:0] == pasid) begin
        index = i;
        return 1;
      end
    end
    index = -1;
    return 0;
  endfunction

  function bit guest_tracked(int unsigned guest);
    return guest < TRK_GUESTS && trk.guests[guest].own_enable;
  endfunction

  // ---------------------------------------------------------------------------------------
  // ingress decisions

  function bit header_malformed(nk_tlp tlp);
    int unsigned bytes;
    bit known;
    known = tlp.is_mem_rd() || tlp.is_mem_wr() || tlp.is_mem_rd_lock() || tlp.is_cpl() ||
        tlp.is_msg() || tlp.is_io() || tlp.is_cfg() || tlp.is_atomic();
    if (!known || tlp.raw_header && tlp.note == "unknown") return 1;

    // Length of the refused types
    if ((tlp.is_io() || tlp.is_cfg()) && tlp.length_dw_any() != 1) return 1;
    if (tlp.fmt_type inside {FT_FETCHADD32, FT_FETCHADD64, FT_SWAP32, FT_SWAP64} &&
        !(tlp.length_dw_any() inside {1, 2}))
      return 1;
    if (tlp.fmt_type inside {FT_CAS32, FT_CAS64} && !(tlp.length_dw_any() inside {2, 4, 8}))
      return 1;
    if (tlp.is_mem_rd() || tlp.is_mem_wr() || tlp.is_mem_rd_lock()) begin
      int unsigned length_dw = (tlp.length == 0) ? 1024 : tlp.length;
      if (length_dw == 1 && tlp.last_be != 0) return 1;
      if (length_dw > 1 && (tlp.first_be == 0 || tlp.last_be == 0)) return 1;
      // byte enables must be contiguous except for one dword and aligned two-dword requests
      if ((length_dw > 2 || length_dw == 2 && tlp.addr[2]) &&
          !(tlp.first_be inside {4'b1111, 4'b1110, 4'b1100, 4'b1000} &&
            tlp.last_be inside {4'b0001, 4'b0011, 4'b0111, 4'b1111}))
        return 1;
      if (int'(tlp.addr[11:0]) + 4 * length_dw > 4096) return 1;
    end
    if (tlp.has_data()) begin
      bytes = 4 * tlp.length_dw();
      if (bytes > size_code_bytes(cfg[tlp.rx_side].max_payload)) return 1;
    end
    return 0;
  endfunction

  function void header_of(nk_tlp tlp, output bit [31:0] dw[4]);
    tlp.header_dwords(dw);
  endfunction

  // The prefix is logged as it arrived.
  // x16 build: the TLP behind the first error's only candidate, and the one being reported
  nk_tlp first_tlp;
  nk_tlp reporting;

  function void error_for(nk_tlp tlp, err_type_e etype);
    bit [31:0] dw[4];
    tlp.header_dwords(dw);
    reporting = tlp;
    log_error(etype, tlp.rx_side, dw, 1, edge_now, 1, tlp.pfx_valid, tlp.pfx);
    reporting = null;
  endfunction

  // The low half's error of a beat is logged ahead of the high half's.
  function bit behind_first_in_beat();
    return nk_build::lanes > 1 && reporting != null && first_tlp != null &&
        first_candidates.size() == 1 && first_edge == edge_now && reporting != first_tlp &&
        reporting.rx_side == first_tlp.rx_side && reporting.rx_time == first_tlp.rx_time &&
        reporting.rx_half == 1 && first_tlp.rx_half == 0;
  endfunction

  function void count(side_e side, int index);
    counters[side][index]++;
  endfunction

  // a completion made by the bridge for a request it answers itself
  function nk_tlp make_local_cpl(nk_tlp request, bit [2:0] status, bit with_data);
    nk_tlp cpl = new();
    cpl.fmt_type = with_data ? FT_CPLD : FT_CPL;
    cpl.tc = request.tc;
    cpl.attr = request.attr;
    cpl.req_id = request.req_id;
    cpl.tag = request.tag;
    cpl.cpl_id = cfg[request.rx_side].bdf;
    cpl.status = status;
    if (request.is_mem_rd() || request.is_mem_rd_lock()) begin
      cpl.byte_count =
          12'(nk_read_byte_count(request.length_dw_any(), request.first_be, request.last_be));
      cpl.lower_addr = nk_read_lower_addr(request.addr, request.first_be);
    end else if (request.is_io() || request.is_cfg()) begin
      cpl.byte_count = 4;
      cpl.lower_addr = 0;
    end else begin
      int unsigned operand = (request.fmt_type[4:0] == FT_CAS32[4:0]) ? 2 : 4;
      cpl.byte_count = 12'(operand * request.length_dw_any());
      cpl.lower_addr = 0;
    end
    cpl.length = 0;
    return cpl;
  endfunction

  function void answer_locally(nk_tlp request, bit [2:0] status, err_type_e etype, bit log_it);
    nk_tlp cpl = make_local_cpl(request, status, 0);
    nk_expect entry = new(EXP_LOCAL_CPL, request.rx_side, request, cpl);
    entry.queued_edge = edge_now;
    if (log_it) error_for(request, etype);
    count(request.rx_side, CNT_DROP_NP);
    count(request.rx_side, CNT_LOCAL_CPL);
    sb.expect_local(entry);
  endfunction

  // The header checks come first and in this order: the arriving side contained, malformed,
  // poisoned posted, oversize toward the egress side. A TLP is reported under one type.
  function void decide(nk_tlp tlp);
    side_e side = tlp.rx_side;
    side_e peer = other_side(side);
    bit register = (tlp.is_mem_rd() || tlp.is_mem_wr()) && bar_hit(side, tlp.addr);

    // a contained side keeps only its own register accesses
    if (contained_at_decode(side) && !register) begin
      error_for(tlp, ERR_CONTAINED_DROP);
      drop_counted(tlp);
      return;
    end

    sample_prefix(tlp, register);

    if (header_malformed(tlp) || tlp.is_cpl() && tlp.pfx_valid) begin
      error_for(tlp, ERR_MALFORMED);
      drop_counted(tlp);
      return;
    end

    if (tlp.ep && (tlp.is_mem_wr() || tlp.is_msg() && tlp.has_data())) begin
      error_for(tlp, ERR_POISONED_P);
      count(side, CNT_DROP_P);
      if (register) tlp.note = "bad register access";
      else sb.note_dropped(tlp);
      return;
    end

    if (!register && oversize(tlp)) begin
      if (tlp.is_mem_rd()) answer_locally(tlp, CPL_UR, ERR_OVERSIZE, 1);
      else begin
        error_for(tlp, ERR_OVERSIZE);
        drop_counted(tlp);
      end
      return;
    end

    // first of the refusals
    if (tlp.has_other_prefix()) begin
      if (tlp.is_posted()) begin
        error_for(tlp, ERR_UR_PREFIX);
        count(side, CNT_DROP_P);
        if (register) tlp.note = "bad register access";
        else sb.note_dropped(tlp);
      end else begin
        answer_locally(tlp, CPL_UR, ERR_UR_PREFIX, 1);
        if (register) tlp.note = "bad register access";
      end
      return;
    end

    if (tlp.is_msg()) begin
      count(side, CNT_MSG);
      if (tlp.payload_length_bad()) error_for(tlp, ERR_MALFORMED);
      return;
    end

    if (tlp.is_cpl()) begin
      completion_arrives(tlp);
      sample_cpl_beat(tlp);
      return;
    end

    if (tlp.is_io() || tlp.is_cfg() || tlp.is_atomic() || tlp.is_mem_rd_lock()) begin
      answer_locally(tlp, CPL_UR, ERR_UNSUP_TYPE, 1);
      return;
    end

    // memory requests from here on
    if (register) begin
      register_decide(tlp);
      return;
    end
    forward_request(tlp);
  endfunction

  function void sample_prefix(nk_tlp tlp, bit register);
    nk_coverage::prefix_case_e what;
    int index;
    if (tlp.is_cpl()) begin
      if (!tlp.pfx_valid) return;
      what = nk_coverage::PFX_COMPLETION;
    end else if (tlp.has_other_prefix()) what = nk_coverage::PFX_NOT_PASID;
    else if (!(tlp.is_mem_rd() || tlp.is_mem_wr())) begin
      if (!tlp.pfx_valid) return;
      what = tlp.is_msg() ? nk_coverage::PFX_MESSAGE : nk_coverage::PFX_UNSUP_TYPE;
    end else if (!tlp.pfx_valid) what = nk_coverage::PFX_UNTAGGED;
    else if (register) what = nk_coverage::PFX_REGISTER;
    else if (!xctrl[tlp.rx_side][1]) what = nk_coverage::PFX_TABLE_OFF;
    else if (pasid_lookup(tlp.rx_side, tlp.req_id, tlp.pfx[19:0], index))
      what = nk_coverage::PFX_TABLE_HIT;
    else what = nk_coverage::PFX_TABLE_MISS;
    sb.coverage.sample_prefix(what, tlp.rx_side, tlp.is_posted());
  endfunction

  function void drop_counted(nk_tlp tlp);
    count(tlp.rx_side,
          (tlp.cr_type() == CR_P) ? CNT_DROP_P :
          (tlp.cr_type() == CR_CPL) ? CNT_DROP_CPL : CNT_DROP_NP);
    sb.note_dropped(tlp);
  endfunction

  // Over the egress side's max payload size, or for a read its max read request size. A read
  // is judged by its Length field, not by its byte count.
  function bit oversize(nk_tlp tlp);
    side_e peer = other_side(tlp.rx_side);
    if ((tlp.is_mem_wr() || tlp.is_cpl()) && tlp.has_data())
      return 4 * tlp.length_dw() > size_code_bytes(cfg[peer].max_payload);
    if (tlp.is_mem_rd()) return 4 * tlp.length_dw_any() > size_code_bytes(cfg[peer].max_read_req);
    return 0;
  endfunction

  function void forward_request(nk_tlp tlp);
    side_e side = tlp.rx_side;
    side_e peer = other_side(side);
    int window;
    int alt_window;
    bit [63:0] translated;
    bit [63:0] alt_translated;
    bit hit;
    bit alt_hit;
    bit [15:0] new_rid;
    bit near_change;
    nk_expect entry;
    nk_tlp form;
    int pasid_index = -1;
    int unsigned guest;

    if (tlp.is_posted() && tlp.payload_length_bad() && !tlp.is_mem_wr()) return;

    // egress side conditions come before the window lookup
    if (contained_at_decode(peer) || !cfg[peer].bus_master_en) begin
      err_type_e etype = contained_at_decode(peer) ? ERR_CONTAINED_DROP : ERR_BME_DROP;
      if (tlp.is_posted()) begin
        error_for(tlp, etype);
        count(side, CNT_DROP_P);
        sb.note_dropped(tlp);
      end else answer_locally(tlp, CPL_UR, etype, 1);
      return;
    end

    hit = window_lookup(side, tlp.addr, window, translated);
    near_change = (edge_now - xlat_change_edge[side]) < change_band[side];
    if (!hit) begin
      if (near_change) sb.note_uncertain(tlp, "window miss next to a table change");
      if (tlp.is_posted()) begin
        error_for(tlp, ERR_UR_WIN_MISS);
        count(side, CNT_DROP_P);
        sb.note_dropped(tlp);
      end else answer_locally(tlp, CPL_UR, ERR_UR_WIN_MISS, 1);
      return;
    end

    if (xctrl[side][0]) begin
      if (!rid_lookup(side, tlp.req_id, new_rid)) begin
        if (tlp.is_posted()) begin
          error_for(tlp, ERR_UR_RID);
          count(side, CNT_DROP_P);
          sb.note_dropped(tlp);
        end else answer_locally(tlp, CPL_UR, ERR_UR_RID, 1);
        return;
      end
    end else new_rid = cfg[peer].bdf;

    if (tlp.has_pasid_prefix() && xctrl[side][1]) begin
      if (!pasid_lookup(side, tlp.req_id, tlp.pfx[19:0], pasid_index)) begin
        if (tlp.is_posted()) begin
          error_for(tlp, ERR_UR_PASID);
          count(side, CNT_DROP_P);
          sb.note_dropped(tlp);
        end else answer_locally(tlp, CPL_UR, ERR_UR_PASID, 1);
        return;
      end
    end

    form = tlp.copy();
    form.pfx_valid = tlp.has_pasid_prefix();
    form.pfx = 0;
    if (form.pfx_valid)
      form.pfx = {PFX_PASID, tlp.pfx[23:22], 2'b00,
                  (pasid_index >= 0) ? pasid_xlat[side][pasid_index][19:0] : tlp.pfx[19:0]};
    guest = (pasid_index >= 0) ? pasid_xlat[side][pasid_index][26:24] :
        windows[side][window].ctrl[18:16];
    form.set_addr_form(translated);
    form.req_id = new_rid;
    form.pad_dw3 = 0;
    form.td = 0;
    if (tlp.is_mem_rd()) form.tag = 0;
    entry = new(tlp.is_posted() ? EXP_FWD_P : EXP_FWD_NP, peer, tlp, form);
    entry.window = window;
    if (tlp.is_posted()) note_window_write(side, window, tlp.rx_time);
    entry.guest = guest;
    entry.version = xlat_version[side];
    entry.must_nullify = tlp.payload_length_bad();

    // a table change close to this TLP: the bridge may use either state
    if (near_change && prev_valid[side]) begin
      alt_hit = window_lookup_prev(side, tlp.addr, alt_window, alt_translated);
      if (alt_hit && (alt_translated != translated || alt_window != window)) begin
        entry.alt = form.copy();
        entry.alt.set_addr_form(alt_translated);
        entry.alt_window  = alt_window;
        entry.alt_version = xlat_version[side] - 1;
      end
    end

    if (tlp.is_posted()) begin
      count(side, CNT_FWD_P);
      if (tlp.payload_length_bad()) error_for_at_eop(tlp);
      if (side == SIDE_C && tracker_en && trk.enable && windows[side][window].ctrl[1] &&
          guest_tracked(guest) && !(tlp.length_dw() == 1 && tlp.first_be == 0)) begin
        nk_trk_model own = trk.guests[guest];
        nk_epoch_log log = own.log_of(tlp.guest_epoch[guest]);
        bit [45:0] region = {3'(window), translated[63:21]};
        entry.tracked = 1;
        entry.epoch   = tlp.guest_epoch[guest];
        note_tracked_half(tlp);
        trk.last_tracked_edge = edge_now;
        log.writes.push_back(entry);
        sb.coverage.sample_guest_write(guest);
        sample_bin_handover(own, log, region);
        trk.map.now = edge_now;
        if (!log.regions.exists(region) && pool_near_full()) pool_open = 1;
        if (own.discards_at_once(log, region)) begin
          pool_open = 1;
          trk_discard(log);
        end else if (own.parks(log, region)) begin
          pool_open = 1;
          trk.pool_full_sticky = 1;
          trk.parked.push_back(entry);
          trk.parked_region.push_back(region);
        end else begin
          log.regions[region] = 1;
          // Where the bin map cannot tell whether the write waited, its guest may be cut
          // while it waits, and the write may then be discarded with overflow.
          if (!trk.map.write(trk, guest, region,
                             entry.alt == null && trk.parked.size() == 0)) begin
            entry.page_or_overflow = 1;
            log.overflow_possible = 1;
            pool_open = 1;
          end
        end
      end
    end else begin
      count(side, CNT_FWD_NP);
      entry.tracker_tag = -1;
    end
    sb.expect_forward(entry);
  endfunction

  function void error_for_at_eop(nk_tlp tlp);
    error_for(tlp, ERR_MALFORMED);
  endfunction

  // the window set before the last change, for TLPs that meet a change
  nk_window_t prev_windows[2][NUM_WIN];
  bit [31:0] prev_seg_lo[2][NUM_SEG];
  bit [31:0] prev_seg_hi[2][NUM_SEG];
  bit prev_valid[2];

  function void save_prev(side_e side, int unsigned band);
    prev_windows[side] = windows[side];
    prev_seg_lo[side]  = seg_lo[side];
    prev_seg_hi[side]  = seg_hi[side];
    prev_valid[side]   = 1;
    xlat_version[side]++;
    xlat_change_edge[side] = edge_now;
    change_band[side] = band;
  endfunction

  function bit window_lookup_prev(side_e side, bit [63:0] addr, output int window,
                                  output bit [63:0] translated);
    nk_window_t keep_windows[NUM_WIN];
    bit [31:0] keep_lo[NUM_SEG];
    bit [31:0] keep_hi[NUM_SEG];
    bit hit;
    keep_windows = windows[side];
    keep_lo = seg_lo[side];
    keep_hi = seg_hi[side];
    windows[side] = prev_windows[side];
    seg_lo[side] = prev_seg_lo[side];
    seg_hi[side] = prev_seg_hi[side];
    hit = window_lookup(side, addr, window, translated);
    windows[side] = keep_windows;
    seg_lo[side] = keep_lo;
    seg_hi[side] = keep_hi;
    return hit;
  endfunction

  // ---------------------------------------------------------------------------------------
  // completions from a completer, matched against the tracker of their port

  function void completion_arrives(nk_tlp cpl);
    side_e side = cpl.rx_side;
    side_e requester = other_side(side);
    nk_tag_state state;
    nk_tlp form;
    nk_expect entry;
    int unsigned delivered;
    bit is_last;
    longint expiry;
    bit catch_open;

    cpl_outcome = nk_coverage::CPL_OUT_OTHER;
    // unexpected whatever the state of the tag, also after an expiry
    if (cpl.tag >= NUM_TAGS || cpl.fmt_type inside {FT_CPLLK, FT_CPLDLK} ||
        tags[side][cpl.tag].fwd_req_id != cpl.req_id) begin
      unexpected_completion(cpl, side);
      return;
    end
    state = tags[side][cpl.tag];
    // Near a containment the quarantine of the contained side's tags may not have reached
    // this tag yet, so the completion may also be forwarded and then flushed.
    if (state.quarantined && state.quiet_edge >= 0 &&
        cpl.rx_time <= state.quiet_edge + NUM_TAGS + SETTLE_MARGIN) begin
      late_uncertain[side] = 1;
      err_uncertain[ERR_CPL_LATE] = 1;
      counters_uncertain = 1;
      pulses_open[side] = 1;
      sb.optional_trigger(side, src_vec[side][IRQ_ERROR][4:0]);
      sb.note_dropped(cpl);
      sb.ledger.may_release(side, cpl.tag, cpl.rx_time);
      return;
    end
    if (state.quarantined && quarantine_late(state, cpl.rx_time)) begin
      late_completion(cpl, side);
      return;
    end

    // A live tag that the pick reaches by rx_time + 5 makes the completion late. Where an
    // expiry may have been held back since the sweep began, a successful completion that
    // would end the read may also be forwarded, and both outcomes are taken.
    expiry = state.live ? pick_expiry(side, cpl.tag, cpl.rx_time) : -1;
    if (expiry >= 0) begin
      if (!picks_may_lag_at(side, cpl.rx_time) || !completion_ends(cpl, state)) begin
        late_completion(cpl, side);
        return;
      end
      catch_open = 1;
      nk_report::debug("model", $sformatf(
                       "completion for tag %0d of %s TX at %0d may be late, pick in %0d", cpl.tag,
                       side_name(side), cpl.rx_time, expiry));
    end
    if (!state.live) begin
      unexpected_completion(cpl, side);
      return;
    end

    if (cpl.status != CPL_SC) begin
      form = forwarded_completion(cpl, state);
      entry = new(EXP_FWD_CPL, requester, cpl, form);
      entry.must_nullify = cpl.payload_length_bad();
      error_for(cpl, ERR_CPL_STATUS);
      count(side, CNT_FWD_CPL);
      if (!entry.must_nullify) begin
        cpl_outcome = nk_coverage::CPL_OUT_STATUS;
        remember(cpl, side, state, 1);
        release_tag(side, cpl.tag, 0);
      end
      sb.expect_forward(entry);
      return;
    end

    // A successful completion carries data, continues the request in order and covers fewer
    // than four bytes past the last byte owed.
    if (!completion_fits(cpl, state)) begin
      cpl_outcome = nk_coverage::CPL_OUT_MISMATCH;
      error_for(cpl, ERR_CPL_MISMATCH);
      count(side, CNT_DROP_CPL);
      sb.note_dropped(cpl);
      return;
    end

    form = forwarded_completion(cpl, state);
    entry = new(EXP_FWD_CPL, requester, cpl, form);
    entry.must_nullify = cpl.payload_length_bad();
    count(side, CNT_FWD_CPL);
    if (cpl.ep) error_for(cpl, ERR_POISONED_CPL);
    if (entry.must_nullify) begin
      error_for_at_eop(cpl);
      sb.expect_forward(entry);
      return;
    end
    delivered = 4 * cpl.length_dw() - (cpl.lower_addr % 4);
    if (delivered > state.remaining) delivered = state.remaining;
    entry.delivered_bytes = delivered;
    is_last = (delivered >= state.remaining);
    cpl_outcome = is_last ? nk_coverage::CPL_OUT_LAST : nk_coverage::CPL_OUT_PART;
    remember(cpl, side, state, is_last);
    state.remaining -= delivered;
    state.next_lower = 7'(cpl.lower_addr + delivered);
    if (is_last) release_tag(side, cpl.tag, 0);
    sb.expect_forward(entry);
    if (catch_open) retire_may_catch(side, cpl.tag, expiry);
  endfunction

  function bit completion_fits(nk_tlp cpl, nk_tag_state state);
    return cpl.has_data() && cpl.byte_count == 12'(state.remaining) &&
        cpl.lower_addr == state.next_lower &&
        !(4 * cpl.length_dw() - (cpl.lower_addr % 4) >= state.remaining + 4);
  endfunction

  // a successful completion that delivers the last bytes of its read
  function bit completion_ends(nk_tlp cpl, nk_tag_state state);
    if (cpl.payload_length_bad() || cpl.status != CPL_SC) return 0;
    return completion_fits(cpl, state) &&
        4 * cpl.length_dw() - (cpl.lower_addr % 4) >= state.remaining;
  endfunction

  nk_cpl_commit uncommitted[$];

  function void remember(nk_tlp cpl, side_e egress, nk_tag_state state, bit releases);
    nk_cpl_commit entry = new();
    entry.cpl = cpl;
    entry.egress = egress;
    entry.tag = cpl.tag;
    entry.remaining = state.remaining;
    entry.next_lower = state.next_lower;
    entry.releases = releases;
    uncommitted.push_back(entry);
  endfunction

  // Completions whose last beat has arrived stand; one cut short by link down is undone.
  function void settle_completions();
    for (int i = uncommitted.size() - 1; i >= 0; i--) begin
      nk_cpl_commit entry = uncommitted[i];
      if (entry.cpl.aborted) begin
        nk_tag_state state = tags[entry.egress][entry.tag];
        state.remaining = entry.remaining;
        state.next_lower = entry.next_lower;
        state.live = 1;
        state.release_edge = -1;
        state.cut_cpl = entry.cpl;
        state.cut_edge = entry.cpl.rx_time;
        uncommitted.delete(i);
      end else if (entry.cpl.eop_time >= 0 && entry.cpl.eop_time <= edge_now) begin
        if (entry.releases) sb.ledger.release_at(entry.egress, entry.tag, entry.cpl.eop_time);
        uncommitted.delete(i);
      end
    end
  endfunction

  function nk_tlp forwarded_completion(nk_tlp cpl, nk_tag_state state);
    nk_tlp form = cpl.copy();
    form.req_id = state.request.src.req_id;
    form.tag = state.request.src.tag;
    form.cpl_id = cfg[other_side(cpl.rx_side)].bdf;
    form.pad_dw3 = 0;
    form.td = 0;
    form.pfx_valid = 0;
    form.pfx = 0;
    return form;
  endfunction

  // x16 build: what the last completion came to, and the low half's completion of the beat,
  // for the cover point of two completions in one beat
  nk_coverage::cpl_outcome_e cpl_outcome;
  nk_tlp low_cpl[2];
  nk_coverage::cpl_outcome_e low_cpl_outcome[2];

  function void sample_cpl_beat(nk_tlp cpl);
    side_e side = cpl.rx_side;
    if (nk_build::lanes == 1) return;
    if (cpl.rx_half == 0) begin
      low_cpl[side] = cpl;
      low_cpl_outcome[side] = cpl_outcome;
      return;
    end
    if (low_cpl[side] == null || low_cpl[side].rx_time != cpl.rx_time) return;
    sb.coverage.sample_cpl_pair(low_cpl_outcome[side], cpl_outcome,
                                low_cpl[side].tag == cpl.tag && low_cpl[side].req_id == cpl.req_id);
  endfunction

  function void unexpected_completion(nk_tlp cpl, side_e side);
    cpl_outcome = nk_coverage::CPL_OUT_UNEXPECTED;
    error_for(cpl, ERR_CPL_UNEXPECTED);
    count(side, CNT_DROP_CPL);
    npt_unexpected[side]++;
    sb.note_dropped(cpl);
  endfunction

  function void late_completion(nk_tlp cpl, side_e side);
    cpl_outcome = nk_coverage::CPL_OUT_LATE;
    sb.coverage.sample_completion(cpl.status, 0, 1, 0);
    error_for(cpl, ERR_CPL_LATE);
    count(side, CNT_DROP_CPL);
    npt_late[side]++;
    sb.note_dropped(cpl);
  endfunction

  // A forwarded read took a tag; the scoreboard tells us when it saw the request on TX.
  function void tag_taken(side_e egress, int tag, nk_expect request, longint tx_edge);
    nk_tag_state state = tags[egress][tag];
    if (state.live)
      nk_report::error("model", $sformatf("tag %0d of %s TX given out twice", tag, side_name(egress)
                       ));
    if (state.quarantined)
      nk_report::error("model", $sformatf(
                       "tag %0d of %s TX reused while quarantined", tag, side_name(egress)));
    state.live = 1;
    state.quarantined = 0;
    state.request = request;
    state.fwd_req_id = request.seen_form().req_id;
    state.remaining =
        nk_read_byte_count(request.src.length_dw_any(), request.src.first_be, request.src.last_be);
    state.next_lower = nk_read_lower_addr(request.seen_form().addr, request.src.first_be);
    // The age starts when the tag goes live, in the cycle of the request's first beat on TX,
    // two cycles after the request left NP.
    state.alloc_edge = tx_edge;
    state.release_edge = -1;
    state.expire_edge = limit_edge(egress, state.alloc_edge);
    state.quiet_edge = -1;
    state.late_parts.delete();
    state.due_until = -1;
    note_deadline(egress, state.expire_edge);
    // started on TX just as containment began
    if (contained[egress] && tx_edge > contain_edge[egress]) begin
      retire(egress, tag, edge_now);
      return;
    end
    if (contained[request.src.rx_side] && tx_edge > contain_edge[request.src.rx_side]) begin
      quarantine_quietly(egress, tag);
      return;
    end
    nk_report::debug("model", $sformatf(
                     "tag %0d of %s TX live from %0d, expires at %0d: %s",
                     tag,
                     side_name(
                         egress
                     ),
                     state.alloc_edge,
                     state.expire_edge,
                     request.src.sprint()
                     ));
  endfunction

  // The prescaler ticks at tick_base + k * prescale, k >= 1. An age counts the ticks from the
  // cycle in which it was set to zero on, and an expiry (or a quarantine's end) is applied
  // three cycles after the tick that brings the age to TMO_LIMIT.
  longint tick_base[2];

  function longint prescale_of(side_e egress);
    return (npt_prescale[egress][23:0] == 0) ? 1 : longint'(npt_prescale[egress][23:0]);
  endfunction

  function longint limit_edge(side_e egress, longint zero_edge);
    longint prescale = prescale_of(egress);
    longint first_tick;
    if (npt_limit[egress][7:0] == 0) return -1;
    first_tick = tick_base[egress] + prescale;
    if (zero_edge > first_tick)
      first_tick = tick_base[egress] + ((zero_edge - tick_base[egress] + prescale - 1) / prescale) * prescale;
    return first_tick + (longint'(npt_limit[egress][7:0]) - 1) * prescale + 3;
  endfunction

  // A completion whose first beat ends its cycle at rx_edge is late when the expiry of its
  // tag is applied at or before rx_edge + 5, so the tag stays due up to that cycle.
  localparam int LATE_WINDOW = 5;

  // a completion to an expired tag whose quarantine does not end by rx_edge + 5
  function bit quarantine_late(nk_tag_state state, longint rx_edge);
    return state.expire_edge < 0 || state.expire_edge > rx_edge + LATE_WINDOW;
  endfunction

  // Cycle in which the pick expires the tag if that is rx_edge + 5 or earlier, else -1. A
  // copy of the tracker's pick is stepped from rx_edge, the cycle the model steps next,
  // with nothing held back. The tag is not due before its lone expiry cycle less one.
  function longint pick_expiry(side_e egress, int tag, longint rx_edge);
    nk_pick_rr pick;
    bit gone[NUM_TAGS];
    longint lone = tags[egress][tag].expire_edge;
    if (contained[egress] || lone < 0 || lone > rx_edge + LATE_WINDOW) return -1;
    pick = expiry_pick[egress].copy();
    for (longint c = rx_edge; c <= rx_edge + LATE_WINDOW; c++) begin
      bit due[NUM_TAGS];
      bit hold;
      int picked;
      foreach (due[t]) due[t] = !gone[t] && expiry_due(egress, t, c);
      picked = pick.step(due, 1'b1, hold);
      if (picked == tag) return c;
      if (picked >= 0) gone[picked] = 1;
    end
    return -1;
  endfunction

  // An expiry held back since the tracker's sweep began delays every later pick. The model
  // sees only what may hold one: a queued local answer of the requester, or a TLP other than
  // a timeout completion on its TX port, which may fill LC.
  function bit picks_may_lag_at(side_e egress, longint at_cycle);
    side_e requester = other_side(egress);
    nk_tx_monitor port = sb.monitor[requester];
    return picks_may_lag[egress] || sb.local_request_waiting(requester, at_cycle) ||
        port != null && port.beat_edge >= at_cycle - RACE_QUIET && !port.beat_of_abort;
  endfunction

  // First cycle in which the release of a tag retired in cycle expiry or later can be
  // applied. The quarantine age counts the ticks from the expiry cycle on, that cycle
  // included, and without a limit the release comes two cycles after the expiry.
  localparam int ZERO_LIMIT_RELEASE = 2;

  function longint quarantine_end_bound(side_e egress, longint expiry);
    if (npt_limit[egress][7:0] == 0) return expiry + ZERO_LIMIT_RELEASE;
    return limit_edge(egress, expiry);
  endfunction

  function void release_tag(side_e egress, int tag, bit quarantine);
    nk_tag_state state = tags[egress][tag];
    state.live = 0;
    state.release_edge = edge_now;
    state.due_until = quarantine ? -1 : edge_now + LATE_WINDOW;
    if (quarantine && npt_limit[egress][7:0] != 0) begin
      state.quarantined = 1;
      state.expire_edge = limit_edge(egress, edge_now);
      note_deadline(egress, state.expire_edge);
    end
  endfunction

  function int unsigned live_tags(side_e egress);
    int unsigned count_live;
    for (int tag = 0; tag < NUM_TAGS; tag++) if (tags[egress][tag].live) count_live++;
    return count_live;
  endfunction

  // earliest expiry or end of quarantine per tracker, so that most cycles skip the scan
  longint earliest[2];

  function void note_deadline(side_e egress, longint deadline);
    if (deadline >= 0 && (earliest[egress] < 0 || deadline < earliest[egress]))
      earliest[egress] = deadline;
  endfunction

  // One expiry and one end of quarantine per tracker and cycle, each round-robin. Expiries
  // follow the pick of the pick reference, ends of quarantine the first due tag after the
  // last one freed. The model does not know when the bridge holds an expiry back, so its
  // expiry cycles are the earliest ones, and pace_timeout_writes gives the latest.
  nk_pick_rr expiry_pick[2];
  bit picks_may_lag[2];
  int release_pointer[2];

  // due in the cycle before its lone expiry cycle, while live or a completion keeps it so
  function bit expiry_due(side_e egress, int tag, longint at_cycle);
    nk_tag_state state = tags[egress][tag];
    return state.expire_edge >= 0 && state.expire_edge <= at_cycle + 1 &&
        (state.live || !state.quarantined && state.due_until >= at_cycle);
  endfunction

  function void expire_tags(longint at_cycle);
    edge_now = at_cycle;
    for (int side = 0; side < 2; side++) begin
      nk_pick_rr pick = expiry_pick[side];
      nk_tx_monitor requester_tx = sb.monitor[other_side(side_e'(side))];
      bit due[NUM_TAGS];
      bit hold;
      int tag;
      if (!pick.cand_valid && (earliest[side] < 0 || at_cycle + 1 < earliest[side])) begin
        if (writes_due[side] == 0) picks_may_lag[side] = 0;
        continue;
      end
      earliest[side] = -1;
      for (int t = 0; t < NUM_TAGS; t++)
      if (tags[side][t].live || tags[side][t].quarantined || tags[side][t].due_until > at_cycle)
        note_deadline(side_e'(side), tags[side][t].expire_edge);
      tag = next_due(side_e'(side), release_pointer[side], 1, at_cycle);
      if (tag >= 0) begin
        release_pointer[side] = tag;
        tags[side][tag].quarantined = 0;
        tags[side][tag].request = null;
      end

      // the retirement of a contained side is stepped at its entry
      if (contained[side]) continue;
      if (requester_tx != null && requester_tx.beat_edge == at_cycle && !requester_tx.beat_of_abort)
        picks_may_lag[side] = 1;
      foreach (due[t]) due[t] = expiry_due(side_e'(side), t, at_cycle);
      tag = pick.step(due, 1'b1, hold);
      if (tag >= 0 && tags[side][tag].live) retire(side_e'(side), tag, at_cycle);
    end
  endfunction

  function int next_due(side_e egress, int pointer, bit quarantined, longint at_cycle);
    for (int step = 1; step <= NUM_TAGS; step++) begin
      int tag = (pointer + step) % NUM_TAGS;
      nk_tag_state state = tags[egress][tag];
      if ((quarantined ? state.quarantined : state.live) && state.expire_edge >= 0 &&
          at_cycle >= state.expire_edge)
        return tag;
    end
    return -1;
  endfunction

  function void retire(side_e egress, int tag, longint at_cycle);
    nk_tag_state state = tags[egress][tag];
    nk_tlp request = state.request.src;
    nk_tlp cpl = new();
    nk_expect entry;
    bit [31:0] none[4];
    cpl.fmt_type = FT_CPL;
    cpl.tc = request.tc;
    cpl.attr = request.attr;
    cpl.req_id = request.req_id;
    cpl.tag = request.tag;
    cpl.cpl_id = cfg[request.rx_side].bdf;
    cpl.status = CPL_CA;
    cpl.byte_count = 12'(state.remaining);
    cpl.lower_addr = state.next_lower;
    entry = new(EXP_LOCAL_CPL, request.rx_side, request, cpl);
    entry.late_parts = state.late_parts;
    state.late_parts.delete();
    // the earliest cycle the bridge may have applied it, for the ordering check
    entry.expiry_edge = (state.expire_edge >= 0 && state.expire_edge < at_cycle) ?
        state.expire_edge : at_cycle;
    // The expiry is applied no earlier than a lone tag's would be, nor before the containment
    // that retires it.
    sb.ledger.quarantine(egress, tag, quarantine_end_bound(egress, (state.expire_edge >= 0 &&
                                                           state.expire_edge < at_cycle) ?
                                                           state.expire_edge : at_cycle),
                         $sformatf("retired at %0d", at_cycle));
    nk_report::debug("model", $sformatf(
                     "tag %0d of %s TX expires at %0d", tag, side_name(egress), at_cycle));
    request.model_expiry = at_cycle;
    npt_timeouts[egress]++;
    log_error(ERR_CPL_TIMEOUT, request.rx_side, none, 0, at_cycle);
    release_tag(egress, tag, 1);
    writes_due[egress]++;
    sb.expect_timeout(entry);
  endfunction

  // Timeout completions of each tracker that the requester's local request unit may still
  // have to write, paced as slowly as its turns allow. Right after a timeout write, a cycle
  // in which one of the requester's own answers may be queued goes to that answer, and the
  // candidate of the tracker is held back in it.
  int unsigned writes_due[2];
  bit wrote_last[2];

  function void pace_timeout_writes(longint at_cycle);
    for (int side = 0; side < 2; side++) begin
      if (writes_due[side] == 0) begin
        wrote_last[side] = 0;
        continue;
      end
      if (wrote_last[side] && sb.local_request_waiting(other_side(side_e'(side)), at_cycle)) begin
        wrote_last[side] = 0;
        expiry_held(side_e'(side), at_cycle);
      end else begin
        writes_due[side]--;
        wrote_last[side] = 1;
      end
    end
  endfunction

  // While a side is contained, every beat that the requester's TX port sends of a TLP other
  // than a CA completion may leave LC without room for the next timeout write, so it counts
  // as a held expiry of the tracker toward the side. The ports do not show LC itself.
  function void hold_for_full_lc(longint at_cycle);
    for (int side = 0; side < 2; side++) begin
      nk_tx_monitor requester_tx = sb.monitor[other_side(side_e'(side))];
      if (!contained[side] || requester_tx == null) continue;
      if (requester_tx.beat_edge == at_cycle && !requester_tx.beat_of_abort)
        expiry_held(side_e'(side), at_cycle);
    end
  endfunction

  // the tracker's registers, the timeout report and a waiting exit settle a cycle later
  function void expiry_held(side_e egress, longint at_cycle);
    picks_may_lag[egress] = 1;
    if (tags_settle[egress] >= at_cycle) tags_settle[egress]++;
    if (timeout_settle >= at_cycle) timeout_settle++;
    for (int side = 0; side < 2; side++) if (contained[side]) contain_held[side]++;
  endfunction

  // ---------------------------------------------------------------------------------------
  // errors

  static function err_sev_e severity(err_type_e etype);
    case (etype)
      ERR_MALFORMED, ERR_OVERSIZE: return SEV_FATAL;
      ERR_CPL_STATUS, ERR_CPL_UNEXPECTED, ERR_CPL_LATE, ERR_CPL_MISMATCH, ERR_CONTAINED_DROP,
          ERR_BME_DROP, ERR_CFG_MISMATCH:
      return SEV_COR;
      ERR_LINK_DOWN: return SEV_NONE;
      default: return SEV_NONFATAL;
    endcase
  endfunction

  // One error report. The header is the TLP's as it arrived, or zero for reports that
  // have none. hdr_known is clear for reports whose logged header is not defined.
  function void log_error(err_type_e etype, side_e side, bit [31:0] hdr[4], bit hdr_known,
                          longint at_cycle, bit raise_irq = 1, bit pfx_valid = 0,
                          bit [31:0] pfx = 0);
    nk_err_candidate_t candidate;
    err_sev_e level = severity(etype);
    longint set_before = err_set_edge[etype];
    side_e side_before = err_set_side[etype];
    nk_report::debug("model", $sformatf(
                     "error %0d reported on %s at %0d", etype, side_name(side), at_cycle));
    sb.coverage.sample_error(etype, side);
    status_before(etype, at_cycle);
    err_status[etype] = 1;
    err_count[etype]++;
    err_set_edge[etype] = at_cycle;
    err_set_side[etype] = side;
    if (err_mask[etype]) return;
    if (level != SEV_NONE) report_edges[side][level].push_back(at_cycle);
    if (raise_irq) error_irq(etype, side, at_cycle, set_before, side_before);
    // the configuration mismatch is logged with the host but acts on both sides
    if (etype == ERR_CFG_MISMATCH) begin
      report_edges[other_side(side)][level].push_back(at_cycle);
      if (raise_irq) error_irq(etype, other_side(side), at_cycle, set_before, side_before);
    end
    candidate.etype = etype;
    candidate.side = side;
    candidate.hdr = hdr;
    candidate.hdr_known = hdr_known;
    candidate.pfx_valid = pfx_valid;
    candidate.pfx = pfx_valid ? pfx : 32'h0;
    candidate.at_cycle = at_cycle;
    if (!first_valid) begin
      first_valid = 1;
      first_edge  = at_cycle;
      first_candidates.delete();
      first_candidates.push_back(candidate);
      first_tlp = reporting;
    end else if (behind_first_in_beat()) begin
      first_tlp = null;
    end else if (at_cycle - first_edge <= first_band && first_candidates.size() != 0) begin
      first_candidates.push_back(candidate);
    end
    if (level == SEV_FATAL && contain_on_fatal[side]) enter_containment(side, null);
  endfunction

  // ERR_STATUS as it was at the start of a cycle, kept per type from its first change in
  // that cycle
  bit err_start_value[NUM_ERR_TYPES];
  longint err_start_edge[NUM_ERR_TYPES];
  longint err_set_edge[NUM_ERR_TYPES];
  side_e err_set_side[NUM_ERR_TYPES];
  longint err_clear_edge[NUM_ERR_TYPES];
  // The model's report cycle is not the bridge's, so a report this close to a clear of its
  // status bit, or to a report of its type on the other side, may or may not find it clear.
  localparam int ERR_STATUS_BAND = 16;

  function void status_before(err_type_e etype, longint at_cycle);
    if (err_start_edge[etype] == at_cycle) return;
    err_start_edge[etype] = at_cycle;
    err_start_value[etype] = err_status[etype];
  endfunction

  function bit status_clear_at_start(err_type_e etype, longint at_cycle);
    return (err_start_edge[etype] == at_cycle) ? !err_start_value[etype] : !err_status[etype];
  endfunction

  // The error interrupt of a side is raised only by a report whose ERR_STATUS bit was clear
  // at the start of its cycle. Where the model cannot tell, the message may come or not.
  function void error_irq(err_type_e etype, side_e side, longint at_cycle, longint set_before,
                          side_e side_before);
    bit clear = status_clear_at_start(etype, at_cycle);
    bit open = err_uncertain[etype] ||
        err_clear_edge[etype] >= 0 && at_cycle - err_clear_edge[etype] <= ERR_STATUS_BAND ||
        etype == ERR_CPL_TIMEOUT && at_cycle < timeout_settle ||
        etype == ERR_CONTAINED_DROP && at_cycle < contained_drop_settle;
    if (!clear && side_before != side && set_before >= 0 &&
        at_cycle - set_before <= ERR_STATUS_BAND)
      open = 1;
    if (open) sb.optional_trigger(side, src_vec[side][IRQ_ERROR][4:0]);
    else if (clear) irq_trigger(side, IRQ_ERROR, at_cycle, null);
  endfunction

  // Reports of one side in one cycle give one pulse per severity, so reports close
  // together may share a pulse; the fewest pulses is the number of clusters.
  function void pulse_bounds(side_e side, err_sev_e level, output int unsigned fewest,
                             output int unsigned most);
    longint previous = -1000;
    fewest = 0;
    most   = pulses_open[side] ? 32'hFFFF_FFFF : report_edges[side][level].size();
    for (int i = 0; i < report_edges[side][level].size(); i++) begin
      if (report_edges[side][level][i] - previous > first_band) fewest++;
      previous = report_edges[side][level][i];
    end
  endfunction

  // A forwarded read was lost on the TX pins of a link going down, and its tag expired.
  function void lost_request_expired(nk_tlp request);
    bit [31:0] none[4];
    log_error(ERR_CPL_TIMEOUT, request.rx_side, none, 0, edge_now);
    npt_timeouts[other_side(request.rx_side)]++;
  endfunction

  // Ingress counters of TLPs flushed after they were counted as forwarded are not specified,
  // so once a flush happened they are no longer compared.
  bit counters_uncertain;

  // Reports whose count or timing the specification leaves open: per type, and the error
  // pulses of a side.
  bit err_uncertain[NUM_ERR_TYPES];
  bit pulses_open[2];
  bit first_uncertain;

  // Host containment declares overflow for the current epoch of every guest and for the
  // epoch of every guest that drains. The overflow interrupt goes to the host, which is
  // contained here, so whether it is sent is left open. Whether a draining epoch's completion
  // record was already in LP is known only when it shows up on H TX, so the scoreboard
  // settles that epoch's flag then.
  function void trk_declare_overflow();
    if (!trk.built) return;
    sb.optional_trigger(SIDE_H, src_vec[SIDE_H][IRQ_OVERFLOW][4:0]);
    foreach (trk.guests[g]) begin
      nk_trk_model own = trk.guests[g];
      nk_epoch_log current;
      if (g >= TRK_GUESTS) continue;
      own.overflow_sticky = 1;
      own.overflow_pending[own.epoch%2] = 1;
      current = own.log_of(own.epoch);
      current.overflow_possible = 1;
      current.overflow_certain = 1;

      foreach (own.logs[number]) begin
        nk_epoch_log log = own.logs[number];
        if (!log.closed || log.completed) continue;
        nk_report::debug("model", $sformatf(
                         "host contained while guest %0d epoch %0d drains", g, log.number));
        log.host_contained = edge_now;
        log.possible_before_contain = log.overflow_possible;
        log.overflow_possible = 1;
        // If the flush drops the record, its epoch interrupt is the only trace of its end.
        if (log.optional_irq_edge < 0) begin
          sb.optional_trigger(SIDE_H, src_vec[SIDE_H][epoch_source(g)][4:0]);
          log.optional_irq_edge = edge_now;
        end
        own.overflow_pending[log.number%2] = 1;
      end
    end
  endfunction

  // Pool full (TRK_OVF bit 4) is set when a write starts to wait for a bin. The model
  // vouches for the bit only while no write can have waited since reset or its last clear:
  // no predicted or possible wait, and the regions of every epoch not yet drained well
  // short of the pool.
  localparam int POOL_MARGIN = 64;
  bit pool_open;

  function bit pool_near_full();
    int unsigned held;
    if (trk.parked.size() != 0 || trk.stall_limit != 0) return 1;
    foreach (trk.guests[g])
      foreach (trk.guests[g].logs[number])
        if (!trk.guests[g].logs[number].completed) held += trk.guests[g].logs[number].regions.num();
    return held + POOL_MARGIN >= NUM_BINS;
  endfunction

  function void trk_discard(nk_epoch_log log);
    nk_report::debug("model", $sformatf(
                     "tracked write of guest %0d epoch %0d discarded", log.guest, log.number));
    trk.guests[log.guest].discard(log);
  endfunction

  // A write of one guest to a new region while the pool is full and another guest drains
  // waits for a bin that the other guest's drain frees.
  function void sample_bin_handover(nk_trk_model own, nk_epoch_log log, bit [45:0] region);
    int unsigned held;
    bit other_draining;
    if (log.regions.exists(region) || log.number != own.epoch) return;
    foreach (trk.guests[g]) begin
      nk_trk_model other = trk.guests[g];
      held += other.log_of(other.epoch).regions.num();
      foreach (other.logs[n])
      if (other.logs[n].closed && !other.logs[n].completed) begin
        held += other.logs[n].regions.num();
        if (g != own.guest && other.logs[n].regions.num() != 0) other_draining = 1;
      end
    end
    if (other_draining && held >= NUM_BINS) sb.coverage.sample_guest_event(nk_coverage::GUEST_BIN_HANDOVER);
  endfunction

  // ---------------------------------------------------------------------------------------
  // MSI-X

  function void irq_trigger(side_e side, irq_src_e source, longint at_cycle, nk_tlp cause);
    source_trigger(side, int'(source), at_cycle, cause);
  endfunction

  function void source_trigger(side_e side, int source, longint at_cycle, nk_tlp cause);
    int vector = src_vec[side][source][4:0];
    vector_trigger(side, vector, at_cycle, cause);
  endfunction

  function void vector_trigger(side_e side, int vector, longint at_cycle, nk_tlp cause,
                              bit doorbell = 0);
    sb.trigger(side, vector, at_cycle, cause, doorbell);
  endfunction

  function bit vector_masked(side_e side, int vector);
    return msix_vctrl[side][vector][0] || !cfg[side].msix_en || cfg[side].msix_fn_mask;
  endfunction

  function bit is_msix_addr(side_e side, bit [63:0] addr, output int vector);
    for (int v = 0; v < NUM_VEC; v++) begin
      if ((msix_addr_lo[side][v] != 0 || msix_addr_hi[side][v] != 0) && vector_addr(
              side, v
          ) == addr) begin
        vector = v;
        return 1;
      end
    end
    vector = -1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // register accesses

  function bit reg_access_ok(nk_tlp tlp);
    int unsigned length_dw = tlp.length_dw_any();
    if (length_dw == 1) return 1;
    if (length_dw == 2 && tlp.addr[2] == 0) return 1;
    return 0;
  endfunction

  // checks made at decode; the access itself waits for the register stage
  function void register_decide(nk_tlp tlp);
    if (!reg_access_ok(tlp)) begin
      if (tlp.is_mem_rd()) begin
        answer_locally(tlp, CPL_CA, ERR_REG_ACCESS, 1);
      end else begin
        error_for(tlp, ERR_REG_ACCESS);
        count(tlp.rx_side, CNT_DROP_P);
        sb.note_dropped(tlp);
      end
      tlp.note = "bad register access";
      return;
    end
    if (tlp.is_mem_wr() && tlp.payload_length_bad()) begin
      error_for_at_eop(tlp);
      count(tlp.rx_side, CNT_DROP_P);
      tlp.note = "bad register access";
      return;
    end
    tlp.note = "register access";
  endfunction

  // Register accesses of one cycle: reads see the registers as they were before either
  // write, then the host's write is applied and the chassis's after it.
  function void register_cycle(longint at_cycle);
    nk_tlp accesses[$];
    bit chassis_guest_en;
    for (int side = 0; side < 2; side++)
    foreach (inflight[i])
    if (inflight[i].rx_side == side && inflight[i].rx_time + 7 == at_cycle &&
            inflight[i].note == "register access")
      accesses.push_back(inflight[i]);
    if (nk_build::lanes > 1) begin
      register_beats(accesses, at_cycle);
      return;
    end
    foreach (accesses[i]) if (accesses[i].is_mem_rd()) register_read(accesses[i]);
    ring_now[SIDE_H]  = 0;
    ring_now[SIDE_C]  = 0;
    clear_now[SIDE_H] = 0;
    clear_now[SIDE_C] = 0;
    foreach (accesses[i]) begin
      if (!accesses[i].is_mem_wr()) continue;
      for (int k = 0; k < accesses[i].length_dw_any(); k++) begin
        bit [15:0] offset;
        bit [31:0] value;
        register_dword(accesses[i], k, offset, value);
        if (offset == R_DB_RING) ring_now[other_side(accesses[i].rx_side)] |= value;
        if (offset == R_DB_STATUS) clear_now[accesses[i].rx_side] |= value;
      end
    end
    release_held_writes(at_cycle);
    // GUEST_EN written by both sides: the chassis's value is written alone
    foreach (accesses[i]) begin
      if (!accesses[i].is_mem_wr() || accesses[i].rx_side != SIDE_C) continue;
      for (int k = 0; k < accesses[i].length_dw_any(); k++) begin
        bit [15:0] offset;
        bit [31:0] value;
        register_dword(accesses[i], k, offset, value);
        if (offset == R_GUEST_EN && write_enables[0]) chassis_guest_en = 1;
      end
    end
    foreach (accesses[i]) begin
      if (!accesses[i].is_mem_wr()) continue;
      for (int k = 0; k < accesses[i].length_dw_any(); k++) begin
        bit [15:0] offset;
        bit [31:0] value;
        register_dword(accesses[i], k, offset, value);
        if (chassis_guest_en && trk.built && accesses[i].rx_side == SIDE_H &&
            offset == R_GUEST_EN)
          continue;
        write_from = accesses[i].rx_side;
        reg_write(accesses[i].rx_side, offset, value, write_enables, accesses[i]);
      end
    end
  endfunction

  // x16 build: up to four accesses in one cycle, host low, host high, chassis low, chassis
  // high, each seeing the writes before it. Held window writes are released ahead of them,
  // but a read does not see a release of its own cycle, so the model does not vouch for a
  // read of a released register in that cycle.
  bit [MAX_GUESTS-1:0] beat_cut;
  bit read_blurred;
  bit defer_unmask;

  function void register_beats(nk_tlp accesses[$], longint at_cycle);
    bit chassis_guest_en;
    bit [15:0] released[$];
    int per_side[2];
    foreach (accesses[i]) per_side[accesses[i].rx_side]++;
    if (accesses.size() != 0) sb.coverage.sample_reg_cycle(per_side[SIDE_H], per_side[SIDE_C]);
    ring_now[SIDE_H]  = 0;
    ring_now[SIDE_C]  = 0;
    clear_now[SIDE_H] = 0;
    clear_now[SIDE_C] = 0;
    foreach (accesses[i]) begin
      if (!accesses[i].is_mem_wr()) continue;
      for (int k = 0; k < accesses[i].length_dw_any(); k++) begin
        bit [15:0] offset;
        bit [31:0] value;
        register_dword(accesses[i], k, offset, value);
        if (offset == R_DB_RING) ring_now[other_side(accesses[i].rx_side)] |= value;
        if (offset == R_DB_STATUS) clear_now[accesses[i].rx_side] |= value;
        if (offset == R_GUEST_EN && write_enables[0] && accesses[i].rx_side == SIDE_C)
          chassis_guest_en = 1;
      end
    end
    foreach (held_writes[i])
      if (held_writes[i].release_edge == at_cycle) released.push_back(held_writes[i].offset);
    release_held_writes(at_cycle);

    // A second cut of a guest from the same side's beat, by CUT, GUEST_CUT or an own-enable
    // clear, finds the guest draining, as it would one cycle later. Two CONTAIN writes of a
    // beat act as one write of the bytes that win, and a doorbell unmask raises its interrupt
    // only if the bit is still unmasked at the end of the cycle.
    defer_unmask = 1;
    for (int side = 0; side < 2; side++) begin
      bit [MAX_GUESTS-1:0] cut_before;
      bit [31:0] contain_value;
      bit [3:0] contain_enables;
      int contain_last = -1;
      int contain_writes;
      bit [31:0] mask_before = db_mask[side];
      nk_tlp mask_cause;
      foreach (accesses[i]) begin
        if (accesses[i].rx_side != side || !accesses[i].is_mem_wr()) continue;
        for (int k = 0; k < accesses[i].length_dw_any(); k++) begin
          bit [15:0] offset;
          bit [31:0] value;
          register_dword(accesses[i], k, offset, value);
          if (offset == R_DB_MASK) mask_cause = accesses[i];
          if (offset != R_ERR_CONTAIN) continue;
          for (int b = 0; b < 4; b++) if (write_enables[b]) contain_value[8*b+:8] = value[8*b+:8];
          contain_enables |= write_enables;
          contain_last = i;
          contain_writes++;
        end
      end
      foreach (trk.guests[g]) cut_before[g] = trk.guests[g].last_cut_edge == at_cycle;
      beat_cut = 0;
      foreach (accesses[i]) begin
        if (accesses[i].rx_side != side) continue;
        if (accesses[i].is_mem_rd()) begin
          for (int k = 0; k < accesses[i].length_dw_any(); k++)
            if (16'(accesses[i].addr[15:0] + 4 * k) inside {released}) read_blurred = 1;
          register_read(accesses[i]);
          read_blurred = 0;
          continue;
        end
        if (!accesses[i].is_mem_wr()) continue;
        for (int k = 0; k < accesses[i].length_dw_any(); k++) begin
          bit [15:0] offset;
          bit [31:0] value;
          register_dword(accesses[i], k, offset, value);
          if (chassis_guest_en && trk.built && accesses[i].rx_side == SIDE_H &&
              offset == R_GUEST_EN)
            continue;
          if (offset == R_ERR_CONTAIN && contain_writes > 1) begin
            if (i != contain_last) continue;
            value = contain_value;
            write_enables = contain_enables;
          end
          write_from = accesses[i].rx_side;
          reg_write(accesses[i].rx_side, offset, value, write_enables, accesses[i]);
        end
        foreach (trk.guests[g])
          if (trk.guests[g].last_cut_edge == at_cycle && !cut_before[g]) beat_cut[g] = 1;
      end
      beat_cut = 0;
      for (int i = 0; i < NUM_DOORBELL; i++)
        if (mask_before[i] && !db_mask[side][i] && db_status[side][i])
          vector_trigger(side_e'(side), db_vec[side][i][4:0], edge_now, mask_cause, 1);
    end
    defer_unmask = 0;
  endfunction

  // one dword of a register write, with the disabled bytes of the value zero
  function void register_dword(nk_tlp tlp, int k, output bit [15:0] offset,
                               output bit [31:0] value);
    bit [3:0] enables = (k == 0) ? tlp.first_be : tlp.last_be;
    offset = 16'(tlp.addr[15:0] + 4 * k);
    for (int b = 0; b < 4; b++) value[8*b+:8] = enables[b] ? tlp.payload[4*k+b] : 8'h00;
    write_enables = enables;
  endfunction

  function void register_read(nk_tlp tlp);
    nk_tlp cpl = make_local_cpl(tlp, CPL_SC, 1);
    nk_expect entry;
    bit [31:0] known;
    cpl.length = 10'(tlp.length_dw_any());
    for (int i = 0; i < tlp.length_dw_any(); i++) begin
      bit [31:0] value;
      probes_now.delete();
      value = reg_read(tlp.rx_side, 16'(tlp.addr[15:0] + 4 * i), known);
      if (read_blurred) known = 0;
      for (int b = 0; b < 4; b++) cpl.payload.push_back(value[8*b+:8]);
      note_trk_read(cpl, i, 16'(tlp.addr[15:0] + 4 * i));
      sb.note_read_mask(cpl, i, known);
      foreach (probes_now[k]) begin
        probes_now[k].dword = i;
        exit_probes[cpl.id].push_back(probes_now[k]);
      end
    end
    entry = new(EXP_LOCAL_CPL, tlp.rx_side, tlp, cpl);
    entry.queued_edge = edge_now;
    count(tlp.rx_side, CNT_LOCAL_CPL);
    sb.expect_local(entry);
  endfunction

  function void note_trk_read(nk_tlp cpl, int dword, bit [15:0] offset);
    nk_trk_probe_t probe;
    if (!trk.built || offset < R_TRK_CTRL) return;
    if (offset == R_GUEST_EN || offset == R_GUEST_OVERRUN) begin
      probe.guest = 0;
      probe.field = offset;
    end else if (offset < R_GUEST_EN) begin
      probe.guest = (offset - R_TRK_CTRL) / TRK_BANK_STRIDE;
      probe.field = offset - 16'(probe.guest * TRK_BANK_STRIDE);
      if (probe.guest >= TRK_GUESTS || !(probe.field inside {R_EPOCHS_CNT, R_EPOCH, R_TRK_OVF}))
        return;
    end else return;
    probe.cpl = cpl;
    probe.dword = dword;
    probe.applied = edge_now;
    if (probe.field == R_EPOCHS_CNT) watch_epochs_read(probe);
    trk_probes.push_back(probe);
    while (trk_probes.size() != 0 && trk_probes[0].applied < edge_now - 16)
      void'(trk_probes.pop_front());
  endfunction

  function bit [31:0] probe_value(nk_trk_probe_t probe);
    bit [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = probe.cpl.payload[4*probe.dword+b];
    return value;
  endfunction

  function void set_probe_value(nk_trk_probe_t probe, bit [31:0] value);
    for (int b = 0; b < 4; b++) probe.cpl.payload[4*probe.dword+b] = value[8*b+:8];
  endfunction

  // Reads applied after a cut that the model refused and then found taken see the new epoch,
  // no overrun from it and, for an own-enable clear, the enable cleared.
  function void correct_trk_reads(int unsigned g, longint at_cycle, bit overrun_before,
                                  bit by_clear);
    foreach (trk_probes[i]) begin
      nk_trk_probe_t probe = trk_probes[i];
      bit [31:0] value = probe_value(probe);
      if (probe.applied <= at_cycle) continue;
      if (probe.field == R_GUEST_EN) begin
        if (by_clear) value[g] = 0;
      end else if (probe.field == R_GUEST_OVERRUN) value[g] = overrun_before;
      else if (probe.guest != g) continue;
      else if (probe.field == R_EPOCH) value++;
      else if (probe.field == R_TRK_OVF) value[1] = overrun_before;
      set_probe_value(probe, value);
    end
  endfunction

  // value of a register and the bits of it that the model can vouch for
  function bit [31:0] reg_read(side_e side, bit [15:0] offset, output bit [31:0] known);
    bit [15:0] base;
    int index;
    known = '1;
    offset[1:0] = 0;
    if (offset == R_ID) return ID_VALUE;
    if (offset == R_BUILD) return {29'h0, nk_build::lanes > 1, segment_en, tracker_en};
    if (offset == R_STATUS) begin
      bit [2:0] mismatch = mismatch_bits();
      bit host_bit = contained_bit(SIDE_H, 4, known);
      bit chassis_bit = contained_bit(SIDE_C, 5, known);
      return {
        26'h0,
        chassis_bit,
        host_bit,
        mismatch[2],
        mismatch[1],
        cfg[SIDE_C].link_up,
        cfg[SIDE_H].link_up
      };
    end
    if (offset >= R_CNT_H && offset < R_CNT_H + 16'h80) begin
      side_e bank = (offset >= R_CNT_C) ? SIDE_C : SIDE_H;
      if (counters_uncertain) known = 0;
      return counters[bank][(offset-((bank==SIDE_C)?R_CNT_C : R_CNT_H))/4];
    end
    if (offset >= R_CDROP_H && offset < R_CDROP_C + 16'h8) begin
      side_e bank = (offset >= R_CDROP_C) ? SIDE_C : SIDE_H;
      int index = (offset - ((bank == SIDE_C) ? R_CDROP_C : R_CDROP_H)) / 4;
      if (cdrop_open[bank][index] || edge_now < cdrop_settle[bank]) known = 0;
      return cdrop[bank][index];
    end
    for (int s = 0; s < 2; s++) begin
      base = xlat_block(side_e'(s));
      if (offset >= base && offset < base + 16'h400)
        return xlat_read(side_e'(s), offset - base, known);
    end
    for (int s = 0; s < 2; s++) begin
      base = npt_block(side_e'(s));
      if (offset >= base && offset < base + 16'h100) begin
        if (edge_now < tags_settle[s] && offset - base inside {N_LIVE, N_TMO_CNT, N_LATE_CNT})
          known = 0;
        if (late_uncertain[s] && offset - base == N_LATE_CNT) known = 0;
        if (timeouts_uncertain[s] && offset - base == N_TMO_CNT) known = 0;
        case (offset - base)
          N_PRESCALE: return {8'h0, npt_prescale[s][23:0]};
          N_LIMIT: return {24'h0, npt_limit[s][7:0]};
          N_LIVE: return live_tags(side_e'(s));
          N_LATE_CNT: return npt_late[s];
          N_UNEXP_CNT: return npt_unexpected[s];
          N_TMO_CNT: return npt_timeouts[s];
          default: return 0;
        endcase
      end
    end
    if (offset == R_ERR_STATUS) begin
      for (int t = 0; t < NUM_ERR_TYPES; t++) if (err_uncertain[t]) known[t] = 0;
      if (edge_now < timeout_settle) known[ERR_CPL_TIMEOUT] = 0;
      if (edge_now < contained_drop_settle) known[ERR_CONTAINED_DROP] = 0;
      return err_status;
    end
    if (offset == R_ERR_MASK) return err_mask;
    if (offset == R_ERR_FIRST_INFO) begin
      if (first_uncertain) known = 0;
      if (!first_valid) return 0;
      if (first_candidates.size() > 1) known = 0;
      return {
        1'b1, 21'h0, first_candidates[0].pfx_valid, first_candidates[0].side, 3'h0,
        first_candidates[0].etype
      };
    end
    if (offset == R_ERR_FIRST_PFX) begin
      if (!first_valid || first_uncertain) begin
        known = 0;
        return first_valid ? first_candidates[0].pfx : 0;
      end
      if (first_candidates.size() > 1 || !first_candidates[0].hdr_known) known = 0;
      return first_candidates[0].pfx;
    end
    if (offset >= R_ERR_FIRST_HDR && offset < R_ERR_FIRST_HDR + 16) begin
      if (!first_valid || first_uncertain) begin
        known = 0;
        return first_valid ? first_candidates[0].hdr[(offset-R_ERR_FIRST_HDR)/4] : 0;
      end
      if (first_candidates.size() > 1 || !first_candidates[0].hdr_known) known = 0;
      return first_candidates[0].hdr[(offset-R_ERR_FIRST_HDR)/4];
    end
    if (offset >= R_ERR_CNT && offset < R_ERR_CNT + 4 * NUM_ERR_TYPES) begin
      int etype = (offset - R_ERR_CNT) / 4;
      if (err_uncertain[etype]) known = 0;
      if (etype == ERR_CPL_TIMEOUT && edge_now < timeout_settle) known = 0;
      if (etype == ERR_CONTAINED_DROP && edge_now < contained_drop_settle) known = 0;
      return err_count[etype];
    end
    if (offset == R_ERR_CONTAIN) begin
      bit host_bit = contained_bit(SIDE_H, 0, known);
      bit chassis_bit = contained_bit(SIDE_C, 1, known);
      return {
        26'h0, contain_on_fatal[SIDE_C], contain_on_fatal[SIDE_H], 2'b00, chassis_bit, host_bit
      };
    end
    if (offset >= R_TRK_CTRL && offset <= R_TRK_SET_LAST) return trk_read(offset, known);
    if (offset == R_DB_STATUS) return db_status[side];
    if (offset == R_DB_MASK) return db_mask[side];
    if (offset == R_DB_RING) return 0;
    if (offset >= R_SPAD_OWN && offset < R_SPAD_OWN + 4 * NUM_SPAD)
      return spad[side][(offset-R_SPAD_OWN)/4];
    if (offset >= R_SPAD_PEER && offset < R_SPAD_PEER + 4 * NUM_SPAD)
      return spad[other_side(side)][(offset-R_SPAD_PEER)/4];
    if (offset >= R_MSIX_TABLE && offset < R_MSIX_TABLE + 16 * NUM_VEC) begin
      index = (offset - R_MSIX_TABLE) / 16;
      case ((offset - R_MSIX_TABLE) % 16)
        0: return {msix_addr_lo[side][index][31:2], 2'b00};
        4: return msix_addr_hi[side][index];
        8: return msix_data[side][index];
        default: return {31'h0, msix_vctrl[side][index][0]};
      endcase
    end
    if (offset == R_MSIX_PBA) begin
      bit [31:0] pending;
      for (int v = 0; v < NUM_VEC; v++)
      pending[v] = sb.triggers[side][v].size() != 0 && vector_masked(side_e'(side), v);
      known = '0;
      return pending;
    end
    if (offset >= R_PASID_H && offset < R_PASID_C + 16 * NUM_PASID) return pasid_read(offset);
    if (offset >= R_MSIX_SRC_VEC && offset < R_MSIX_SRC_VEC + 4 * IRQ_SOURCES)
      return {27'h0, src_vec[side][(offset-R_MSIX_SRC_VEC)/4][4:0]};
    if (offset >= R_MSIX_DB_VEC && offset < R_MSIX_DB_VEC + 4 * NUM_DOORBELL)
      return {27'h0, db_vec[side][(offset-R_MSIX_DB_VEC)/4][4:0]};
    return 0;
  endfunction

  function bit [31:0] xlat_read(side_e side, bit [15:0] offset, output bit [31:0] known);
    return xlat_value(side, offset, known);
  endfunction

  // x16 build: beats from each CTRL write of the window, applied 7 cycles after it arrived,
  // to a posted write through it. Writes that arrive before the CTRL write is applied are
  // kept until it is.
  nk_window_write_t window_writes[$];

  function void note_window_write(side_e side, int window, longint rx_time);
    nk_window_write_t write;
    if (nk_build::lanes == 1) return;
    foreach (commits[side][window][i])
      if (commits[side][window][i].arrival <= edge_now)
        sb.coverage.sample_commit_gap(rx_time - (commits[side][window][i].arrival - 7));
    while (window_writes.size() != 0 && window_writes[0].rx_time + 8 < edge_now)
      void'(window_writes.pop_front());
    write.side = side;
    write.window = window;
    write.rx_time = rx_time;
    window_writes.push_back(write);
  endfunction

  // commit of the window in progress in this cycle, or -1
  // In the x16 build an access after the CTRL write in the same cycle sees the commit.
  function int commit_in_progress(side_e side, int w, longint at_cycle);
    foreach (commits[side][w][i])
      if ((at_cycle > commits[side][w][i].arrival ||
           nk_build::lanes > 1 && at_cycle == commits[side][w][i].arrival) &&
          at_cycle <= commits[side][w][i].start + 4)
        return i;
    return -1;
  endfunction

  // Cycle in which a write to the window applied now reaches the shadow, or -1 when it is
  // applied at once. A chassis write in the cycle of a host CTRL write is held by that commit.
  function longint held_release(side_e side, int w);
    longint release_edge = -1;
    foreach (commits[side][w][i]) begin
      nk_commit_t commit = commits[side][w][i];
      bit holds = edge_now > commit.arrival && edge_now <= commit.start + 4;
      if (write_from == SIDE_C && host_ctrl_edge[side][w] == edge_now &&
          commit.arrival == edge_now)
        holds = 1;
      if (nk_build::lanes > 1 && commit.arrival == edge_now) holds = 1;
      if (holds && (release_edge < 0 || commit.start + 5 < release_edge))
        release_edge = commit.start + 5;
    end
    return release_edge;
  endfunction

  function void release_held_writes(longint at_cycle);
    for (int i = 0; i < held_writes.size(); i++) begin
      nk_held_write_t held = held_writes[i];
      if (held.release_edge != at_cycle) continue;
      shadow_write(held.side, held.offset, held.value, held.enables);
      held_writes.delete(i);
      i--;
    end
    foreach (commits[side, w])
      while (commits[side][w].size() != 0 && commits[side][w][0].start + 4 < at_cycle - 1)
        void'(commits[side][w].pop_front());
  endfunction

  function bit [31:0] xlat_value(side_e side, bit [15:0] offset, output bit [31:0] known);
    known = '1;
    if (offset < 16'h100) begin
      int w = offset / 32;
      nk_window_t win = shadow[side][w];
      case (offset % 32)
        W_BASE_LO: return {win.base[31:12], 12'h000};
        W_BASE_HI: return win.base[63:32];
        W_LIMIT_LO: return {win.limit[31:12], 12'hFFF};
        W_LIMIT_HI: return win.limit[63:32];
        W_XLAT_LO: return {win.xlat[31:12], 12'h000};
        W_XLAT_HI: return win.xlat[63:32];
        W_CTRL: begin
          // The register reference does not say what the shift of window 0 reads without
          // the segment table, so it is not compared there.
          if (w == 0 && !segment_en) known = ~32'h0000_3F00;
          return shadow[side][w].ctrl;
        end
        default: begin
          known = 32'h1;
          return 32'(commit_in_progress(side, w, edge_now) >= 0);
        end
      endcase
    end
    if (offset < 16'h200) begin
      int index = (offset - 16'h100) / 8;
      // nor what the segment table reads when it is not built
      if (!segment_en) known = '0;
      if (offset[2] == 0) return {seg_lo[side][index][31:12], 11'h0, seg_lo[side][index][0]};
      return seg_hi[side][index];
    end
    if (offset < 16'h280) return rid_entry[side][(offset-16'h200)/4];
    if (offset == X_RID_VALID) return rid_valid[side];
    if (offset == X_XCTRL) return xctrl[side] & (XCTRL_RID | XCTRL_PASID);
    if (offset == X_PASID_VALID) return pasid_valid[side];
    return 0;
  endfunction

  function bit [31:0] pasid_read(bit [15:0] offset);
    side_e side = (offset >= R_PASID_C) ? SIDE_C : SIDE_H;
    int index = (offset - ((side == SIDE_C) ? R_PASID_C : R_PASID_H)) / 16;
    case ((offset - ((side == SIDE_C) ? R_PASID_C : R_PASID_H)) % 16)
      P_SRC: return pasid_src[side][index];
      P_RID: return pasid_rid[side][index];
      P_XLAT: return pasid_xlat[side][index];
      default: return 0;
    endcase
  endfunction

  // Table writes apply in the register stage, ahead of the decisions of that cycle.
  function void pasid_write(bit [15:0] offset, bit [31:0] value, bit [3:0] enables);
    side_e side = (offset >= R_PASID_C) ? SIDE_C : SIDE_H;
    int index = (offset - ((side == SIDE_C) ? R_PASID_C : R_PASID_H)) / 16;
    bit [31:0] xlat_keep = 32'h000F_FFFF;
    if (side == SIDE_C && tracker_en) xlat_keep |= 32'h0700_0000;
    xlat_change_edge[side] = edge_now;
    change_band[side] = translate_band;
    case ((offset - ((side == SIDE_C) ? R_PASID_C : R_PASID_H)) % 16)
      P_SRC: pasid_src[side][index] = merge(pasid_src[side][index], value, enables) & 32'hF_FFFF;
      P_RID: pasid_rid[side][index] = merge(pasid_rid[side][index], value, enables) & 32'hFFFF;
      P_XLAT: pasid_xlat[side][index] = merge(pasid_xlat[side][index], value, enables) & xlat_keep;
      default: ;
    endcase
  endfunction

  // Bank 0 holds guest 0's registers and the shared ones, and bank g (1 to 7) guest g's
  // registers, with the shared ones reading 0. The guest set registers follow the banks.
  function bit [31:0] trk_read(bit [15:0] offset, output bit [31:0] known);
    int unsigned g;
    bit [15:0] field;
    nk_trk_model own;
    known = '1;
    if (!trk.built) return 0;
    if (offset >= R_GUEST_EN) begin
      bit [MAX_GUESTS-1:0] bits;
      case (offset)
        R_GUEST_EN: return 32'(guest_enables());
        R_TIMER_GUESTS: return 32'(trk.timer_guests);
        R_GUEST_OVF: begin
          known = 0;
          foreach (trk.guests[i]) bits[i] = trk.guests[i].overflow_sticky;
          return 32'(bits);
        end
        R_GUEST_OVERRUN: begin
          foreach (trk.guests[i]) bits[i] = trk.guests[i].cut_overrun;
          return 32'(bits);
        end
        R_GUEST_DRAINING: begin
          known = 0;
          foreach (trk.guests[i]) bits[i] = trk.guests[i].draining();
          return 32'(bits);
        end
        default: return 0;
      endcase
    end
    g = (offset - R_TRK_CTRL) / TRK_BANK_STRIDE;
    field = offset - 16'(g * TRK_BANK_STRIDE);
    if (field > R_TRK_LAST) return 0;
    if (g >= TRK_GUESTS) return 0;
    own = trk.guests[g];
    if (g != 0 && field inside {R_TRK_CTRL, [R_TIMER_LO : R_STALL_LIMIT], R_POOLFULL_CNT})
      return 0;
    case (field)
      R_TRK_CTRL: return {31'h0, trk.enable};
      R_TRK_STATUS: begin
        known = 32'h4;
        return {29'h0, own.epoch[0], 2'b00};
      end
      R_RING_BASE_LO: return {own.ring_base[31:4], 4'h0};
      R_RING_BASE_HI: return own.ring_base[63:32];
      R_RING_SIZE: return own.ring_size;
      R_RING_CONS: return own.ring_cons;
      R_RING_PROD: begin
        known = 0;
        return own.producer;
      end
      R_CREC_ADDR_LO: return {own.crec_addr[31:5], 5'h0};
      R_CREC_ADDR_HI: return own.crec_addr[63:32];
      R_PIDX_ADDR_LO: return {own.pidx_addr[31:2], 2'h0};
      R_PIDX_ADDR_HI: return own.pidx_addr[63:32];
      R_CUT: return 0;
      R_EPOCH: return own.epoch;
      R_TIMER_LO: begin
        known = 0;
        return trk.timer_at(edge_now) [31:0];
      end
      R_TIMER_HI: begin
        known = 0;
        return trk.timer_at(edge_now) [63:32];
      end
      R_TIMER_LOAD_LO: return trk.load_lo;
      R_TIMER_LOAD_HI: begin
        known = 0;
        return 0;
      end
      R_CMP_LO: return trk.compare[31:0];
      R_CMP_HI: return trk.compare[63:32];
      R_TIMER_CTRL: return {31'h0, trk.compare_cut};
      R_CUT_PERIOD: return trk.cut_period;
      R_STALL_LIMIT: return trk.stall_limit;
      R_TRK_OVF: begin
        bit pool_full = (g == 0) && trk.pool_full_sticky;
        known = (g != 0 || !pool_open) ? 32'h12 : 32'h2;
        return {
          27'h0,
          pool_full,
          own.overflow_pending[1],
          own.overflow_pending[0],
          own.cut_overrun,
          own.overflow_sticky
        };
      end
      // After a host containment the record's LP entry is known only from the reads.
      R_EPOCHS_CNT: begin
        if (own.contained_drain() != null) known = 0;
        return own.epochs_count;
      end
      // counted when the records leave, so known only once the guest's drains are over
      R_RECORDS_CNT: begin
        if (own.records_open || own.draining()) known = 0;
        return own.records_count;
      end
      R_DISCARD_CNT: begin
        if (own.discards_open || !trk.discards_settled(edge_now)) known = 0;
        return own.discards;
      end
      default: begin
        known = 0;
        return 0;
      end
    endcase
  endfunction

  function bit [31:0] merge(bit [31:0] old_value, bit [31:0] value, bit [3:0] enables);
    bit [31:0] result = old_value;
    for (int b = 0; b < 4; b++) if (enables[b]) result[8*b+:8] = value[8*b+:8];
    return result;
  endfunction

  function void reg_write(side_e side, bit [15:0] offset, bit [31:0] value, bit [3:0] enables,
                          nk_tlp cause);
    bit [15:0] base;
    bit [31:0] bytes_mask;
    offset[1:0] = 0;
    for (int b = 0; b < 4; b++) bytes_mask[8*b+:8] = {8{enables[b]}};
    if (enables == 0) return;
    if (offset >= R_CNT_H && offset < R_CNT_H + 16'h80) begin
      side_e bank = (offset >= R_CNT_C) ? SIDE_C : SIDE_H;
      counters[bank][(offset-((bank==SIDE_C)?R_CNT_C : R_CNT_H))/4] = 0;
      return;
    end
    if (offset >= R_CDROP_H && offset < R_CDROP_C + 16'h8) begin
      side_e bank = (offset >= R_CDROP_C) ? SIDE_C : SIDE_H;
      int index = (offset - ((bank == SIDE_C) ? R_CDROP_C : R_CDROP_H)) / 4;
      cdrop[bank][index] = 0;
      cdrop_open[bank][index] = 0;
      return;
    end
    for (int s = 0; s < 2; s++) begin
      base = xlat_block(side_e'(s));
      if (offset >= base && offset < base + 16'h400) begin
        xlat_write(side_e'(s), offset - base, value, enables);
        return;
      end
    end
    for (int s = 0; s < 2; s++) begin
      base = npt_block(side_e'(s));
      if (offset >= base && offset < base + 16'h100) begin
        case (offset - base)
          N_PRESCALE: begin
            npt_prescale[s] = merge(npt_prescale[s], value, enables) & 32'hFF_FFFF;
            tick_base[s] = edge_now;
            sb.ledger.timeout_changed(side_e'(s), edge_now);
          end
          N_LIMIT: begin
            npt_limit[s] = merge(npt_limit[s], value, enables) & 32'hFF;
            sb.ledger.timeout_changed(side_e'(s), edge_now);
          end
          N_LATE_CNT: npt_late[s] = 0;
          N_UNEXP_CNT: npt_unexpected[s] = 0;
          N_TMO_CNT: npt_timeouts[s] = 0;
          default: ;
        endcase
        return;
      end
    end
    if (offset == R_ERR_STATUS) begin
      bit [31:0] cleared = value & bytes_mask & ERR_TYPES_MASK;
      for (int t = 0; t < NUM_ERR_TYPES; t++) begin
        if (!cleared[t]) continue;
        status_before(err_type_e'(t), edge_now);
        err_clear_edge[t] = edge_now;
      end
      err_status &= ~cleared;
      return;
    end
    if (offset == R_ERR_MASK) begin
      err_mask = merge(err_mask, value, enables) & ERR_TYPES_MASK;
      return;
    end
    if (offset == R_ERR_FIRST_INFO) begin
      if (value[31] && enables[3]) begin
        first_valid = 0;
        first_uncertain = 0;
        first_candidates.delete();
      end
      return;
    end
    if (offset >= R_ERR_CNT && offset < R_ERR_CNT + 4 * NUM_ERR_TYPES) begin
      err_count[(offset-R_ERR_CNT)/4] = 0;
      return;
    end
    if (offset == R_ERR_CONTAIN) begin
      bit [31:0] merged = merge(
          {
            26'h0,
            contain_on_fatal[SIDE_C],
            contain_on_fatal[SIDE_H],
            2'b00,
            contained[SIDE_C],
            contained[SIDE_H]
          },
          value,
          enables
      );
      for (int s = 0; s < 2; s++) begin
        if (merged[s]) enter_containment(side_e'(s), cause);
        else if (contained[s] && !exit_pending[s]) begin
          exit_pending[s] = 1;
          exit_write_edge[s] = edge_now;
          exit_ready[s] = -1;
        end
      end
      contain_on_fatal[SIDE_H] = merged[4];
      contain_on_fatal[SIDE_C] = merged[5];
      return;
    end
    if (offset >= R_TRK_CTRL && offset <= R_TRK_SET_LAST) begin
      trk_write(offset, value, enables, cause);
      return;
    end
    if (offset == R_DB_STATUS) begin
      db_status[side] &= ~(value & bytes_mask & ~ring_now[side]);
      return;
    end
    if (offset == R_DB_MASK) begin
      bit [31:0] unmasked = db_mask[side];
      db_mask[side] = merge(db_mask[side], value, enables);
      if (defer_unmask) return;
      unmasked &= ~db_mask[side];
      for (int i = 0; i < NUM_DOORBELL; i++)
      if (unmasked[i] && db_status[side][i])
        vector_trigger(side, db_vec[side][i][4:0], edge_now, cause, 1);
      return;
    end
    if (offset == R_DB_RING) begin
      side_e peer = other_side(side);
      bit [31:0] ring = value & bytes_mask;
      for (int i = 0; i < NUM_DOORBELL; i++) begin
        // a ring that meets the owner's clear of the bit sets it anew
        if (!ring[i] || (db_status[peer][i] && !clear_now[peer][i])) continue;
        db_status[peer][i] = 1;
        if (!db_mask[peer][i]) vector_trigger(peer, db_vec[peer][i][4:0], edge_now, cause, 1);
      end
      return;
    end
    if (offset >= R_SPAD_OWN && offset < R_SPAD_OWN + 4 * NUM_SPAD) begin
      int index = (offset - R_SPAD_OWN) / 4;
      spad[side][index] = merge(spad[side][index], value, enables);
      return;
    end
    if (offset >= R_SPAD_PEER && offset < R_SPAD_PEER + 4 * NUM_SPAD) begin
      int index = (offset - R_SPAD_PEER) / 4;
      side_e peer = other_side(side);
      spad[peer][index] = merge(spad[peer][index], value, enables);
      return;
    end
    if (offset >= R_MSIX_TABLE && offset < R_MSIX_TABLE + 16 * NUM_VEC) begin
      int index = (offset - R_MSIX_TABLE) / 16;
      case ((offset - R_MSIX_TABLE) % 16)
        0: msix_addr_lo[side][index] = merge(msix_addr_lo[side][index], value, enables) & ~32'h3;
        4: msix_addr_hi[side][index] = merge(msix_addr_hi[side][index], value, enables);
        8: msix_data[side][index] = merge(msix_data[side][index], value, enables);
        default: ;
      endcase
      case ((offset - R_MSIX_TABLE) % 16)
        0, 4, 8:
        sb.msix_entry_written(side, index, vector_addr(side, index), msix_data[side][index],
                              edge_now);
        default: begin
          bit was = msix_vctrl[side][index][0];
          msix_vctrl[side][index] = merge(msix_vctrl[side][index], value, enables) & 32'h1;
          if (msix_vctrl[side][index][0] != was)
            sb.msix_mask_changed(side, index, msix_vctrl[side][index][0], edge_now + 1);
        end
      endcase
      return;
    end
    if (offset >= R_PASID_H && offset < R_PASID_C + 16 * NUM_PASID) begin
      pasid_write(offset, value, enables);
      return;
    end
    if (offset >= R_MSIX_SRC_VEC && offset < R_MSIX_SRC_VEC + 4 * IRQ_SOURCES) begin
      int index = (offset - R_MSIX_SRC_VEC) / 4;
      src_vec[side][index] = merge(src_vec[side][index], value, enables) & 32'h1F;
      return;
    end
    if (offset >= R_MSIX_DB_VEC && offset < R_MSIX_DB_VEC + 4 * NUM_DOORBELL) begin
      int index = (offset - R_MSIX_DB_VEC) / 4;
      db_vec[side][index] = merge(db_vec[side][index], value, enables) & 32'h1F;
      return;
    end
  endfunction

  function void xlat_write(side_e side, bit [15:0] offset, bit [31:0] value, bit [3:0] enables);
    if (offset < 16'h100) begin
      int w = offset / 32;
      longint release_edge = held_release(side, w);
      if (offset % 32 == W_CTRL) begin
        nk_commit_t commit;
        commit.arrival = edge_now;
        commit.start = (release_edge < 0) ? edge_now : release_edge;
        commits[side][w].push_back(commit);
        foreach (window_writes[i])
          if (window_writes[i].side == side && window_writes[i].window == w)
            sb.coverage.sample_commit_gap(window_writes[i].rx_time - (edge_now - 7));
        if (write_from == SIDE_H) host_ctrl_edge[side][w] = edge_now;
      end
      if (release_edge >= 0) begin
        nk_held_write_t held;
        held.side = side;
        held.offset = offset;
        held.value = value;
        held.enables = enables;
        held.release_edge = release_edge;
        held_writes.push_back(held);
        return;
      end
      shadow_write(side, offset, value, enables);
      return;
    end
    xlat_table_write(side, offset, value, enables);
  endfunction

  function void shadow_write(side_e side, bit [15:0] offset, bit [31:0] value, bit [3:0] enables);
    begin
      int w = offset / 32;
      nk_window_t win = shadow[side][w];
      case (offset % 32)
        W_BASE_LO: win.base[31:0] = merge(win.base[31:0], value, enables) & 32'hFFFF_F000;
        W_BASE_HI: win.base[63:32] = merge(win.base[63:32], value, enables);
        W_LIMIT_LO: win.limit[31:0] = merge(win.limit[31:0], value, enables) | 32'h0000_0FFF;
        W_LIMIT_HI: win.limit[63:32] = merge(win.limit[63:32], value, enables);
        W_XLAT_LO: win.xlat[31:0] = merge(win.xlat[31:0], value, enables) & 32'hFFFF_F000;
        W_XLAT_HI: win.xlat[63:32] = merge(win.xlat[63:32], value, enables);
        W_CTRL: begin
          bit [31:0] ctrl = merge(windows[side][w].ctrl, value, enables);
          bit [31:0] keep = CTRL_ENABLE;
          if (side == SIDE_C && tracker_en) keep |= CTRL_TRACKED | CTRL_GUEST;
          if (w == 0 && segment_en) keep |= CTRL_SEGMENTED | 32'h0000_3F00;
          win.ctrl = ctrl & keep;
          save_prev(side, commit_band);
          windows[side][w] = win;
        end
        default: ;
      endcase
      shadow[side][w] = win;
    end
  endfunction

  function void xlat_table_write(side_e side, bit [15:0] offset, bit [31:0] value,
                                 bit [3:0] enables);
    if (offset < 16'h200) begin
      int index = (offset - 16'h100) / 8;
      save_prev(side, translate_band);
      if (offset[2] == 0)
        seg_lo[side][index] = merge(seg_lo[side][index], value, enables) & 32'hFFFF_F001;
      else seg_hi[side][index] = merge(seg_hi[side][index], value, enables);
      return;
    end
    if (offset < 16'h280) begin
      int index = (offset - 16'h200) / 4;
      xlat_change_edge[side] = edge_now;
      change_band[side] = translate_band;
      rid_entry[side][index] = merge(rid_entry[side][index], value, enables);
      return;
    end
    if (offset == X_RID_VALID) begin
      xlat_change_edge[side] = edge_now;
      change_band[side] = translate_band;
      rid_valid[side] = merge(rid_valid[side], value, enables);
    end
    if (offset == X_XCTRL) begin
      xlat_change_edge[side] = edge_now;
      change_band[side] = translate_band;
      xctrl[side] = merge(xctrl[side], value, enables) & (XCTRL_RID | XCTRL_PASID);
    end
    if (offset == X_PASID_VALID) begin
      xlat_change_edge[side] = edge_now;
      change_band[side] = translate_band;
      pasid_valid[side] = merge(pasid_valid[side], value, enables);
    end
  endfunction

  function void trk_write(bit [15:0] offset, bit [31:0] value, bit [3:0] enables, nk_tlp cause);
    int unsigned g;
    bit [15:0] field;
    nk_trk_model own;
    if (!trk.built) return;
    if (offset >= R_GUEST_EN) begin
      bit [MAX_GUESTS-1:0] valid = MAX_GUESTS'((1 << TRK_GUESTS) - 1);
      case (offset)
        R_GUEST_EN: set_guest_enables(MAX_GUESTS'(merge(32'(guest_enables()), value, enables)) & valid);
        R_GUEST_CUT: fire_cuts(MAX_GUESTS'(merge(32'h0, value, enables)) & valid, edge_now, 0);
        R_TIMER_GUESTS: trk.timer_guests = MAX_GUESTS'(merge(32'(trk.timer_guests), value, enables)) & valid;
        default: ;
      endcase
      return;
    end
    g = (offset - R_TRK_CTRL) / TRK_BANK_STRIDE;
    field = offset - 16'(g * TRK_BANK_STRIDE);
    if (g >= TRK_GUESTS || field > R_TRK_LAST) return;
    own = trk.guests[g];
    if (g != 0 && field inside {R_TRK_CTRL, [R_TIMER_LO : R_STALL_LIMIT], R_POOLFULL_CNT}) return;
    if (field inside {[R_RING_BASE_LO : R_RING_BASE_HI], [R_CREC_ADDR_LO : R_PIDX_ADDR_HI]})
      own.address_write(edge_now);
    case (field)
      R_TRK_CTRL: begin
        bit was = trk.enable;
        trk.enable = merge({31'h0, trk.enable}, value, enables) & 1;
        if (trk.enable != was) sb.tracking_switched(edge_now - TRACK_SWITCH_BAND, trk.enable);
      end
      R_RING_BASE_LO: own.ring_base[31:0] = merge(own.ring_base[31:0], value, enables) & ~32'hF;
      R_RING_BASE_HI: own.ring_base[63:32] = merge(own.ring_base[63:32], value, enables);
      R_RING_SIZE: own.ring_size = merge(own.ring_size, value, enables);
      R_RING_CONS: own.ring_cons = merge(own.ring_cons, value, enables);
      R_CREC_ADDR_LO: own.crec_addr[31:0] = merge(own.crec_addr[31:0], value, enables) & ~32'h1F;
      R_CREC_ADDR_HI: own.crec_addr[63:32] = merge(own.crec_addr[63:32], value, enables);
      R_PIDX_ADDR_LO: own.pidx_addr[31:0] = merge(own.pidx_addr[31:0], value, enables) & ~32'h3;
      R_PIDX_ADDR_HI: own.pidx_addr[63:32] = merge(own.pidx_addr[63:32], value, enables);
      R_CUT: if (value[0] && enables[0]) fire_cuts(MAX_GUESTS'(1) << g, edge_now, 0);
      R_TIMER_LOAD_LO: trk.load_lo = merge(trk.load_lo, value, enables);
      // the load reaches the timer one cycle after the write is applied
      R_TIMER_LOAD_HI: begin
        trk.timer_value = {merge(32'h0, value, enables), trk.load_lo};
        trk.timer_edge  = edge_now + 2;
      end
      R_CMP_LO: trk.compare[31:0] = merge(trk.compare[31:0], value, enables);
      R_CMP_HI: trk.compare[63:32] = merge(trk.compare[63:32], value, enables);
      R_TIMER_CTRL: trk.compare_cut = merge({31'h0, trk.compare_cut}, value, enables) & 1;
      R_CUT_PERIOD: trk.cut_period = merge(trk.cut_period, value, enables);
      R_STALL_LIMIT: begin
        trk.stall_limit = merge(trk.stall_limit, value, enables);
        // discards at the stall limit are not predicted
        if (trk.stall_limit != 0) foreach (trk.guests[i]) trk.guests[i].discards_open = 1;
      end
      R_TRK_OVF: begin
        bit [31:0] clear = value & {{8{enables[3]}}, {8{enables[2]}}, {8{enables[1]}}, {8{enables[0]}}};
        if (clear[0]) begin
          own.overflow_sticky = 0;
          own.ovf_clear_edge  = edge_now;
        end
        if (clear[1]) own.cut_overrun = 0;
        if (clear[4] && g == 0) begin
          trk.pool_full_sticky = 0;
          pool_open = pool_near_full();
          sb.pool_status_cleared();
        end
        if (clear[0]) sb.overflow_status_cleared(g);
      end
      R_EPOCHS_CNT: begin
        own.epochs_count = 0;
        own.epochs_clear_edge = edge_now;
      end
      // A clear that may fall between two counts leaves the counter open until the next one.
      R_RECORDS_CNT: begin
        own.records_count = 0;
        own.records_open  = own.draining();
      end
      R_DISCARD_CNT: begin
        own.discards = 0;
        own.discards_open = !trk.discards_settled(edge_now);
      end
      default: ;
    endcase
  endfunction

  // MSI-X address of a source, for the scoreboard
  function bit [63:0] vector_addr(side_e side, int vector);
    return {msix_addr_hi[side][vector], msix_addr_lo[side][vector][31:2], 2'b00};
  endfunction
endclass

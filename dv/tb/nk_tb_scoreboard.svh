// Checks every TLP that leaves a TX port against the model, with the ordering rules, the
// one-answer rule for requests and the dirty-page log

typedef class nk_model;

class nk_msix_trigger;
  longint at_cycle;
  nk_tlp cause;
  // covered, perhaps, by a message that was chosen about when this trigger came
  bit maybe_covered;
  bit doorbell;
endclass

// An MSI-X table entry from the cycle after the write that made it. A struct, because a new
// object would draw on the random state of the test's stimulus.
typedef struct {
  longint from_edge;
  bit [63:0] addr;
  bit [31:0] data;
} nk_msix_entry;

class nk_scoreboard;
  nk_model model;
  nk_mem host_mem;
  nk_coverage coverage;
  nk_tag_ledger ledger;

  // forwarded TLPs still to come, per TX port and class
  nk_expect forwarded[2][3][$];
  // requests in flight per requester side, keyed by {requester ID, tag}
  nk_outstanding outstanding[2][bit [25:0]];
  // bits of register read data the model vouches for, by completion id and dword
  bit [31:0] read_known[int unsigned][int unsigned];

  // MSI-X triggers waiting for their message, and messages seen
  nk_msix_trigger triggers[2][NUM_VEC][$];
  int unsigned messages[2][NUM_VEC];
  // every message seen, matched to a trigger or not
  int unsigned messages_seen[2][NUM_VEC];
  int unsigned untriggered[NUM_VEC];
  longint last_message[2][NUM_VEC];

  // A message enters LP only while its vector can send, and reaches TX 3 or more cycles
  // later. The message of a doorbell ring applied in cycle N enters LP in N + 5 at the
  // earliest. A VCTRL mask or unmask counts from the cycle after it is applied, and a change
  // of the function mask or MSI-X enable from two cycles after it is on the pins.
  localparam int DOORBELL_TO_LP = 5;
  localparam int LP_TO_TX = 3;
  // A message carries its entry as held in the cycle before it enters LP, and waits for LP
  // only while LP has no room. The scoreboard knows the cycle only for a doorbell's message
  // whose vector could send from the ring on and that found LP empty: no bridge-made write
  // left the port from this many cycles before the ring's earliest LP cycle.
  localparam int LP_EMPTY_SPAN = 64;
  // Other interrupts have no stated delay from their cause, so their messages may have
  // entered LP from this many cycles before the model's trigger.
  localparam int TRIGGER_SLACK = 8;
  localparam int MSIX_HISTORY = 64;
  nk_msix_entry msix_history[2][NUM_VEC][$];
  // messages whose entry was checked against the one cycle it could come from, and the
  // last message of each vector
  longint msix_exact_checks[2];
  nk_msix_entry last_carried[2][NUM_VEC];
  longint local_posted_tx[2][$];
  longint mask_from[2][NUM_VEC];
  longint unmask_from[2][NUM_VEC];
  bit function_blocked[2];
  longint block_from[2];
  longint unblock_from[2];

  // counts
  longint matched[2][5];
  longint nullified_seen[2];
  longint uncertain_events;
  longint local_posted_seen[2];
  int unsigned max_version_seen[2][NUM_WIN];

  // for throughput figures
  longint fwd_payload_bytes[2];
  longint cpl_payload_bytes[2];

  // log ring processing
  bit auto_consume = 1;
  int unsigned consume_requests;
  bit consume_due[MAX_GUESTS];
  bit [31:0] consume_value[MAX_GUESTS];
  nk_epoch_log completed_logs[$];
  // outcomes of parked writes whose guest was cut while another guest drained
  int unsigned parked_reported;
  int unsigned parked_discarded;
  // runs of landed slots read in epochs drained through a host containment
  int unsigned landed_runs;
  // last completion record of each guest, for the ring overflow of one guest alone
  nk_epoch_log last_record[MAX_GUESTS];
  bit last_ring_full[MAX_GUESTS];

  function new(nk_mem host_mem);
    this.host_mem = host_mem;
    coverage = new();
    begin
      // The ledger only checks, so it must not move the stimulus of a seed.
      std::process self = std::process::self();
      string state = self.get_randstate();
      ledger = new();
      self.set_randstate(state);
    end
    ledger.coverage = coverage;
  endfunction

  // A TLP toward a side that entered containment may still start on its TX up to this many
  // cycles after the model enters containment. The state takes effect one cycle after its
  // cause, and a grant made then reaches the pins two cycles later.
  localparam int CONTAIN_START_BAND = 3;

  nk_tx_monitor monitor[2];
  // entry edge of a containment whose flush is not resolved yet, per side
  longint flush_pending_edge[2] = '{-1, -1};
  bit flush_by_link[2];
  longint flushed_beats[2];
  // a TLP of the side was cut off on its pins when the link fell, and held the port then
  bit cut_seen[2];
  // The TLP granted as the link fell is lost before the pins, unseen, so one flushed TLP
  // may instead have been lost without a report, a read then ending with a CA. A TLP cut off
  // with only its last beat missing left the arbiter free for that grant.
  bit flush_maybe_lost;

  // A side entered containment. What waits toward it is flushed unless it starts on TX
  // within the band, its own reads waiting toward the peer are dropped, and its open
  // requests get no answer that starts after the band.
  function void contain_flush(side_e side, longint entry_edge, bit by_link);
    side_e  peer = other_side(side);
    longint deadline = entry_edge + CONTAIN_START_BAND;
    flush_pending_edge[side] = entry_edge;
    flush_by_link[side] = by_link;
    cut_seen[side] = 0;
    for (int kind = 0; kind < 3; kind++)
    for (int i = 0; i < forwarded[side][kind].size(); i++)
    mark_flush(forwarded[side][kind][i], deadline);
    for (int i = 0; i < forwarded[peer][1].size(); i++)
    if (forwarded[peer][1][i].src.rx_side == side) mark_flush(forwarded[peer][1][i], deadline);
    silence_requester(side, entry_edge);
    // messages owed to the contained side may have been flushed with LP
    for (int vector = 0; vector < NUM_VEC; vector++)
    for (int i = 0; i < triggers[side][vector].size(); i++)
    triggers[side][vector][i].maybe_covered = 1;
  endfunction

  function void mark_flush(nk_expect entry, longint deadline);
    if (entry.flush_deadline < 0 || deadline < entry.flush_deadline)
      entry.flush_deadline = deadline;
    entry.may_vanish = 1;
  endfunction

  // Requests of a side that entered containment. A register read that arrived before may be
  // answered or dropped; every other answer must start within the band.
  function void silence_requester(side_e side, longint entry_edge);
    nk_outstanding open[bit [25:0]] = outstanding[side];
    foreach (open[key]) begin
      nk_outstanding request = open[key];
      // Waiting for an answer from the bridge, it sits in the local request queue, whose drop
      // may be reported, or in LC, whose drop is not.
      if (!request.forwarded) model.open_contained_report(side, 0);
      request.silenced_edge = entry_edge;
      request.answer_optional = request.request.is_mem_rd() &&
          model.bar_hit(side, request.request.addr);
      orphaned[side][key] = request;
      request.request.answered = 1;
      finished.push_back(request.request);
    end
    outstanding[side].delete();
  endfunction

  // Flushes whose band has passed: what did not start on TX is gone. Called once per cycle
  // after the TLPs of the cycle were observed.
  function void resolve_flush(longint at_cycle);
    for (int side = 0; side < 2; side++) begin
      longint entry_edge = flush_pending_edge[side];
      if (entry_edge < 0 || at_cycle <= entry_edge + CONTAIN_START_BAND) continue;
      flush_pending_edge[side] = -1;
      flush_queues(side_e'(side), entry_edge);
    end
  endfunction

  function void flush_queues(side_e side, longint entry_edge);
    side_e peer = other_side(side);
    nk_tlp started = monitor[side].current_header();
    nk_expect keep;
    nk_expect remaining[$];
    if (started != null && started.tx_time <= entry_edge + CONTAIN_START_BAND) begin
      keep = find_started(side, started);
      if (keep != null)
        coverage.sample_contain(nk_coverage::CONTAIN_STARTED_WHOLE, side, flush_by_link[side]);
    end
    flush_maybe_lost = flush_by_link[side] && !cut_seen[side] && keep == null;
    for (int kind = 0; kind < 3; kind++) begin
      remaining.delete();
      for (int i = 0; i < forwarded[side][kind].size(); i++) begin
        nk_expect entry = forwarded[side][kind][i];
        if (entry == keep || entry.flush_deadline < 0) remaining.push_back(entry);
        else flush_entry(entry, side, 0);
      end
      forwarded[side][kind] = remaining;
    end
    remaining.delete();
    for (int i = 0; i < forwarded[peer][1].size(); i++) begin
      nk_expect entry = forwarded[peer][1][i];
      if (entry.flush_deadline < 0 || entry.src.rx_side != side) remaining.push_back(entry);
      else flush_entry(entry, peer, 1);
    end
    forwarded[peer][1] = remaining;
  endfunction

  // the expectation of the TLP that is on the pins, by its header
  function nk_expect find_started(side_e side, nk_tlp header_only);
    int kind = header_only.is_cpl() ? 2 : header_only.is_mem_rd() ? 1 : 0;
    bit [31:0] theirs[4];
    header_only.header_dwords(theirs);
    for (int i = 0; i < forwarded[side][kind].size(); i++) begin
      bit [31:0] mine[4];
      forwarded[side][kind][i].exp.header_dwords(mine);
      if (mine[0] == theirs[0] && mine[1][31:16] == theirs[1][31:16])
        return forwarded[side][kind][i];
    end
    return null;
  endfunction

  // One flushed TLP on the queues of TX port tx_side: a forwarded write is dropped and
  // reported, a read toward the contained side is refused and reported, a read that the
  // contained side made is dropped and reported, and a completion is dropped.
  function void flush_entry(nk_expect entry, side_e tx_side, bit own_read);
    longint entry_edge = entry.flush_deadline - CONTAIN_START_BAND;
    side_e  contained = own_read ? entry.src.rx_side : tx_side;
    if (entry.src.aborted || entry.lost_on_pins) return;
    nk_report::debug("model", {"flushed ", entry.sprint()});
    flushed_beats[contained] += entry.exp.beats();
    if (entry.kind == EXP_FWD_P) begin
      model.contained_flush_report(entry.src, entry_edge, entry.exp);
      if (flush_maybe_lost) model.open_contained_report(entry.src.rx_side, 1);
      coverage.sample_contain(nk_coverage::CONTAIN_WRITE_DROPPED, contained,
                              flush_by_link[contained]);
    end else if (entry.kind == EXP_FWD_NP && own_read) begin
      model.contained_flush_report(entry.src, entry_edge, entry.exp);
      coverage.sample_contain(nk_coverage::CONTAIN_OWN_READ_DROPPED, contained,
                              flush_by_link[contained]);
    end else if (entry.kind == EXP_FWD_NP) begin
      nk_outstanding request = find_outstanding(entry.src);
      model.contained_flush_report(entry.src, entry_edge, entry.exp);
      if (flush_maybe_lost) model.open_contained_report(entry.src.rx_side, 1);
      coverage.sample_contain(nk_coverage::CONTAIN_READ_REFUSED, contained,
                              flush_by_link[contained]);
      if (request != null) begin
        nk_tlp refusal = model.make_local_cpl(entry.src, CPL_UR, 0);
        request.local_answer = new(EXP_LOCAL_CPL, entry.src.rx_side, entry.src, refusal);
        request.local_answer.queued_edge = entry_edge;
        request.forwarded = 0;
        if (flush_maybe_lost && !own_read) request.lost = 1;
      end
    end else begin
      coverage.sample_contain(nk_coverage::CONTAIN_CPL_DROPPED, contained,
                              flush_by_link[contained]);
    end
  endfunction

  // A side's link went down: its open requests get no answer after it returns.
  nk_outstanding orphaned[2][bit [25:0]];

  function void link_down(side_e side, longint at_cycle);
    silence_requester(side, at_cycle);
    for (int i = 0; i < forwarded[side][2].size(); i++) orphan_completion(forwarded[side][2][i]);
  endfunction

  // a completion for a requester whose link went down; it is flushed with the containment
  function void orphan_completion(nk_expect entry);
    entry.may_vanish = 1;
    entry.orphan = 1;
  endfunction

  // A TLP was on the TX pins when the link went down: it is lost, whatever it was.
  function void cut_off(side_e side, nk_tlp partial);
    int kind = partial.is_cpl() ? 2 : partial.is_mem_rd() ? 1 : 0;
    nk_report::info({"TX ", side_name(side)}, {"TLP cut off by link down: ", partial.sprint()});
    if (!partial.cut_at_last_beat) cut_seen[side] = 1;
    for (int i = 0; i < forwarded[side][kind].size(); i++) begin
      nk_expect entry = forwarded[side][kind][i];
      bit [31:0] mine[4];
      bit [31:0] theirs[4];
      entry.exp.header_dwords(mine);
      partial.header_dwords(theirs);
      if (mine[0] == theirs[0] && mine[1][31:16] == theirs[1][31:16] && (kind == 1 || mine[2] == theirs[2])) begin
        entry.may_vanish   = 1;
        entry.lost_on_pins = 1;
        if (kind == 1) begin
          nk_outstanding request = find_outstanding(entry.src);
          if (request != null) request.lost = 1;
        end
        return;
      end
    end
  endfunction

  // At the end, TLPs that may vanish and never left are forgotten.
  function void resolve_vanished();
    for (int side = 0; side < 2; side++) begin
      for (int kind = 0; kind < 3; kind++) begin
        for (int i = forwarded[side][kind].size() - 1; i >= 0; i--)
        if (forwarded[side][kind][i].may_vanish) forwarded[side][kind].delete(i);
      end
    end
  endfunction

  // Tracking switched on or off: writes that arrived just before may go either way.
  function void tracking_switched(longint since, bit on);
    for (int i = 0; i < forwarded[SIDE_H][0].size(); i++) begin
      nk_expect write = forwarded[SIDE_H][0][i];
      if (write.src.rx_side != SIDE_C || write.src.rx_time < since) continue;
      if (on && !write.tracked && model.windows[SIDE_C][write.window].ctrl[1] &&
          model.guest_tracked(write.guest) &&
          !(write.src.length_dw() == 1 && write.src.first_be == 0) && !write.src.ep) begin
        nk_epoch_log log = model.trk.guests[write.guest].log_of(write.src.guest_epoch[write.guest]);
        write.tracked = 1;
        write.maybe_tracked = 1;
        write.epoch = write.src.guest_epoch[write.guest];
        log.writes.push_back(write);
      end else if (!on && write.tracked) write.maybe_tracked = 1;
    end
  endfunction

  function void flush();
    foreach (forwarded[side, kind]) forwarded[side][kind].delete();
    foreach (flush_pending_edge[side]) begin
      flush_pending_edge[side] = -1;
      flushed_beats[side] = 0;
    end
    foreach (outstanding[side]) outstanding[side].delete();
    foreach (orphaned[side]) orphaned[side].delete();
    ledger.clear();
    finished.delete();
    read_known.delete();
    foreach (local_posted_tx[side]) local_posted_tx[side].delete();
    foreach (triggers[side, vector]) begin
      triggers[side][vector].delete();
      msix_history[side][vector].delete();
      messages[side][vector] = 0;
      messages_seen[side][vector] = 0;
      mask_from[side][vector] = 0;
      unmask_from[side][vector] = -1;
    end
    foreach (function_blocked[side]) begin
      function_blocked[side] = 0;
      block_from[side] = -1;
      unblock_from[side] = -1;
    end
    pool_allowance = 1;
    foreach (overflow_allowance[g]) begin
      overflow_allowance[g] = 0;
      overflow_counted[g] = 0;
    end
    lp_order.delete();
  endfunction

  static function bit [25:0] key_of(bit [15:0] req_id, bit [9:0] tag);
    return {req_id, tag};
  endfunction

  // ---------------------------------------------------------------------------------------
  // from the model

  function void expect_forward(nk_expect entry);
    int kind = (entry.kind == EXP_FWD_P) ? 0 : (entry.kind == EXP_FWD_NP) ? 1 : 2;
    if (kind == 2 && orphaned[entry.tx_side].exists(key_of(entry.exp.req_id, entry.exp.tag)))
      orphan_completion(entry);
    if (kind == 1 && orphaned[entry.src.rx_side].exists(key_of(entry.src.req_id, entry.src.tag)))
      entry.may_vanish = 1;
    nk_report::debug("model", {"expect ", entry.sprint()});
    forwarded[entry.tx_side][kind].push_back(entry);
    if (entry.kind == EXP_FWD_NP) begin
      nk_outstanding request = find_outstanding(entry.src);
      if (request != null) request.forwarded = 1;
    end
  endfunction

  function nk_outstanding find_outstanding(nk_tlp request);
    bit [25:0] key = key_of(request.req_id, request.tag);
    if (!outstanding[request.rx_side].exists(key)) return null;
    return outstanding[request.rx_side][key];
  endfunction

  function void expect_local(nk_expect entry);
    nk_outstanding request = find_outstanding(entry.src);
    if (request == null) begin
      // a register read of a side that entered containment as it arrived may be answered
      if (orphaned[entry.src.rx_side].exists(key_of(entry.src.req_id, entry.src.tag))) return;
      nk_report::error("scoreboard", {"local answer for a request never sent: ", entry.src.sprint()
                       });
      return;
    end
    request.local_answer = entry;
  endfunction

  // A register read or UR or CA answer of the side may sit in its local request queue: it
  // is queued by the model and not yet seen on TX. Its write to LC comes some cycles before
  // TX, so this also takes in the cycles it spends in LC.
  function bit local_request_waiting(side_e side, longint at_cycle);
    foreach (outstanding[side][key]) begin
      nk_outstanding request = outstanding[side][key];
      if (request.done || request.timeout_allowed || request.local_answer == null) continue;
      if (request.local_answer.queued_edge >= 0 && request.local_answer.queued_edge <= at_cycle)
        return 1;
    end
    return 0;
  endfunction

  function void expect_timeout(nk_expect entry);
    nk_outstanding request = find_outstanding(entry.src);
    if (request == null) begin
      if (orphaned[entry.src.rx_side].exists(key_of(entry.src.req_id, entry.src.tag))) return;
      nk_report::error("scoreboard", {"timeout for a request never sent: ", entry.src.sprint()});
      return;
    end
    request.timeout_allowed = 1;
    request.local_answer = entry;
  endfunction

  function void sample (nk_expect entry, nk_tlp seen);
    side_e ingress = entry.src.rx_side;
    coverage.sample_forwarded(entry, seen, model.xctrl[ingress][0],
                              entry.seen_window() == 0 && model.windows[ingress][0].ctrl[2]);
    coverage.sample_move(entry.src.rx_half, seen.tx_half, entry.src.halves());
    // A forwarded TLP can be on TX 10 cycles after its first half arrives, so one that
    // arrived that early was ready for the free half of the lone start and only credit held
    // it back.
    if (!seen.nullified && seen.credit_short_edge >= 0 &&
        entry.src.rx_time + 10 <= seen.credit_short_edge)
      coverage.sample_credit_one(entry.kind == EXP_FWD_P ? 0 : entry.kind == EXP_FWD_NP ? 1 : 2);
  endfunction

  function void note_dropped(nk_tlp tlp);
    nk_report::debug("model", {"dropped ", tlp.sprint()});
    if (tlp.is_non_posted()) abandon(tlp);
  endfunction

  // a request that the bridge drops without an answer, as it must for a malformed one
  function void abandon(nk_tlp request);
    bit [25:0] key = key_of(request.req_id, request.tag);
    if (!outstanding[request.rx_side].exists(key)) return;
    outstanding[request.rx_side].delete(key);
    request.answered = 1;
    finished.push_back(request);
  endfunction

  function void note_uncertain(nk_tlp tlp, string reason);
    uncertain_events++;
    nk_report::info("model", {reason, ": ", tlp.sprint()});
  endfunction

  function void note_read_mask(nk_tlp cpl, int unsigned dword, bit [31:0] known);
    read_known[cpl.id][dword] = known;
  endfunction

  function void cut_taken(int unsigned guest, int unsigned epoch, longint at_cycle);
    nk_report::debug("model", $sformatf(
                     "cut closes epoch %0d of guest %0d at edge %0d", epoch, guest, at_cycle));
  endfunction

  // a trigger that turned out not to have happened, as a cut refused by the model and then
  // found taken
  function void withdraw_trigger(side_e side, int vector, longint at_cycle);
    for (int i = triggers[side][vector].size() - 1; i >= 0; i--) begin
      if (triggers[side][vector][i].at_cycle != at_cycle) continue;
      triggers[side][vector].delete(i);
      return;
    end
  endfunction

  // a trigger kept in cycle order with the others, as one the model settles late must be
  function void trigger_at(side_e side, int vector, longint at_cycle);
    nk_msix_trigger entry = new();
    int i = triggers[side][vector].size();
    entry.at_cycle = at_cycle;
    while (i > 0 && triggers[side][vector][i-1].at_cycle > at_cycle) i--;
    triggers[side][vector].insert(i, entry);
  endfunction

  function void optional_trigger(side_e side, int vector);
    nk_msix_trigger entry = new();
    entry.at_cycle = model.edge_now;
    entry.maybe_covered = 1;
    triggers[side][vector].push_back(entry);
  endfunction

  function void msix_entry_written(side_e side, int vector, bit [63:0] addr, bit [31:0] data,
                                   longint applied_edge);
    nk_msix_entry entry;
    entry.from_edge = applied_edge + 1;
    entry.addr = addr;
    entry.data = data;
    msix_history[side][vector].push_back(entry);
    if (msix_history[side][vector].size() > MSIX_HISTORY)
      void'(msix_history[side][vector].pop_front());
  endfunction

  function void msix_mask_changed(side_e side, int vector, bit masked, longint from_edge);
    if (masked) mask_from[side][vector] = from_edge;
    else unmask_from[side][vector] = from_edge;
  endfunction

  function void msix_function_changed(side_e side, bit blocked, longint from_edge);
    if (blocked == function_blocked[side]) return;
    function_blocked[side] = blocked;
    if (blocked) block_from[side] = from_edge;
    else unblock_from[side] = from_edge;
  endfunction

  // last hold from on, last release from off: held in every cycle from first to last
  static function bit held_throughout(longint on, longint off, longint first, longint last);
    return on >= 0 && on <= first && (off < on || off > last);
  endfunction

  function bit masked_throughout(side_e side, int vector, longint first, longint last);
    return held_throughout(mask_from[side][vector], unmask_from[side][vector], first, last) ||
        held_throughout(block_from[side], unblock_from[side], first, last);
  endfunction

  function void trigger(side_e side, int vector, longint at_cycle, nk_tlp cause,
                        bit doorbell = 0);
    nk_msix_trigger entry = new();
    nk_report::debug("MSI-X", $sformatf(
                     "trigger of vector %0d of %s at %0d", vector, side_name(side), at_cycle));
    entry.at_cycle = at_cycle;
    entry.cause = cause;
    entry.doorbell = doorbell;
    triggers[side][vector].push_back(entry);
  endfunction

  // ---------------------------------------------------------------------------------------
  // from the requesters

  function nk_outstanding request_sent(nk_tlp request);
    nk_outstanding entry;
    bit [25:0] key = key_of(request.req_id, request.tag);
    if (outstanding[request.rx_side].exists(key))
      nk_report::error("scoreboard", {"testbench reused a live tag: ", request.sprint()});
    if (orphaned[request.rx_side].exists(key)) orphaned[request.rx_side].delete(key);
    entry = new(request, request.rx_side);
    entry.total_bytes = request.is_mem_rd() ?
        nk_read_byte_count(request.length_dw_any(), request.first_be, request.last_be) : 4;
    outstanding[request.rx_side][key] = entry;
    return entry;
  endfunction

  function int unsigned open_requests(side_e side);
    return outstanding[side].num();
  endfunction

  // ---------------------------------------------------------------------------------------
  // ordering

  // No request or completion may pass a posted write that entered the queues before it. In
  // the x16 build a write in the low half of a beat is ahead of the high half.
  localparam int FP_ENTRY_CYCLE = 7;

  function void check_posted_ahead(side_e side, longint reference, string what,
                                   int unsigned half = 0);
    for (int i = 0; i < forwarded[side][0].size(); i++) begin
      nk_expect write = forwarded[side][0][i];
      if (write.src.aborted || write.may_vanish) continue;
      if (write.src.rx_order() < 2 * reference + half) begin
        nk_report::error("ordering", $sformatf(
                         "%s passed the posted write %s that arrived %0d cycles before it",
                         what,
                         write.src.sprint(),
                         reference - write.src.rx_time
                         ));
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // TLPs seen on TX

  function void observe(side_e side, nk_tlp tlp);
    if (tlp.pfx_valid && !(tlp.is_mem_wr() || tlp.is_mem_rd()))
      nk_report::error({"TX ", side_name(side)}, {"prefix on a TLP that never carries one: ",
                                                 tlp.sprint()});
    if (tlp.nullified) begin
      observe_nullified(side, tlp);
      return;
    end
    if (tlp.is_cpl()) observe_completion(side, tlp);
    else if (tlp.is_mem_wr()) observe_posted(side, tlp);
    else if (tlp.is_mem_rd()) observe_request(side, tlp);
    else
      nk_report::error({"TX ", side_name(side)}, {
                       "TLP of a kind the bridge never sends: ", tlp.sprint()});
  endfunction

  // drop heads that were cut short at RX and never left
  function void skip_vanished(side_e side, int kind, nk_tlp seen);
    while (forwarded[side][kind].size() != 0) begin
      nk_expect head = forwarded[side][kind][0];
      if (!(head.src.aborted || head.may_vanish)) return;
      if (head.exp.compare(
              seen, kind != 1
          ) == "" || (head.alt != null && head.alt.compare(
              seen, kind != 1
          ) == ""))
        return;
      void'(forwarded[side][kind].pop_front());
      if (head.flush_deadline >= 0)
        flush_entry(head, side,
                    kind == 1 && model.contained[head.src.rx_side] && !model.contained[side]);
    end
  endfunction

  function void check_started_in_time(side_e side, nk_expect entry, nk_tlp seen);
    if (entry.flush_deadline >= 0 && seen.tx_time > entry.flush_deadline)
      nk_report::error({"TX ", side_name(side)}, $sformatf(
                       "started %0d cycles after containment, should have been flushed: %s",
                       seen.tx_time - entry.flush_deadline + CONTAIN_START_BAND,
                       entry.sprint()
                       ));
  endfunction

  function void observe_nullified(side_e side, nk_tlp tlp);
    int kind = tlp.is_cpl() ? 2 : 0;
    nullified_seen[side]++;
    tlp.tx_queue = tlp.is_cpl() ? nk_coverage::QUEUE_FC : nk_coverage::QUEUE_FP;
    coverage.sample_nullify(tlp.tx_end_half);
    while (forwarded[side][kind].size() != 0) begin
      nk_expect head = forwarded[side][kind][0];
      void'(forwarded[side][kind].pop_front());
      if (head.must_nullify || head.src.aborted) begin
        head.chosen = -2;
        sample(head, tlp);
        return;
      end
      if (head.may_vanish) begin
        if (same_header(head.exp, tlp)) return;
        continue;
      end
      nk_report::error({"TX ", side_name(side)}, {"nullified a TLP that was good: ", head.sprint()
                       });
      return;
    end
    nk_report::error({"TX ", side_name(side)}, {"nullified TLP that no one expected: ", tlp.sprint()
                     });
  endfunction

  static function bit same_header(nk_tlp expected, nk_tlp seen);
    bit [31:0] mine[4];
    bit [31:0] theirs[4];
    expected.header_dwords(mine);
    seen.header_dwords(theirs);
    return mine[0] == theirs[0] && mine[1] == theirs[1] && mine[2] == theirs[2];
  endfunction

  function bit match_form(nk_expect entry, nk_tlp seen, bit check_tag, output string problem);
    string second;
    problem = entry.exp.compare(seen, check_tag);
    if (problem == "") begin
      entry.chosen = 0;
      return 1;
    end
    if (entry.alt != null) begin
      second = entry.alt.compare(seen, check_tag);
      if (second == "") begin
        entry.chosen = 1;
        return 1;
      end
    end
    return 0;
  endfunction

  // Once a TLP was translated with a newer window set, no later one may use an older set.
  function void check_version(side_e ingress, nk_expect entry);
    int unsigned used = (entry.chosen == 1) ? entry.alt_version : entry.version;
    if (entry.alt == null) return;
    if (used < max_version_seen[ingress][0])
      nk_report::error(
          "translation", {
          "TLP translated with the old window after one with the new: ", entry.src.sprint()});
    if (used > max_version_seen[ingress][0]) max_version_seen[ingress][0] = used;
  endfunction

  function void observe_posted(side_e side, nk_tlp tlp);
    nk_expect head;
    string problem;
    int vector;
    if (tlp.pfx_valid && (msix_vector_of(side, tlp, vector) ||
                          side == SIDE_H && model.trk.guest_of(tlp.addr) >= 0))
      nk_report::error({"TX ", side_name(side)}, {"bridge-made write with a prefix: ",
                                                 tlp.sprint()});
    if (msix_vector_of(side, tlp, vector)) begin
      tlp.tx_queue = nk_coverage::QUEUE_LP;
      observe_msix(side, tlp, vector);
      return;
    end
    if (side == SIDE_H && model.trk.guest_of(tlp.addr) >= 0) begin
      tlp.tx_queue = nk_coverage::QUEUE_LP;
      observe_log_write(tlp, model.trk.guest_of(tlp.addr));
      return;
    end
    tlp.tx_queue = nk_coverage::QUEUE_FP;
    skip_vanished(side, 0, tlp);
    if (forwarded[side][0].size() == 0) begin
      nk_report::error({"TX ", side_name(side)}, {
                       "posted write that no one expected: ", tlp.sprint()});
      return;
    end
    head = forwarded[side][0][0];
    if (head.must_nullify) begin
      nk_report::error({"TX ", side_name(side)}, {
                       "write with a bad payload length left without nullify: ", head.sprint()});
      void'(forwarded[side][0].pop_front());
      return;
    end
    if (!match_form(head, tlp, 1, problem)) begin
      nk_report::error({"TX ", side_name(side)}, $sformatf(
                       "posted write differs (%s)\n  expected %s\n  seen     %s",
                       problem,
                       head.sprint(),
                       tlp.sprint()
                       ));
    end
    void'(forwarded[side][0].pop_front());
    head.src.forwarded_as = tlp;
    check_started_in_time(side, head, tlp);
    check_version(head.src.rx_side, head);
    sample (head, tlp);
    matched[side][EXP_FWD_P]++;
    fwd_payload_bytes[side] += tlp.payload.size();
    host_or_device_write(side, tlp);
  endfunction

  function void host_or_device_write(side_e side, nk_tlp tlp);
    if (side == SIDE_H) host_mem.write_tlp(tlp);
  endfunction

  function void observe_request(side_e side, nk_tlp tlp);
    nk_expect head;
    string problem;
    tlp.tx_queue = nk_coverage::QUEUE_NP;
    skip_vanished(side, 1, tlp);
    if (forwarded[side][1].size() == 0) begin
      nk_report::error({"TX ", side_name(side)}, {"read that no one expected: ", tlp.sprint()});
      return;
    end
    head = forwarded[side][1][0];
    if (!match_form(head, tlp, 0, problem)) begin
      nk_report::error({"TX ", side_name(side)}, $sformatf(
                       "forwarded read differs (%s)\n  expected %s\n  seen     %s",
                       problem,
                       head.sprint(),
                       tlp.sprint()
                       ));
    end
    void'(forwarded[side][1].pop_front());
    head.src.forwarded_as = tlp;
    check_started_in_time(side, head, tlp);
    check_version(head.src.rx_side, head);
    sample (head, tlp);
    if (tlp.tag >= NUM_TAGS)
      nk_report::error({"TX ", side_name(side)}, {"tracker tag with upper bits set: ", tlp.sprint()
                       });
    check_posted_ahead(side, head.src.rx_time, {"read ", head.src.sprint()}, head.src.rx_half);
    head.tracker_tag = tlp.tag[7:0];
    ledger.take(side, tlp.tag[7:0], tlp, tlp.tx_time);
    model.tag_taken(side, tlp.tag[7:0], head, tlp.tx_time);
    matched[side][EXP_FWD_NP]++;
  endfunction

  function void observe_completion(side_e side, nk_tlp tlp);
    bit [25:0] key = key_of(tlp.req_id, tlp.tag);
    nk_outstanding request;
    string problem;
    if (!outstanding[side].exists(key)) begin
      if (orphaned[side].exists(key)) begin
        nk_outstanding old = orphaned[side][key];
        if (!old.answer_optional && tlp.tx_time > old.silenced_edge + CONTAIN_START_BAND)
          nk_report::error({"TX ", side_name(side)}, {
                           "answer after containment to a request from before it: ", tlp.sprint()});
        else
          nk_report::info("scoreboard", {
                          "answer to a request from before containment: ", tlp.sprint()});
        orphaned[side].delete(key);
        drop_orphan_expectations(side, tlp);
        return;
      end
      nk_report::error({"TX ", side_name(side)}, {"completion for no open request: ", tlp.sprint()
                       });
      return;
    end
    request = outstanding[side][key];

    // a request lost with a link ends with a timeout completion the model cannot time
    if (request.lost && tlp.status == CPL_CA && !tlp.has_data()) begin
      nk_tlp expected = model.make_local_cpl(request.request, CPL_CA, 0);
      tlp.tx_queue = nk_coverage::QUEUE_LC;
      expected.cpl_id = model.cfg[side].bdf;
      problem = expected.compare(tlp);
      if (problem != "")
        nk_report::error({"TX ", side_name(side)}, $sformatf(
                         "timeout of a lost request differs (%s): %s", problem, tlp.sprint()));
      model.lost_request_expired(request.request);
      finish_request(side, key, request, tlp, 1);
      return;
    end

    // the bridge's own answer: register data, UR, CA, or a timeout
    if (request.local_answer != null && (!request.forwarded || request.timeout_allowed &&
                                         tlp.status == CPL_CA && !tlp.has_data())) begin
      nk_expect answer = request.local_answer;
      tlp.tx_queue = nk_coverage::QUEUE_LC;
      foreach (answer.late_parts[p]) begin
        nk_expect part = answer.late_parts[p];
        if (part.chosen >= 0) continue;
        for (int k = p; k < answer.late_parts.size(); k++)
        foreach (forwarded[side][2][i])
        if (forwarded[side][2][i] == answer.late_parts[k]) begin
          forwarded[side][2].delete(i);
          break;
        end
        nk_report::info("scoreboard", $sformatf("%0d late parts of a read, ended by CA from %s",
                                                answer.late_parts.size() - p, part.sprint()));
        answer.exp.byte_count = part.exp.byte_count;
        answer.exp.lower_addr = part.exp.lower_addr;
        break;
      end
      if (request.timeout_allowed) begin
        // A write that entered FP (cycle 7 of its path) by the expiry's cycle is ahead of the
        // timeout completion, which enters LC after the expiry. A held-back expiry only
        // makes this looser.
        if (answer.expiry_edge >= 0)
          check_posted_ahead(side, answer.expiry_edge - FP_ENTRY_CYCLE + 1, {
                             "timeout completion to ", answer.src.sprint()});
        for (int i = 0; i < forwarded[side][2].size(); i++)
        if (forwarded[side][2][i].exp.req_id == tlp.req_id &&
              forwarded[side][2][i].exp.tag == tlp.tag && !forwarded[side][2][i].src.aborted &&
              !forwarded[side][2][i].may_vanish)
          nk_report::error("ordering", {
                           "timeout completion passed a forwarded completion of its request: ",
                           forwarded[side][2][i].sprint()
                           });
      end else begin
        check_posted_ahead(side, answer.src.rx_time, {"completion to ", answer.src.sprint()},
                           answer.src.rx_half);
      end
      nk_report::debug("scoreboard", {"bridge completion ", tlp.sprint()});
      problem = compare_local(answer, tlp);
      model.register_read_seen(answer.exp.id, tlp);
      coverage.sample_completion(tlp.status, 0, 0, request.timeout_allowed);
      if (problem != "")
        nk_report::error({"TX ", side_name(side)}, $sformatf(
                         "bridge completion differs (%s)\n  expected %s\n  seen     %s",
                         problem,
                         answer.sprint(),
                         tlp.sprint()
                         ));
      matched[side][EXP_LOCAL_CPL]++;
      finish_request(side, key, request, tlp, 1);
      return;
    end

    tlp.tx_queue = nk_coverage::QUEUE_FC;
    skip_vanished(side, 2, tlp);
    if (forwarded[side][2].size() == 0) begin
      nk_report::error({"TX ", side_name(side)}, {
                       "forwarded completion that no one expected: ", tlp.sprint()});
      // close the request all the same, so that the test goes on to its other checks
      finish_request(side, key, request, tlp, 1);
      return;
    end
    begin
      nk_expect head = forwarded[side][2][0];
      if (head.must_nullify)
        nk_report::error(
            {"TX ", side_name(side)}, {
            "completion with a bad payload length left without nullify: ", head.sprint()});
      else if (!match_form(head, tlp, 1, problem))
        nk_report::error({"TX ", side_name(side)}, $sformatf(
                         "forwarded completion differs (%s)\n  expected %s\n  seen     %s",
                         problem,
                         head.sprint(),
                         tlp.sprint()
                         ));
      void'(forwarded[side][2].pop_front());
      head.src.forwarded_as = tlp;
      check_started_in_time(side, head, tlp);
      sample(head, tlp);
      coverage.sample_completion(
          tlp.status, tlp.byte_count != 12'(4 * tlp.length_dw()) && tlp.has_data(), 0, 0);
      check_posted_ahead(side, head.src.rx_time, {"completion ", head.src.sprint()},
                         head.src.rx_half);
      matched[side][EXP_FWD_CPL]++;
      cpl_payload_bytes[side] += tlp.payload.size();
      request.received_bytes += head.delivered_bytes;
      finish_request(side, key, request, tlp,
                     tlp.status != CPL_SC || request.received_bytes >= request.total_bytes);
    end
  endfunction

  // A completion to an orphaned request: take out what the model predicted for it.
  function void drop_orphan_expectations(side_e side, nk_tlp seen);
    for (int i = 0; i < forwarded[side][2].size(); i++) begin
      if (forwarded[side][2][i].exp.req_id == seen.req_id &&
          forwarded[side][2][i].exp.tag == seen.tag) begin
        forwarded[side][2].delete(i);
        return;
      end
    end
  endfunction

  function string compare_local(nk_expect answer, nk_tlp seen);
    nk_tlp expected = answer.exp;
    string problem;
    if (read_known.exists(expected.id)) begin
      // register data: only the bits the model vouches for
      nk_tlp masked = expected.copy();
      nk_tlp seen_masked = seen.copy();
      if (seen.payload.size() == expected.payload.size()) begin
        for (int dword = 0; dword < read_known[expected.id].size(); dword++) begin
          for (int b = 0; b < 4; b++) begin
            bit [7:0] keep = read_known[expected.id][dword][8*b+:8];
            masked.payload[4*dword+b] &= keep;
            seen_masked.payload[4*dword+b] &= keep;
          end
        end
      end
      masked.tag = expected.tag;
      return masked.compare(seen_masked);
    end
    // A locked read may be refused with CplLk or Cpl.
    if (expected.fmt_type == FT_CPLLK && seen.fmt_type == FT_CPL) begin
      nk_tlp relaxed = expected.copy();
      relaxed.fmt_type = FT_CPL;
      return relaxed.compare(seen);
    end
    if (answer.src.is_atomic()) begin
      nk_tlp relaxed = expected.copy();
      relaxed.byte_count = seen.byte_count;
      relaxed.lower_addr = seen.lower_addr;
      return relaxed.compare(seen);
    end
    return expected.compare(seen);
  endfunction

  function void finish_request(side_e side, bit [25:0] key, nk_outstanding request, nk_tlp answer,
                               bit complete);
    request.request.answer = answer;
    if (!complete) return;
    request.done = 1;
    request.request.answered = 1;
    outstanding[side].delete(key);
    finished.push_back(request.request);
  endfunction

  nk_tlp finished[$];

  // ---------------------------------------------------------------------------------------
  // MSI-X

  // the entry of a vector as held in cycle c
  function nk_msix_entry entry_held(side_e side, int vector, longint c);
    nk_msix_entry held = '{from_edge: -1, addr: 0, data: 0};
    for (int i = 0; i < msix_history[side][vector].size(); i++)
    if (msix_history[side][vector][i].from_edge <= c) held = msix_history[side][vector][i];
    return held;
  endfunction

  // no mask of the vector or its function changed from the cycle before the trigger on
  function bit sendable_since(side_e side, int vector, longint first);
    bit vector_open = unmask_from[side][vector] >= 0 && unmask_from[side][vector] < first &&
        mask_from[side][vector] < unmask_from[side][vector];
    bit function_open = !function_blocked[side] && block_from[side] < first &&
        unblock_from[side] < first;
    return vector_open && function_open;
  endfunction

  // LP of the port empty at lp_edge: no bridge-made write left the port since shortly before
  function bit lp_empty(side_e side, longint lp_edge);
    for (int i = 0; i < local_posted_tx[side].size(); i++)
    if (local_posted_tx[side][i] >= lp_edge - LP_EMPTY_SPAN) return 0;
    return flush_pending_edge[side] < 0 && !model.contained[side];
  endfunction

  // The entries that a message for the vector's oldest trigger, seen on TX in cycle tx_edge,
  // may carry: those held in the cycle before each cycle in which it may have entered LP.
  function void msix_candidates(side_e side, int vector, longint tx_edge,
                                ref nk_msix_entry found[$], output bit exact);
    nk_msix_trigger first = (triggers[side][vector].size() != 0) ? triggers[side][vector][0] : null;
    longint lp_last = tx_edge - LP_TO_TX;
    longint lp_first = lp_last;
    nk_msix_entry history[$] = msix_history[side][vector];
    exact = 0;
    found.delete();
    if (first != null && first.at_cycle < tx_edge) begin
      if (first.doorbell && !first.maybe_covered) begin
        lp_first = first.at_cycle + DOORBELL_TO_LP;
        exact = sendable_since(side, vector, first.at_cycle) && lp_empty(side, lp_first);
      end else lp_first = first.at_cycle - TRIGGER_SLACK;
    end
    if (exact || lp_first > lp_last) lp_last = lp_first;
    found.push_back(entry_held(side, vector, lp_first - 1));
    foreach (history[i])
    if (history[i].from_edge > lp_first - 1 && history[i].from_edge <= lp_last - 1 &&
        (i == history.size() - 1 || history[i+1].from_edge != history[i].from_edge))
      found.push_back(history[i]);
  endfunction

  // A write is an MSI-X message when its address is a vector's entry now, or one that a
  // message of a vector with a trigger waiting may carry.
  function bit msix_vector_of(side_e side, nk_tlp tlp, output int vector);
    if (model.is_msix_addr(side, tlp.addr, vector)) return 1;
    for (int v = 0; v < NUM_VEC; v++) begin
      nk_msix_entry found[$];
      bit exact;
      if (triggers[side][v].size() == 0) continue;
      msix_candidates(side, v, tlp.tx_time, found, exact);
      foreach (found[i])
      if (found[i].addr != 0 && found[i].addr == tlp.addr) begin
        vector = v;
        return 1;
      end
    end
    vector = -1;
    return 0;
  endfunction

  function void observe_msix(side_e side, nk_tlp tlp, int vector);
    nk_tlp expected = new();
    bit [31:0] values[$];
    string problem;
    nk_msix_entry found[$];
    int carried = -1;
    bit exact;
    string listed;
    local_posted_seen[side]++;
    messages_seen[side][vector]++;
    nk_report::debug("MSI-X", $sformatf(
                     "message of vector %0d on %s TX at %0d", vector, side_name(side), tlp.tx_time
                     ));
    msix_candidates(side, vector, tlp.tx_time, found, exact);
    local_posted_tx[side].push_back(tlp.tx_time);
    if (local_posted_tx[side].size() > MSIX_HISTORY) void'(local_posted_tx[side].pop_front());
    last_carried[side][vector].from_edge = tlp.tx_time;
    last_carried[side][vector].addr = tlp.addr;
    for (int b = 0; b < 4 && b < tlp.payload.size(); b++)
      last_carried[side][vector].data[8*b+:8] = tlp.payload[b];
    foreach (found[i]) begin
      bit [31:0] data = last_carried[side][vector].data;
      listed = {listed, $sformatf(" %h/%h", found[i].addr, found[i].data)};
      if (found[i].addr == tlp.addr && found[i].data == data) carried = i;
    end
    if (carried < 0) begin
      nk_report::error("MSI-X", $sformatf(
                       "message for vector %0d carries an entry it may not (%s, address/data may be%s): %s",
                       vector,
                       exact ? "LP entered at the first cycle" : "LP entered in a range of cycles",
                       listed,
                       tlp.sprint()
                       ));
      carried = found.size() - 1;
    end else if (exact) msix_exact_checks[side]++;
    expected.addr = found[carried].addr;
    expected.fmt_type = (found[carried].addr[63:32] != 0) ? FT_MWR64 : FT_MWR32;
    expected.req_id = model.cfg[side].bdf;
    expected.length = 1;
    expected.first_be = 4'hF;
    for (int b = 0; b < 4; b++) expected.payload.push_back(found[carried].data[8*b+:8]);
    problem = expected.compare(tlp);
    if (problem != "")
      nk_report::error("MSI-X", $sformatf(
                       "message for vector %0d differs (%s): %s", vector, problem, tlp.sprint()));
    if (triggers[side][vector].size() == 0 || triggers[side][vector][0].at_cycle >= tlp.tx_time) begin
      // pool full and a full ring are seen only by their effects, so their interrupts are
      // counted for the tests that cause them
      if (side == SIDE_H && model.trk.built &&
          (vector == model.src_vec[SIDE_H][IRQ_POOL_FULL][4:0] ||
           vector == model.src_vec[SIDE_H][IRQ_OVERFLOW][4:0])) begin
        untriggered[vector]++;
        status_message(vector, tlp);
        lp_order.push_back('{kind: LP_MESSAGE, tx_time: tlp.tx_time});
        return;
      end
      nk_report::error(
          "MSI-X", $sformatf(
          "message for vector %0d of %s with no trigger: %s", vector, side_name(side), tlp.sprint()
          ));
      return;
    end
    if (triggers[side][vector][0].doorbell && !triggers[side][vector][0].maybe_covered &&
        masked_throughout(side, vector, triggers[side][vector][0].at_cycle + DOORBELL_TO_LP,
                          tlp.tx_time - LP_TO_TX))
      nk_report::error("MSI-X", $sformatf(
                       "vector %0d of %s sent while masked, ring at %0d, VCTRL from %0d, function from %0d: %s",
                       vector,
                       side_name(side),
                       triggers[side][vector][0].at_cycle,
                       mask_from[side][vector],
                       block_from[side],
                       tlp.sprint()
                       ));
    if (triggers[side][vector][0].cause != null && !triggers[side][vector][0].maybe_covered)
      check_posted_ahead(side, triggers[side][vector][0].cause.rx_time, $sformatf(
                         "MSI-X %0d", vector), triggers[side][vector][0].cause.rx_half);
    // A message answers the oldest trigger. The cycle in which the bridge chose it is not
    // seen, so the other triggers before it may have coalesced into it or may owe another
    // message; only a trigger with no message at all after it is an error.
    void'(triggers[side][vector].pop_front());
    for (int i = 0; i < triggers[side][vector].size(); i++)
    if (triggers[side][vector][i].at_cycle < tlp.tx_time)
      triggers[side][vector][i].maybe_covered = 1;
    messages[side][vector]++;
    if (side == SIDE_H) lp_order.push_back('{kind: LP_MESSAGE, tx_time: tlp.tx_time});
    coverage.sample_msix(side, vector);
    last_message[side][vector] = tlp.tx_time;
    trk_msix(side, vector, tlp);
  endfunction

  // Pool full and overflow are sticky statuses whose setting the model does not time, so
  // their messages are not matched to triggers. Each status sends one message when it goes
  // from clear to set, so the messages are bounded instead: pool full one after reset and
  // one for each clear of TRK_OVF bit 4, and overflow one for each guest that may have
  // overflowed and one more for each clear of its TRK_OVF bit 0. A clear while the last
  // message may still be on its way counts as a second chance, hence the cap of two.
  int unsigned pool_allowance = 1;
  int unsigned overflow_allowance[MAX_GUESTS];
  bit overflow_counted[MAX_GUESTS];

  function void pool_status_cleared();
    pool_allowance = (pool_allowance == 0) ? 1 : 2;
  endfunction

  function void overflow_status_cleared(int unsigned guest);
    if (!overflow_counted[guest]) return;
    overflow_allowance[guest] = (overflow_allowance[guest] == 0) ? 1 : 2;
  endfunction

  // a guest that is enabled, has been cut or has had overflow declared
  function bit guest_may_overflow(int unsigned guest);
    nk_trk_model trk = model.trk.guests[guest];
    if (trk.own_enable || trk.overflow_sticky || trk.epoch != 0 || trk.discards != 0) return 1;
    return 0;
  endfunction

  function void status_message(int vector, nk_tlp tlp);
    if (vector == model.src_vec[SIDE_H][IRQ_POOL_FULL][4:0]) begin
      if (pool_allowance == 0)
        nk_report::error("MSI-X", {"pool-full message while the pool-full status stayed set: ",
                                   tlp.sprint()});
      else pool_allowance--;
      return;
    end
    foreach (model.trk.guests[g]) begin
      if (g >= TRK_GUESTS || overflow_counted[g] || !guest_may_overflow(g)) continue;
      overflow_counted[g] = 1;
      overflow_allowance[g] = 1;
    end
    foreach (overflow_allowance[g])
    if (overflow_allowance[g] != 0) begin
      overflow_allowance[g]--;
      return;
    end
    nk_report::error("MSI-X", {"overflow message while every sticky overflow that may have been ",
                               "set stayed set: ", tlp.sprint()});
  endfunction

  // Bridge-made posted writes on H TX in the order they left: log writes and MSI-X messages.
  // LP takes them in turns, so tests that keep both waiting can read the turns off this list.
  typedef enum {
    LP_RECORD,
    LP_MESSAGE
  } lp_kind_e;
  typedef struct {
    lp_kind_e kind;
    longint tx_time;
  } lp_entry_t;
  lp_entry_t lp_order[$];

  // ---------------------------------------------------------------------------------------
  // dirty-page log

  // Log writes of a guest's epoch N leave behind every chassis write decoded at or before
  // that guest's cut.
  function void check_epoch_data_ahead(nk_trk_model trk, int unsigned epoch, string what);
    for (int i = 0; i < forwarded[SIDE_H][0].size(); i++) begin
      nk_expect write = forwarded[SIDE_H][0][i];
      int decoded = write.src.guest_epoch[trk.guest];
      if (write.src.aborted || write.may_vanish) continue;
      if (write.src.rx_side == SIDE_C && decoded >= 0 && decoded <= int'(epoch)) begin
        nk_report::error("tracker", $sformatf(
                         "%s of guest %0d epoch %0d passed its data write %s",
                         what, trk.guest, epoch, write.src.sprint()));
        return;
      end
    end
  endfunction

  function nk_epoch_log draining_log(nk_trk_model trk, string what, nk_tlp tlp);
    int number = trk.oldest_open_drain();
    if (number < 0) begin
      nk_report::error("tracker", $sformatf(
                       "%s of guest %0d with no epoch closed: %s", what, trk.guest, tlp.sprint()));
      return null;
    end
    return trk.logs[number];
  endfunction

  // Each guest's records, producer index and completion record follow one another in that
  // order. Guests are told apart by their ring and addresses, and complete in any order.
  function void observe_log_write(nk_tlp tlp, int guest);
    nk_trk_model trk = model.trk.guests[guest];
    nk_epoch_log log;
    local_posted_seen[SIDE_H]++;
    local_posted_tx[SIDE_H].push_back(tlp.tx_time);
    if (local_posted_tx[SIDE_H].size() > MSIX_HISTORY) void'(local_posted_tx[SIDE_H].pop_front());
    lp_order.push_back('{kind: LP_RECORD, tx_time: tlp.tx_time});
    host_mem.write_tlp(tlp);
    if (tlp.req_id != model.cfg[SIDE_H].bdf)
      nk_report::error("tracker", {"log write with another requester ID: ", tlp.sprint()});
    if (trk.in_ring(tlp.addr)) begin
      log = draining_log(trk, "log record", tlp);
      if (log == null) return;
      if (log.first_lp_time < 0) begin
        log.first_lp_time = tlp.tx_time;
        check_epoch_data_ahead(trk, log.number, "log record");
      end
      log.seen_record = 1;
      log.writes_seen++;
      for (int i = 0; i < tlp.payload.size() / SLOT_BYTES; i++)
        log.landed[ring_slot(trk, 32'((tlp.addr - trk.ring_base) / SLOT_BYTES), i)] = 1;
      if (log.seen_pidx)
        nk_report::error("tracker", $sformatf("log record of guest %0d after its producer index",
                                              guest));
      return;
    end
    if (tlp.addr == trk.pidx_used()) begin
      log = draining_log(trk, "producer index", tlp);
      if (log == null) return;
      if (log.first_lp_time < 0) begin
        log.first_lp_time = tlp.tx_time;
        check_epoch_data_ahead(trk, log.number, "producer index");
      end
      if (tlp.payload.size() != 4)
        nk_report::error("tracker", {"producer index write is not one dword: ", tlp.sprint()});
      log.seen_pidx = 1;
      log.writes_seen++;
      read_records(trk, log, {tlp.payload[3], tlp.payload[2], tlp.payload[1], tlp.payload[0]},
                   tlp.tx_time);
      return;
    end
    log = draining_log(trk, "completion record", tlp);
    if (log == null) return;
    // A host flush can drop the producer index while the record, made after the flush,
    // is kept. The record's own index then stands for the dropped write.
    if (!log.seen_pidx && drained_through_containment(log, tlp.tx_time) &&
        tlp.payload.size() == CREC_BYTES) begin
      nk_report::debug("tracker", $sformatf(
                       "guest %0d epoch %0d: producer index dropped by the flush", guest,
                       log.number));
      read_records(trk, log, {tlp.payload[19], tlp.payload[18], tlp.payload[17], tlp.payload[16]},
                   tlp.tx_time);
    end else if (!log.seen_pidx)
      nk_report::error("tracker", $sformatf(
                       "completion record of guest %0d before its producer index", guest));
    if (log.first_lp_time < 0) begin
      log.first_lp_time = tlp.tx_time;
      check_epoch_data_ahead(trk, log.number, "completion record");
    end
    if (tlp.addr != log.crec_addr || tlp.payload.size() != CREC_BYTES) begin
      nk_report::error("tracker", {"completion record is not one 32-byte write: ", tlp.sprint()});
      return;
    end
    if (log.seen_msix)
      nk_report::error("tracker", $sformatf(
                       "epoch interrupt of guest %0d epoch %0d before its completion record",
                       guest, log.number));
    log.crec_time = tlp.tx_time;
    log.crec_order = tlp.tx_order();
    log.seen_crec = 1;
    log.completed = 1;
    log.writes_seen++;
    check_crec(trk, log, tlp);
    model.epoch_counted(guest, tlp.tx_time);
    model.drain_ended(guest, tlp.tx_time);
  endfunction

  // A log write that starts on H TX after the start band of a host containment was made
  // after the flush, so the epoch was still draining when the containment began.
  function bit drained_through_containment(nk_epoch_log log, longint tx_time);
    return log.host_contained >= 0 && tx_time > log.host_contained + CONTAIN_START_BAND;
  endfunction

  // Flag of a record after a host containment entered in W. The epoch drained when the
  // containment began exactly when the record entered LP in some E >= W. A record on H TX
  // after the start band, or an EPOCHS_CNT read from W + 1 on that does not count the epoch,
  // puts E at W or later. A record on H TX by W + 2, or a read by W + 1 that counts it, puts
  // E before W. Only a record in W + 3 with no deciding read stays open, because it entered
  // LP in W if it waited for nothing there and earlier if it waited.
  function nk_contain_verdict_e contain_verdict(nk_epoch_log log, longint tx_time);
    longint entry = log.host_contained;
    if (drained_through_containment(log, tx_time) || log.entry_lowest >= entry)
      return VERDICT_REQUIRED;
    if (tx_time <= entry + 2 || log.entry_highest >= 0 && log.entry_highest <= entry - 1)
      return VERDICT_EXCLUDED;
    return VERDICT_OPEN;
  endfunction

  function void settle_contained_drain(nk_trk_model trk, nk_epoch_log log, longint tx_time);
    if (log.host_contained < 0) return;
    log.contain_verdict = contain_verdict(log, tx_time);
    nk_report::debug("tracker", $sformatf(
                     "guest %0d epoch %0d record on H TX at %0d, host contained at %0d: %s",
                     trk.guest, log.number, tx_time, log.host_contained,
                     log.contain_verdict.name()));
    if (log.contain_verdict == VERDICT_REQUIRED) log.overflow_certain = 1;
    if (log.contain_verdict == VERDICT_EXCLUDED)
      log.overflow_possible = log.possible_before_contain || log.overflow_certain;
  endfunction

  // an open flag settled by a read answered after the record
  function void revisit_contained_drain(nk_epoch_log log);
    if (log.contain_verdict != VERDICT_OPEN) return;
    log.contain_verdict = contain_verdict(log, log.crec_time);
    if (log.contain_verdict == VERDICT_REQUIRED && !log.declared_overflow)
      nk_report::error("tracker", $sformatf(
                       {"epoch %0d of guest %0d drained when the host was contained but ",
                        "declares no overflow"}, log.number, log.guest));
    if (log.contain_verdict == VERDICT_EXCLUDED && log.declared_overflow &&
        !log.possible_before_contain && !log.overflow_certain)
      nk_report::error("tracker", $sformatf(
                       "epoch %0d of guest %0d declares an overflow the model cannot see",
                       log.number, log.guest));
  endfunction

  function void read_records(nk_trk_model trk, nk_epoch_log log, bit [31:0] new_producer,
                            longint tx_time);
    bit [31:0] slot = trk.producer;
    if (new_producer >= trk.ring_size) begin
      nk_report::error("tracker", $sformatf("producer index %0d beyond the ring", new_producer));
      return;
    end
    // The flush may have dropped record writes whose slots the index still counts. Those
    // slots hold stale data, so only the slots that a kept write reached are read.
    if (drained_through_containment(log, tx_time)) begin
      check_landed_records(trk, log, new_producer);
      trk.records_open = 1;
      trk.producer = new_producer;
      return;
    end
    while (slot != new_producer) begin
      bit [127:0] data = read_slot(trk, slot);
      bit [  1:0] kind = data[1:0];
      bit [ 45:0] key = {data[7:5], data[58:16]};
      if (data[15:8] != log.number[7:0])
        nk_report::error(
            "tracker", $sformatf(
            "record at slot %0d names epoch %0d in epoch %0d", slot, data[15:8], log.number));
      if (kind == 1) begin
        int unsigned word = data[4:2];
        if (data[63:59] != 0) nk_report::error("tracker", "short record with reserved bits set");
        if (data[127:64] == 0) nk_report::error("tracker", "short record of an empty word");
        if (!log.reported.exists(key)) log.reported[key] = '0;
        log.reported[key][64*word+:64] |= data[127:64];
        log.record_slots++;
        trk.records_count++;
        coverage.sample_record(1, 0);
        slot = (slot + 1) & (trk.ring_size - 1);
      end else if (kind == 2) begin
        if (data[4:2] != 0 || data[127:59] != 0)
          nk_report::error("tracker", "full record header with reserved bits set");
        if (!log.reported.exists(key)) log.reported[key] = '0;
        for (int i = 1; i <= 4; i++) begin
          bit [127:0] words;
          slot = (slot + 1) & (trk.ring_size - 1);
          if (slot == new_producer) begin
            nk_report::error("tracker", "full record cut short by the producer index");
            break;
          end
          words = read_slot(trk, slot);
          log.reported[key][128*(i-1)+:128] |= words;
        end
        log.record_slots += FULL_RECORD_SLOTS;
        trk.records_count++;
        coverage.sample_record(2, 0);
        if (slot != new_producer) slot = (slot + 1) & (trk.ring_size - 1);
      end else begin
        nk_report::error("tracker", $sformatf("record of type %0d at slot %0d", kind, slot));
        slot = (slot + 1) & (trk.ring_size - 1);
      end
    end
    trk.producer = new_producer;
  endfunction

  function bit [127:0] read_slot(nk_trk_model trk, bit [31:0] slot);
    bit [63:0] addr = trk.ring_base_used() + 64'(slot) * SLOT_BYTES;
    return {host_mem.read_qword(addr + 8), host_mem.read_qword(addr)};
  endfunction

  static function bit [31:0] ring_slot(nk_trk_model trk, bit [31:0] first, int unsigned offset);
    return (first + offset) & (trk.ring_size - 1);
  endfunction

  // Pages a record of the epoch may name: those of its tracked writes, in the form seen on
  // TX, or in either form for a write that a flush dropped after it was counted as forwarded.
  function void writable_pages(nk_epoch_log log, output bit [511:0] pages[bit [45:0]]);
    pages.delete();
    foreach (log.writes[i]) begin
      nk_expect write = log.writes[i];
      if (write.src.aborted || write.must_nullify) continue;
      for (int form = 0; form < 2; form++) begin
        nk_tlp tlp = (form == 0) ? write.exp : write.alt;
        bit [45:0] key;
        if (tlp == null || (write.chosen >= 0 && write.chosen != form)) continue;
        key = {3'((form == 0) ? write.window : write.alt_window), tlp.addr[63:21]};
        if (!pages.exists(key)) pages[key] = '0;
        pages[key][tlp.addr[20:12]] = 1'b1;
      end
    end
  endfunction

  // Records of an epoch drained through a host containment, read from the slots that its
  // kept log writes reached. These form runs between the slots of dropped writes. The first
  // run, when it starts at the epoch's first slot, is read like a whole log. A later run may
  // start inside a full record whose header was dropped, so it is read from each of its
  // first five slots in turn, and one of these readings must give well-formed records of the
  // epoch that name only its written pages. Bitmap slots whose header was dropped name no
  // region and are not checked.
  function void check_landed_records(nk_trk_model trk, nk_epoch_log log, bit [31:0] new_producer);
    bit [511:0] written[bit [45:0]];
    bit [511:0] pages[bit [45:0]];
    int unsigned total = (new_producer - trk.producer) & (trk.ring_size - 1);
    int unsigned position;
    int unsigned runs;
    writable_pages(log, written);
    while (position < total) begin
      int unsigned first;
      bit passed = 0;
      if (!log.landed.exists(ring_slot(trk, trk.producer, position))) begin
        position++;
        continue;
      end
      first = position;
      while (position < total && log.landed.exists(ring_slot(trk, trk.producer, position)))
        position++;
      runs++;
      nk_report::debug("tracker", $sformatf("epoch %0d of guest %0d: landed slots %0d to %0d",
                                            log.number, trk.guest,
                                            ring_slot(trk, trk.producer, first),
                                            ring_slot(trk, trk.producer, position - 1)));
      if (first == 0) begin
        passed = read_landed_run(trk, log, written, first, position, total, 0, 1, pages);
      end else begin
        for (int skip = 0; skip < FULL_RECORD_SLOTS && !passed; skip++)
          passed = read_landed_run(trk, log, written, first, position, total, skip, 0, pages);
        if (!passed)
          nk_report::error("tracker", $sformatf(
                           {"epoch %0d of guest %0d, drained through a host containment: the ",
                            "landed slots %0d to %0d read as no well-formed records of the ",
                            "epoch's written pages"},
                           log.number, trk.guest, ring_slot(trk, trk.producer, first),
                           ring_slot(trk, trk.producer, position - 1)));
      end
      if (!passed) continue;
      foreach (pages[key]) begin
        if (!log.reported.exists(key)) log.reported[key] = '0;
        log.reported[key] |= pages[key];
      end
    end
    landed_runs += runs;
    nk_report::debug("tracker", $sformatf(
                     "epoch %0d of guest %0d: %0d runs of landed slots under producer index %0d",
                     log.number, trk.guest, runs, new_producer));
  endfunction

  // One run of landed slots, positions first to stop - 1 counted from the epoch's first slot,
  // read from first + skip on. The records of the last run end at the producer index.
  function bit read_landed_run(nk_trk_model trk, nk_epoch_log log,
                               bit [511:0] written[bit [45:0]], int unsigned first,
                               int unsigned stop, int unsigned total, int unsigned skip,
                               bit report, output bit [511:0] pages[bit [45:0]]);
    int unsigned position = first + skip;
    bit passed = 1;
    pages.delete();
    while (position < stop) begin
      bit [31:0] slot = ring_slot(trk, trk.producer, position);
      bit [127:0] data = read_slot(trk, slot);
      bit [45:0] key = {data[7:5], data[58:16]};
      string problem = "";
      if (data[15:8] != log.number[7:0]) problem = $sformatf("names epoch %0d", data[15:8]);
      else if (data[1:0] == 1 && (data[63:59] != 0 || data[127:64] == 0))
        problem = "is a short record with reserved bits set or an empty word";
      else if (data[1:0] == 2 && (data[4:2] != 0 || data[127:59] != 0))
        problem = "is a full record header with reserved bits set";
      else if (data[1:0] != 1 && data[1:0] != 2) problem = $sformatf("is of type %0d", data[1:0]);
      else if (data[1:0] == 2 && stop == total && position + FULL_RECORD_SLOTS > stop)
        problem = "is a full record cut short by the producer index";
      if (problem != "") begin
        if (report)
          nk_report::error("tracker", $sformatf(
                           "landed record at slot %0d of epoch %0d, drained through a host containment, %s",
                           slot, log.number, problem));
        return 0;
      end
      if (!pages.exists(key)) pages[key] = '0;
      if (data[1:0] == 1) begin
        pages[key][64*data[4:2]+:64] |= data[127:64];
        position++;
        continue;
      end
      for (int i = 1; i < FULL_RECORD_SLOTS; i++)
      if (position + i < stop)
        pages[key][128*(i-1)+:128] |= read_slot(trk, ring_slot(trk, trk.producer, position + i));
      position += FULL_RECORD_SLOTS;
    end
    foreach (pages[key]) begin
      bit [511:0] extra = written.exists(key) ? (pages[key] & ~written[key]) : pages[key];
      if (extra == 0) continue;
      if (report)
        nk_report::error("tracker", $sformatf(
                         {"epoch %0d, drained through a host containment, has a landed record ",
                          "of unwritten pages in window %0d region %h: %h"},
                         log.number, key[45:43], key[42:0], extra));
      passed = 0;
    end
    return passed;
  endfunction

  // The model opens an epoch by the refused cut in T - 1 or T, T being the cycle in which the
  // previous completion record is on H TX. When that record waited in LP, an earlier refused
  // cut after the previous cut opened it instead, and its cut time names that cut. The model
  // takes it then, as long as no chassis write of the guest arrived in between.
  function bit cut_taken_earlier(nk_trk_model trk, nk_epoch_log log, bit [63:0] reported);
    longint fired;
    if (log.cut_earliest < 0 || reported > log.cut_time) return 0;
    fired = log.cut_edge - longint'(log.cut_time - reported);
    if (fired < log.cut_earliest || !trk.refused_at.exists(fired)) return 0;
    foreach (log.writes[i]) if (log.writes[i].src.rx_time >= fired) return 0;
    nk_report::debug("tracker", $sformatf("epoch %0d of guest %0d was cut at %0d, not %0d",
                                          log.number, trk.guest, fired, log.cut_edge));
    log.cut_edge = fired;
    log.cut_time = reported;
    return 1;
  endfunction

  function void check_crec(nk_trk_model trk, nk_epoch_log log, nk_tlp tlp);
    bit [31:0] dw[8];
    bit [511:0] expected[bit [45:0]];
    bit [511:0] possible[bit [45:0]];
    int unsigned lost;
    bit overflow;
    bit discarded;
    bit ring_full;
    bit alone;
    for (int i = 0; i < 8; i++)
    dw[i] = {tlp.payload[4*i+3], tlp.payload[4*i+2], tlp.payload[4*i+1], tlp.payload[4*i]};
    if (dw[0] != log.number)
      nk_report::error("tracker", $sformatf(
                       "completion record names epoch %0d, expected %0d", dw[0], log.number));
    if ({dw[3], dw[2]} != log.cut_time && !cut_taken_earlier(trk, log, {dw[3], dw[2]}))
      nk_report::error(
          "tracker", $sformatf(
          "cut time of epoch %0d is %0d, expected %0d", log.number, {dw[3], dw[2]}, log.cut_time));
    if (dw[4] != trk.producer)
      nk_report::error(
          "tracker", $sformatf(
          "completion record producer index %0d, producer index write %0d", dw[4], trk.producer));
    if (dw[5] != 0 || dw[6] != 0 || dw[7] != 0 || dw[1][31:11] != 0 || dw[1][7:1] != 0)
      nk_report::error("tracker", "completion record with reserved bits set");
    if (dw[1][10:8] != trk.guest)
      nk_report::error("tracker", $sformatf(
                       "completion record of guest %0d names guest %0d", trk.guest, dw[1][10:8]));
    settle_contained_drain(trk, log, tlp.tx_time);
    overflow = dw[1][0];
    log.declared_overflow = overflow;
    // Declaring overflow sets the sticky status, which the model cannot time for a full ring.
    if (overflow && trk.ovf_clear_edge < log.cut_edge) trk.overflow_sticky = 1;
    if (overflow) coverage.sample_record(0, 1);
    ring_full = overflow && log.host_contained < 0 && trk.discards == 0;
    foreach (last_record[g]) begin
      nk_epoch_log other = last_record[g];
      if (g == trk.guest || other == null || other.cut_edge != log.cut_edge) continue;
      if (ring_full && !other.declared_overflow || !overflow && last_ring_full[g]) alone = 1;
    end
    last_record[trk.guest] = log;
    last_ring_full[trk.guest] = ring_full;
    coverage.sample_guest_record(trk.guest, overflow, ring_full, alone);
    trk.expected_pages(log, expected, possible, lost);
    ring_fit(trk, log, expected);
    discarded = check_parked_writes(trk, log, expected, overflow, tlp.tx_time);
    // an overflow that the model cannot explain may come with a discard it did not predict
    if (overflow && !log.overflow_certain && !discarded) trk.discards_open = 1;
    if (!overflow && log.overflow_certain)
      nk_report::error("tracker", $sformatf(
                       "epoch %0d lost records but declares no overflow", log.number));
    if (overflow && !log.overflow_possible)
      nk_report::error("tracker", $sformatf(
                       "epoch %0d declares an overflow the model cannot see", log.number));
    // reported pages must have been written in this epoch
    foreach (log.reported[key]) begin
      bit [511:0] extra;
      extra = possible.exists(key) ? (log.reported[key] & ~possible[key]) : log.reported[key];
      if (extra != 0)
        nk_report::error("tracker", $sformatf(
                         "epoch %0d reports unwritten pages in window %0d region %h: %h",
                         log.number,
                         key[45:43],
                         key[42:0],
                         extra
                         ));
    end
    // and, without overflow, every written page is reported. An epoch that had to declare
    // overflow is already in error, so its missing pages are not listed one by one.
    if (!overflow && !log.overflow_certain) begin
      foreach (expected[key]) begin
        bit [511:0] missing;
        missing = log.reported.exists(key) ? (expected[key] & ~log.reported[key]) : expected[key];
        if (missing != 0)
          nk_report::error("tracker", $sformatf(
                           "epoch %0d misses written pages in window %0d region %h: %h",
                           log.number,
                           key[45:43],
                           key[42:0],
                           missing
                           ));
      end
    end
    trk.overflow_pending[log.number%2] = 0;
    completed_logs.push_back(log);
    if (log.optional_irq_edge >= 0)
      withdraw_trigger(SIDE_H, model.src_vec[SIDE_H][epoch_source(trk.guest)][4:0],
                       log.optional_irq_edge);
    model.source_trigger(SIDE_H, epoch_source(trk.guest), tlp.tx_time, null);
    if (auto_consume) begin
      consume_requests++;
      consume_due[trk.guest] = 1;
      consume_value[trk.guest] = trk.producer;
    end
  endfunction

  // A parked write whose guest was cut while another guest drained either took a bin and is
  // reported in its epoch, or was discarded with overflow for that epoch. Which of the two it
  // was also gives the guest's DISCARD_CNT, when no other write of the epoch names its page
  // and the ring surely had room for the records. Returns 1 when one was found discarded.
  function bit check_parked_writes(nk_trk_model trk, nk_epoch_log log,
                                   bit [511:0] expected[bit [45:0]], bit overflow,
                                   longint tx_time);
    bit discarded;
    bit room = ring_has_room(trk, log, expected) && !drained_through_containment(log, tx_time);
    foreach (log.writes[i]) begin
      nk_expect write = log.writes[i];
      nk_tlp form;
      bit [45:0] key;
      bit reported = 0;
      bit shared_page = 0;
      if (!write.page_or_overflow || write.src.aborted || write.must_nullify || write.chosen < 0)
        continue;
      form = write.seen_form();
      key = {3'(write.seen_window()), form.addr[63:21]};
      reported = log.reported.exists(key) && log.reported[key][form.addr[20:12]];
      if (!reported && !overflow) begin
        nk_report::error("tracker", $sformatf(
                         {"parked write of guest %0d, cut while another guest drained, is ",
                          "neither reported in epoch %0d nor covered by its overflow: %s"},
                         trk.guest, log.number, write.src.sprint()));
        continue;
      end
      foreach (log.writes[j]) begin
        nk_expect other = log.writes[j];
        nk_tlp other_form;
        if (j == i || other.src.aborted || other.must_nullify || other.chosen < 0) continue;
        other_form = other.seen_form();
        if (other.seen_window() == write.seen_window() &&
            other_form.addr[63:12] == form.addr[63:12])
          shared_page = 1;
      end
      if (reported) parked_reported++;
      else parked_discarded++;
      if (reported && !shared_page) continue;
      if (!reported && room) begin
        trk.discards++;
        discarded = 1;
      end else trk.discards_open = 1;
    end
    return discarded;
  endfunction

  // the records surely fit the room left at the cut, by the margin of ring_fit
  function bit ring_has_room(nk_trk_model trk, nk_epoch_log log, bit [511:0] expected[bit [45:0]]);
    int unsigned fewest;
    int unsigned room = (log.consumer_at_cut - log.producer_at_cut - 1) & (trk.ring_size - 1);
    foreach (expected[key]) fewest += nk_trk_model::slots_of(expected[key]);
    return fewest + 64 <= room;
  endfunction

  // Would the epoch's records fit the ring? They surely do not when even the fewest slots
  // exceed the room left at the cut with the consumer standing still, and may not when the
  // room is close, because a bin visited twice writes more records.
  function void ring_fit(nk_trk_model trk, nk_epoch_log log, bit [511:0] expected[bit [45:0]]);
    int unsigned fewest;
    int unsigned room;
    foreach (expected[key]) fewest += nk_trk_model::slots_of(expected[key]);
    room = (log.consumer_at_cut - log.producer_at_cut - 1) & (trk.ring_size - 1);
    if (fewest > trk.ring_size - 1 || (!auto_consume && fewest > room)) log.overflow_certain = 1;
    if (fewest + 64 > room) log.overflow_possible = 1;
    if (log.overflow_certain) log.overflow_possible = 1;
  endfunction

  // One message answers every epoch, of every guest on that vector, whose record went out
  // before it, because the triggers of a masked or shared vector leave one pending message.
  function void trk_msix(side_e side, int vector, nk_tlp tlp);
    bit epoch_vector;
    bit answered;
    if (side != SIDE_H || !model.trk.built) return;
    foreach (model.trk.guests[g]) begin
      nk_trk_model trk = model.trk.guests[g];
      nk_epoch_log log;
      if (vector != model.src_vec[SIDE_H][epoch_source(g)][4:0] || !trk.writes_logs()) continue;
      epoch_vector = 1;
      foreach (trk.logs[number]) begin
        nk_epoch_log owed = trk.logs[number];
        // a record that the flush of a host containment may have dropped
        if (!owed.seen_crec && owed.optional_irq_edge >= 0 && !owed.seen_msix) begin
          owed.seen_msix = 1;
          if (log == null) log = owed;
          continue;
        end
        if (!owed.seen_crec || owed.seen_msix || owed.crec_order >= tlp.tx_order()) continue;
        owed.msix_time = tlp.tx_time;
        owed.seen_msix = 1;
        if (log == null) log = owed;
      end
      if (log == null) continue;
      answered = 1;
    end
    if (epoch_vector && !answered)
      nk_report::error("tracker", {"epoch interrupt before any completion record: ", tlp.sprint()});
  endfunction

  // ---------------------------------------------------------------------------------------
  // end of test

  function void final_checks(longint now);
    coverage.summary();
    ledger.summary();
    foreach (model.trk.guests[g]) begin
      nk_trk_model trk = model.trk.guests[g];
      foreach (trk.logs[number])
      if (trk.logs[number].closed && !trk.logs[number].completed)
        nk_report::error("tracker", $sformatf(
                         "epoch %0d of guest %0d was cut but never completed", number, g));
    end
    for (int side = 0; side < 2; side++) begin
      for (int kind = 0; kind < 3; kind++) begin
        for (int i = 0; i < forwarded[side][kind].size(); i++) begin
          nk_expect entry = forwarded[side][kind][i];
          if (entry.src.aborted || entry.may_vanish) continue;
          nk_report::error("scoreboard", {"never seen on TX: ", entry.sprint()});
        end
      end
      begin
        nk_outstanding open[bit [25:0]] = outstanding[side];
        foreach (open[key])
        nk_report::error("scoreboard", {"request never answered: ", open[key].request.sprint()});
      end
      for (int vector = 0; vector < NUM_VEC; vector++) begin
        if (triggers[side][vector].size() != 0 && !triggers[side][vector][$].maybe_covered &&
            !model.vector_masked(
                side_e'(side), vector
            ))
          nk_report::error("MSI-X", $sformatf(
                           "vector %0d of %s triggered at edge %0d, no message",
                           vector,
                           side_name(
                               side_e'(side)
                           ),
                           triggers[side][vector][0].at_cycle
                           ));
      end
    end
  endfunction
endclass

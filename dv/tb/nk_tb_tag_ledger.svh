// Tracker tags as the ports show them, for the reuse check on forwarded requests

class nk_tag_ledger;
  // Earliest reuse, as first beat of the new request on TX: e + 9 after a completion whose
  // last beat is on RX in cycle e, and q + 3 after a quarantine release applied in cycle q.
  localparam int RELEASE_TO_TX = 9;
  localparam int QUARANTINE_TO_TX = 3;

  // the request that holds each tag, or null once released or retired
  nk_tlp holder[2][NUM_TAGS];
  // first TX cycle at which a request may carry the tag again, and why it was held
  longint reuse_edge[2][NUM_TAGS];
  string held_by[2][NUM_TAGS];

  // cycles past the first allowed at each tag's last reuse, -1 for a first use
  longint margin_of[2][NUM_TAGS];

  nk_coverage coverage;
  longint checked;
  longint reuses;
  // closest reuse to its first allowed cycle, per way of freeing
  longint closest[string];

  function new();
    clear();
  endfunction

  function void clear();
    foreach (holder[side, tag]) begin
      holder[side][tag] = null;
      reuse_edge[side][tag] = -1;
      held_by[side][tag] = "";
      margin_of[side][tag] = -1;
    end
  endfunction

  // a forwarded request with its tracker tag, first beat on TX in cycle tx_edge
  function void take(side_e egress, int tag, nk_tlp request, longint tx_edge);
    string where = {"tag ledger ", side_name(egress), " TX"};
    checked++;
    margin_of[egress][tag] = -1;
    if (holder[egress][tag] != null) begin
      nk_report::error(where, $sformatf(
                       "tag %0d carried at %0d while still live for %s (first beat on TX at %0d)",
                       tag,
                       tx_edge,
                       holder[egress][tag].sprint(),
                       holder[egress][tag].tx_time
                       ));
    end else if (reuse_edge[egress][tag] >= 0) begin
      longint margin = tx_edge - reuse_edge[egress][tag];
      if (margin < 0)
        nk_report::error(where, $sformatf(
                         "tag %0d carried at %0d, %0d cycles before it may be reused (%s)",
                         tag,
                         tx_edge,
                         -margin,
                         held_by[egress][tag]
                         ));
      else begin
        string way = held_by[egress][tag].substr(0, 9);
        reuses++;
        margin_of[egress][tag] = margin;
        if (!closest.exists(way) || margin < closest[way]) closest[way] = margin;
        if (coverage != null) coverage.sample_reuse(way == "quarantine", margin);
      end
    end
    holder[egress][tag] = request;
    reuse_edge[egress][tag] = -1;
    held_by[egress][tag] = "";
  endfunction

  // a completion that ends the read, last beat on RX in cycle last_edge and good
  function void release_at(side_e egress, int tag, longint last_edge);
    holder[egress][tag] = null;
    reuse_edge[egress][tag] = last_edge + RELEASE_TO_TX;
    held_by[egress][tag] = $sformatf("completion, last beat on RX at %0d", last_edge);
  endfunction

  // Retired without its last byte: quarantined until free_edge, the earliest cycle in which
  // the release can be applied.
  function void quarantine(side_e egress, int tag, longint free_edge, string why);
    holder[egress][tag] = null;
    reuse_edge[egress][tag] = free_edge + QUARANTINE_TO_TX;
    held_by[egress][tag] = $sformatf("quarantine, %s, ends at %0d at the earliest", why, free_edge);
  endfunction

  // A completion may have ended the read before a quarantine reached its tag.
  function void may_release(side_e egress, int tag, longint last_edge);
    longint edge_if_released = last_edge + RELEASE_TO_TX;
    if (holder[egress][tag] != null) return;
    if (reuse_edge[egress][tag] > edge_if_released) begin
      reuse_edge[egress][tag] = edge_if_released;
      held_by[egress][tag] = {held_by[egress][tag], ", or a completion that may have ended it"};
    end
  endfunction

  // TMO_PRESCALE or TMO_LIMIT written: a quarantine may end from this cycle on.
  function void timeout_changed(side_e egress, longint at_edge);
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (holder[egress][tag] != null || reuse_edge[egress][tag] <= at_edge + QUARANTINE_TO_TX)
        continue;
      reuse_edge[egress][tag] = at_edge + QUARANTINE_TO_TX;
      held_by[egress][tag] = {held_by[egress][tag], ", timeout rewritten"};
    end
  endfunction

  function void summary();
    string text = $sformatf("tag ledger: %0d requests checked, %0d reuses after a release",
                            checked, reuses);
    foreach (closest[way])
      text = {text, $sformatf(", after a %s the closest was %0d cycles past the first allowed",
                              way, closest[way])};
    nk_report::info("scoreboard", text);
  endfunction
endclass

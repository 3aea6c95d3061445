// What the model expects of one TLP at a TX port

typedef enum int {
  EXP_FWD_P = 0,
  EXP_FWD_NP = 1,
  EXP_FWD_CPL = 2,
  EXP_LOCAL_CPL = 3,
  EXP_LOCAL_P = 4
} nk_exp_kind_e;

class nk_expect;
  static int unsigned next_id;
  int unsigned id;
  nk_exp_kind_e kind;
  side_e tx_side;
  nk_tlp src;
  nk_tlp exp;

  // A second acceptable form, when a table or window changed as this TLP was translated.
  // old_version and new_version number the two states of the window set.
  nk_tlp alt;
  int unsigned version;
  int unsigned alt_version;
  int chosen = -1;

  bit must_nullify;
  bit may_vanish;
  // a completion for a requester whose link went down; what happens to it is not specified
  bit orphan;
  // toward a side that entered containment: it may start on TX up to this edge, or is flushed
  longint flush_deadline = -1;
  // cut off on the TX pins by link down, so neither sent nor flushed
  bit lost_on_pins;
  bit tracked;
  // tracked or not, because tracking was switched on or off as it arrived
  bit maybe_tracked;
  // parked, and its guest cut while another guest drained: its page must be reported in its
  // epoch unless that epoch declares overflow
  bit page_or_overflow;
  int unsigned window;
  int unsigned alt_window;
  // guest of a chassis write, from its PASID entry or its window
  int unsigned guest;
  int epoch = -1;

  // non-posted: filled in when the request is seen on TX
  int tracker_tag = -1;
  // timeout completion: the edge of the cycle in which the model applies the expiry
  longint expiry_edge = -1;
  // timeout completion: parts of its read that may have been late, oldest first. The first
  // that has not left when the CA does was late with all after it, and the CA must carry
  // the bytes still owed before it.
  nk_expect late_parts[$];
  // register read data, UR or CA answer: first cycle it may wait in the local request queue
  longint queued_edge = -1;

  // forwarded completions: the tracker entry it updates
  int unsigned delivered_bytes;

  function new(nk_exp_kind_e kind, side_e tx_side, nk_tlp src, nk_tlp exp);
    id = next_id++;
    this.kind = kind;
    this.tx_side = tx_side;
    this.src = src;
    this.exp = exp;
  endfunction

  // the form that went out, once matched
  function nk_tlp seen_form();
    return (chosen == 1) ? alt : exp;
  endfunction

  function int unsigned seen_window();
    return (chosen == 1) ? alt_window : window;
  endfunction

  function string sprint();
    string text;
    text = $sformatf("exp#%0d kind=%0d to %s: %s", id, kind, side_name(tx_side), exp.sprint());
    if (alt != null) text = {text, " or ", alt.sprint()};
    if (must_nullify) text = {text, " (nullify)"};
    if (src != null) text = {text, " from ", src.sprint()};
    return text;
  endfunction
endclass

// A non-posted request seen from its requester: it must end with exactly one answer.
class nk_outstanding;
  nk_tlp request;
  side_e side;
  int unsigned total_bytes;
  int unsigned received_bytes;
  bit forwarded;
  bit done;
  bit timeout_allowed;
  nk_expect local_answer;
  // the forwarded request was lost on a link that went down, so it ends by timeout
  bit lost;
  // the requester entered containment: an answer may start on TX only up to this edge,
  // unless any answer is allowed
  longint silenced_edge = -1;
  bit answer_optional;

  function new(nk_tlp request, side_e side);
    this.request = request;
    this.side = side;
  endfunction
endclass

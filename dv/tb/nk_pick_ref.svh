// Reference of a non-posted tracker's expiry and quarantine release picks, written from
// the pick rules alone. It is stepped from a reset through a window of cycles and lists the
// cycle and tag of every expiry and release. Cycles are those of the tracker's ports.

localparam int unsigned PICK_TAGS = 256;
localparam int unsigned PICK_SLOTS = 3;
localparam longint PICK_NEVER = 64'h3fff_ffff_ffff_ffff;

typedef struct {
  longint cycle;
  int unsigned tag;
} nk_pick_event_t;

// Round-robin pick of one tracker. The candidate chosen in a cycle goes in the next cycle if
// it is still due and has room, and a candidate held back for room keeps its turn.
class nk_pick_rr;
  bit cand_valid;
  int unsigned cand;
  int unsigned pointer = PICK_TAGS - 1;

  function nk_pick_rr copy();
    nk_pick_rr twin = new();
    twin.cand_valid = cand_valid;
    twin.cand = cand;
    twin.pointer = pointer;
    return twin;
  endfunction

  // one cycle, given the tags due in it: the tag that goes, or -1
  function int step(bit due[PICK_TAGS], bit room, output bit hold);
    int picked = -1;
    if (cand_valid && due[cand] && room) picked = cand;
    hold = cand_valid && !room;
    if (!hold) begin
      bit last_valid = cand_valid;
      int unsigned last = cand;
      cand_valid = 1'b0;
      for (int unsigned k = 1; k <= PICK_TAGS && !cand_valid; k++) begin
        int unsigned t = (pointer + k) % PICK_TAGS;
        if (due[t] && !(last_valid && t == last)) begin
          cand_valid = 1'b1;
          cand = t;
        end
      end
      if (cand_valid) pointer = cand;
    end
    return picked;
  endfunction
endclass

class nk_pick_ref;
  longint reset_cycle;
  longint tick0 = -1;
  longint period = 1;
  longint limit_from[$];
  int unsigned limit_value[$];
  longint contained_from[$];
  longint contained_to[$];
  bit ready_low[longint];

  // lives of each tag: first live cycle, and the first cycle after a completion ended it
  longint live_from[PICK_TAGS][$];
  longint live_to[PICK_TAGS][$];
  longint age_from[PICK_TAGS][$];
  longint busy_from[PICK_TAGS][$];
  longint busy_to[PICK_TAGS][$];

  // results
  nk_pick_event_t expiries[$];
  nk_pick_event_t releases[$];
  int unsigned holds;
  string problems[$];

  function new(longint reset_cycle);
    this.reset_cycle = reset_cycle;
    set_limit(reset_cycle, 100);
  endfunction

  // ticks in cycle first and every period cycles after it
  function void set_ticks(longint first, longint period);
    tick0 = first;
    this.period = period;
  endfunction

  function void set_limit(longint from, int unsigned value);
    limit_from.push_back(from);
    limit_value.push_back(value);
  endfunction

  // The age counts ticks from two cycles after the take, and the tag is due from the cycle
  // after that at the earliest.
  function void add_take(int unsigned tag, longint take_cycle, longint freed = PICK_NEVER);
    live_from[tag].push_back(take_cycle + 3);
    age_from[tag].push_back(take_cycle + 2);
    live_to[tag].push_back(freed);
  endfunction

  // a side contained in cycles from to to, to not included
  function void add_containment(longint from, longint to = PICK_NEVER);
    contained_from.push_back(from);
    contained_to.push_back(to);
  endfunction

  function bit contained_in(longint c);
    foreach (contained_from[i]) if (contained_from[i] <= c && c < contained_to[i]) return 1'b1;
    return 1'b0;
  endfunction

  // not due in cycles from to to, both included
  function void add_busy(int unsigned tag, longint from, longint to);
    busy_from[tag].push_back(from);
    busy_to[tag].push_back(to);
  endfunction

  function int unsigned limit_at(longint c);
    int unsigned value = 0;
    foreach (limit_from[i]) if (limit_from[i] <= c) value = limit_value[i];
    return value;
  endfunction

  // number of ticks in cycles a to b
  function longint ticks_in(longint a, longint b);
    longint first;
    if (tick0 < 0 || b < tick0 || b < a) return 0;
    if (a < tick0) a = tick0;
    first = tick0 + ((a - tick0 + period - 1) / period) * period;
    if (first > b) return 0;
    return (b - first) / period + 1;
  endfunction

  function bit busy_in(int unsigned tag, longint c);
    for (int i = 0; i < busy_from[tag].size(); i++)
    if (busy_from[tag][i] <= c && c <= busy_to[tag][i]) return 1'b1;
    return 1'b0;
  endfunction

  function void run(longint stop);
    bit live[PICK_TAGS];
    bit quarantined[PICK_TAGS];
    longint since[PICK_TAGS];
    int life[PICK_TAGS];
    nk_pick_rr expiry_pick = new();
    nk_pick_rr release_pick = new();
    int unsigned queued = 0;
    bit expired_prev = 1'b0;

    expiries.delete();
    releases.delete();
    problems.delete();
    holds = 0;
    foreach (life[t]) begin
      life[t] = -1;
      live[t] = 1'b0;
      quarantined[t] = 1'b0;
    end

    for (longint c = reset_cycle; c < stop; c++) begin
      bit due[PICK_TAGS];
      bit freeable[PICK_TAGS];
      int unsigned limit = limit_at(c);
      bit room;
      bit hold;
      bit released_hold;
      int expired = -1;
      int freed = -1;

      // lives that begin or that a completion ends
      for (int unsigned t = 0; t < PICK_TAGS; t++) begin
        if (live[t] && live_to[t][life[t]] == c) live[t] = 1'b0;
        if (life[t] + 1 < live_from[t].size() && live_from[t][life[t]+1] == c) begin
          if (live[t] || quarantined[t])
            problems.push_back($sformatf("tag %0d taken in cycle %0d while not free", t, c - 3));
          life[t]++;
          live[t] = 1'b1;
          quarantined[t] = 1'b0;
          since[t] = age_from[t][life[t]];
        end
      end

      // A tick counts toward an age from the end of the cycle after it. Quarantine ages
      // count from the expiry cycle.
      for (int unsigned t = 0; t < PICK_TAGS; t++) begin
        due[t] = live[t] && !busy_in(t, c) &&
            (contained_in(c) || (limit != 0 && ticks_in(since[t], c - 2) >= limit));
        freeable[t] = quarantined[t] && (limit == 0 || ticks_in(since[t], c - 2) >= limit);
      end

      room = queued + expired_prev < PICK_SLOTS;
      expired = expiry_pick.step(due, room, hold);
      if (hold) holds++;
      freed = release_pick.step(freeable, 1'b1, released_hold);

      if (expired >= 0) begin
        live[expired] = 1'b0;
        quarantined[expired] = 1'b1;
        since[expired] = c;
        expiries.push_back('{cycle: c, tag: expired});
      end
      if (freed >= 0) begin
        quarantined[freed] = 1'b0;
        releases.push_back('{cycle: c, tag: freed});
      end

      // timeout request queue: a request enters in the cycle after its expiry
      if (queued > 0 && !ready_low.exists(c)) queued--;
      if (expired_prev) queued++;
      expired_prev = expired >= 0;
    end
  endfunction

  function int find(nk_pick_event_t list[$], int unsigned tag, longint after = -1);
    foreach (list[i]) if (list[i].tag == tag && list[i].cycle > after) return i;
    return -1;
  endfunction
endclass

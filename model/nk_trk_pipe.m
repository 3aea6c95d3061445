-- Dirty-page tracker pipeline, one rule firing per clock cycle
--
-- Descriptor FIFO, bin map stages T0 to T3, bitmap store with its read and clear
-- ports, and a drain, at two sub-tables of two rows, one stash entry, two bins,
-- two keys and one page per region. The log writer may hold the drain's records for any
-- number of cycles.

const
  NSUB: 2;
  NROW: 2;
  NSTASH: 1;
  NBIN: 2;
  NKEY: 2;
  FIFO_DEPTH: 2;
  NTABLE: NSUB * NROW;
  NSLOT: NSUB * NROW + NSTASH;

type
  SubT: 0..NSUB-1;
  RowT: 0..NROW-1;
  BinT: 0..NBIN-1;
  KeyT: 0..NKEY-1;
  SlotT: 0..NSLOT-1;
  StashT: 0..NSTASH-1;
  CountT: 0..FIFO_DEPTH;
  FreeCountT: 0..NBIN;
  ArrivalT: 0..NKEY;
  ParT: scalarset(2);

  Entry: record
    valid: boolean;
    key: KeyT;
    bin: BinT;
  end;

  Desc: record
    key: KeyT;
    par: ParT;
  end;

  OpKind: enum { OP_NONE, OP_LOOKUP, OP_FREE };

  -- lookup: key, par; free request: key, bin, slot
  Op: record
    kind: OpKind;
    key: KeyT;
    par: ParT;
    bin: BinT;
    slot: SlotT;
  end;

  Snapshot: array [SlotT] of Entry;

  Action: enum { A_NONE, A_HIT, A_ALLOC, A_TAKE };

  Result: record
    act: Action;
    key: KeyT;
    par: ParT;
    bin: BinT;
    slot: SlotT;
  end;

  ParkState: enum { P_NONE, P_WAIT, P_FLIGHT };
  DrainState: enum { D_IDLE, D_READ, D_RECORD, D_CLEAR, D_FREE };

  Reverse: record
    key: KeyT;
    slot: SlotT;
  end;

var
  -- bin map: sub-table rows (slots 0..NTABLE-1, RAM) and stash (flops)
  mem: array [SlotT] of Entry;
  rev: array [BinT] of Reverse;
  free_list: array [0..NBIN-1] of BinT;
  free_count: FreeCountT;

  -- bitmap store, one page per region
  bitmap: array [BinT] of array [ParT] of boolean;
  nonempty: array [BinT] of array [ParT] of boolean;

  -- descriptor FIFO: entry 0 is the oldest, the first spec ones are in flight
  fifo: array [0..FIFO_DEPTH-1] of Desc;
  fifo_count: CountT;
  spec: CountT;
  credits: CountT;

  -- pipeline
  t0: Op;
  t1: Op;
  t2: Op;
  t2_snap: Snapshot;
  t3: Result;
  t4: Result;
  park: ParkState;
  wake: boolean;
  prefer_free: boolean;

  -- drain read data, clear stage
  rd_valid: boolean;
  rd_bit: boolean;
  rd_rev: Reverse;
  clr_valid: boolean;
  clr_bin: BinT;
  clr_par: ParT;

  -- control side: epoch, drain, free request register
  cur_par: ParT;
  draining: boolean;
  drain: DrainState;
  drain_bin: BinT;
  drain_rev: Reverse;
  freq_valid: boolean;
  freq: Op;

  -- ghost: the key whose write set each bit, the watched key's page per parity,
  -- overflow per parity
  setter: array [BinT] of array [ParT] of KeyT;
  written: array [ParT] of boolean;
  reported: array [ParT] of boolean;
  ovf_par: array [ParT] of boolean;

-- constant hash table, row of each key in each sub-table
function hash(i: SubT; k: KeyT): RowT;
begin
  if i = 0 then
    return k / 2;
  else
    return (k + k / 2) % 2;
  end;
end;

function candidate(i: SubT; k: KeyT): SlotT;
begin
  return i * NROW + hash(i, k);
end;

function writes_slot(r: Result; s: SlotT): boolean;
begin
  return (r.act = A_ALLOC | r.act = A_TAKE) & r.slot = s;
end;

function written_entry(r: Result): Entry;
var e: Entry;
begin
  undefine e;
  if r.act = A_ALLOC then
    e.valid := true;
    e.key := r.key;
    e.bin := r.bin;
  else
    e.valid := false;
  end;
  return e;
end;

-- T2 view of a slot: T3 first, then T4, then what T1 read
function view(s: SlotT): Entry;
begin
  if writes_slot(t3, s) then
    return written_entry(t3);
  elsif writes_slot(t4, s) then
    return written_entry(t4);
  else
    return t2_snap[s];
  end;
end;

function holds_key(e: Entry; k: KeyT): boolean;
begin
  if e.valid then
    return e.key = k;
  end;
  return false;
end;

function other(p: ParT): ParT;
var r: ParT;
begin
  for q: ParT do
    if q != p then
      r := q;
    end;
  end;
  return r;
end;

function maps_key_to_bin(e: Entry; k: KeyT; b: BinT): boolean;
begin
  if holds_key(e, k) then
    return e.bin = b;
  end;
  return false;
end;

function bin_empty(b: BinT): boolean;
begin
  return !(exists p: ParT do nonempty[b][p] end);
end;

-- a drain visit is open from the read until its clear is done
function visit_open(b: BinT): boolean;
begin
  if drain = D_READ | drain = D_RECORD | drain = D_CLEAR then
    return drain_bin = b;
  end;
  return false;
end;

function slot_free_for(k: KeyT): boolean;
begin
  return (exists i: SubT do !mem[candidate(i, k)].valid end)
    | (exists j: StashT do !mem[NTABLE + j].valid end);
end;

function pending(p: ParT): CountT;
var n: 0..FIFO_DEPTH + 1;
begin
  n := 0;
  for i: 0..FIFO_DEPTH-1 do
    if i < fifo_count then
      if fifo[i].par = p then
        n := n + 1;
      end;
    end;
  end;
  if (t3.act = A_HIT | t3.act = A_ALLOC) & t3.par = p then
    n := n + 1;
  end;
  return n;
end;

procedure clear_op(var o: Op);
begin
  undefine o;
  o.kind := OP_NONE;
end;

procedure clear_result(var r: Result);
begin
  undefine r;
  r.act := A_NONE;
end;

procedure pop_fifo();
begin
  for i: 0..FIFO_DEPTH-1 do
    if i + 1 < fifo_count then
      fifo[i] := fifo[i + 1];
    end;
  end;
  undefine fifo[fifo_count - 1];
  fifo_count := fifo_count - 1;
  credits := credits + 1;
end;

procedure cycle(arrival: ArrivalT; cut: boolean; stall_limit: boolean; rec_wait: boolean);
var
  old_par: ParT;
  snap: Snapshot;
  next_t3: Result;
  e: Entry;
  s: SlotT;
  hit: boolean;
  hit_bin: BinT;
  found: boolean;
  found_slot: SlotT;
  park_now: boolean;
  commit: boolean;
  commit_in_flight: boolean;
  set_t3: boolean;
  take_t3: boolean;
  flag_set: boolean;
  issue_lookup: boolean;
  issue_free: boolean;
  lookup_ready: boolean;
  issued: Op;
  rd_issue: boolean;
  rd_bin: BinT;
  clr_write: boolean;
  clr_write_par: ParT;
  clr_done: boolean;
  clr_request: boolean;
  next_rd_valid: boolean;
  next_rd_bit: boolean;
  next_rd_rev: Reverse;
  alloc_bin: BinT;
  wait_discard: boolean;
begin
  old_par := other(cur_par);
  set_t3 := t3.act = A_HIT | t3.act = A_ALLOC;
  take_t3 := t3.act = A_TAKE;

  -- T1 read; a row written by T3 in the same cycle reads as unknown
  undefine snap;
  if t1.kind = OP_LOOKUP then
    for i: SubT do
      s := candidate(i, t1.key);
      if !writes_slot(t3, s) then
        snap[s] := mem[s];
      end;
    end;
    for j: StashT do
      snap[NTABLE + j] := mem[NTABLE + j];
    end;
  elsif t1.kind = OP_FREE then
    s := t1.slot;
    if s >= NTABLE | !writes_slot(t3, s) then
      snap[s] := mem[s];
    end;
  end;

  -- T2 decision
  clear_result(next_t3);
  park_now := false;
  commit := false;
  commit_in_flight := false;
  flag_set := false;
  if t2.kind = OP_LOOKUP then
    hit := false;
    for i: SubT do
      e := view(candidate(i, t2.key));
      if holds_key(e, t2.key) then
        assert !hit "key in two slots";
        hit := true;
        hit_bin := e.bin;
      end;
    end;
    for j: StashT do
      e := view(NTABLE + j);
      if holds_key(e, t2.key) then
        assert !hit "key in two slots";
        hit := true;
        hit_bin := e.bin;
      end;
    end;

    found := false;
    if !hit then
      for i: SubT do
        if !found then
          s := candidate(i, t2.key);
          e := view(s);
          if !e.valid then
            found := true;
            found_slot := s;
          end;
        end;
      end;
      for j: StashT do
        if !found then
          e := view(NTABLE + j);
          if !e.valid then
            found := true;
            found_slot := NTABLE + j;
          end;
        end;
      end;
    end;

    if hit then
      next_t3.act := A_HIT;
      next_t3.key := t2.key;
      next_t3.par := t2.par;
      next_t3.bin := hit_bin;
      commit := true;
      flag_set := true;
    elsif found & free_count > 0 then
      alloc_bin := free_list[0];
      next_t3.act := A_ALLOC;
      next_t3.key := t2.key;
      next_t3.par := t2.par;
      next_t3.bin := alloc_bin;
      next_t3.slot := found_slot;
      commit := true;
      flag_set := true;
    else
      park_now := true;
    end;
    commit_in_flight := commit;
  elsif t2.kind = OP_FREE then
    e := view(t2.slot);
    if maps_key_to_bin(e, t2.key, t2.bin) & bin_empty(t2.bin) & !visit_open(t2.bin) then
      next_t3.act := A_TAKE;
      next_t3.bin := t2.bin;
      next_t3.slot := t2.slot;
    end;
  end;

  -- parked lookup waiting at the FIFO head: discard on stall limit or sticky overflow
  wait_discard := false;
  if park = P_WAIT & stall_limit then
    wait_discard := true;
    commit := true;
    ovf_par[fifo[0].par] := true;
  end;

  -- clear stage: a page set on the same bank goes first
  clr_write := false;
  clr_done := false;
  if clr_valid then
    clr_write_par := clr_par;
    if !(set_t3 & t3.par = clr_par) then
      clr_write := true;
      clr_done := true;
    end;
  end;

  -- drain, from the registered state
  rd_issue := false;
  clr_request := false;
  if drain = D_IDLE then
    if draining then
      if exists b: BinT do nonempty[b][old_par] end then
        rd_issue := true;
        for b: BinT do
          if nonempty[b][old_par] & !(exists c: BinT do c < b & nonempty[c][old_par] end) then
            rd_bin := b;
          end;
        end;
        drain := D_READ;
        drain_bin := rd_bin;
      elsif pending(old_par) = 0 & !clr_valid then
        -- epoch complete
        if written[old_par] & !ovf_par[old_par] then
          assert reported[old_par] "write lost";
        end;
        written[old_par] := false;
        reported[old_par] := false;
        for b: BinT do
          assert !bitmap[b][old_par] "bit left behind";
        end;
        ovf_par[old_par] := false;
        draining := false;
      end;
    end;
  elsif drain = D_READ then
    assert rd_valid "read data missing";
    drain_rev := rd_rev;
    if rd_bit then
      if rd_rev.key = 0 then
        assert written[old_par] "unwritten page reported";
        reported[old_par] := true;
      end;
      if rec_wait then
        drain := D_RECORD;
      else
        assert !clr_valid "clear stage busy";
        clr_request := true;
        drain := D_CLEAR;
      end;
    else
      drain := D_FREE;
    end;
  elsif drain = D_RECORD then
    -- the log writer may hold the records, and the clear waits behind them
    if !rec_wait then
      assert !clr_valid "clear stage busy";
      clr_request := true;
      drain := D_CLEAR;
    end;
  elsif drain = D_CLEAR then
    if clr_done then
      drain := D_FREE;
    end;
  elsif drain = D_FREE then
    if nonempty[drain_bin][cur_par] then
      drain := D_IDLE;
      undefine drain_bin;
      undefine drain_rev;
    elsif !freq_valid then
      freq_valid := true;
      freq.kind := OP_FREE;
      freq.key := drain_rev.key;
      freq.bin := drain_bin;
      freq.slot := drain_rev.slot;
      drain := D_IDLE;
      undefine drain_bin;
      undefine drain_rev;
    end;
  end;

  -- drain read: bank written by T3 in the same cycle reads as zero
  next_rd_valid := false;
  undefine next_rd_rev;
  if rd_issue then
    next_rd_valid := true;
    if set_t3 & t3.bin = rd_bin & t3.par = old_par then
      next_rd_bit := false;
    else
      next_rd_bit := bitmap[rd_bin][old_par];
    end;
    if t3.act = A_ALLOC & t3.bin = rd_bin then
      next_rd_rev.key := t3.key;
      next_rd_rev.slot := t3.slot;
    else
      next_rd_rev := rev[rd_bin];
    end;
    if next_rd_bit then
      assert setter[rd_bin][old_par] = next_rd_rev.key "bit read under another key";
    end;
    assert !(clr_write & clr_bin = rd_bin & clr_par = old_par) "read meets clear";
    -- flag clear, held while a write to the bin half is in T2 or T3
    if !(set_t3 & t3.bin = rd_bin & t3.par = old_par) then
      nonempty[rd_bin][old_par] := false;
    end;
  end;

  -- issue: lookups and free requests alternate when both wait
  lookup_ready := false;
  if park = P_WAIT then
    lookup_ready := wake & !wait_discard;
  else
    lookup_ready := spec < fifo_count;
  end;
  issue_lookup := false;
  issue_free := false;
  if lookup_ready & freq_valid then
    issue_free := prefer_free;
    issue_lookup := !prefer_free;
    prefer_free := !prefer_free;
  else
    issue_free := freq_valid;
    issue_lookup := lookup_ready;
  end;
  clear_op(issued);
  if issue_free then
    issued := freq;
    freq_valid := false;
    clear_op(freq);
  elsif issue_lookup then
    issued.kind := OP_LOOKUP;
    issued.key := fifo[spec].key;
    issued.par := fifo[spec].par;
  end;

  -- T3 writes
  if t3.act = A_ALLOC then
    mem[t3.slot].valid := true;
    mem[t3.slot].key := t3.key;
    mem[t3.slot].bin := t3.bin;
    rev[t3.bin].key := t3.key;
    rev[t3.bin].slot := t3.slot;
  elsif t3.act = A_TAKE then
    undefine mem[t3.slot];
    mem[t3.slot].valid := false;
    undefine rev[t3.bin];
  end;
  if clr_write then
    bitmap[clr_bin][clr_par] := false;
    undefine setter[clr_bin][clr_par];
    clr_valid := false;
    undefine clr_bin;
    undefine clr_par;
  end;
  if set_t3 then
    if bitmap[t3.bin][t3.par] then
      assert setter[t3.bin][t3.par] = t3.key "two keys in one bin half";
    end;
    bitmap[t3.bin][t3.par] := true;
    setter[t3.bin][t3.par] := t3.key;
  end;
  if flag_set then
    nonempty[next_t3.bin][next_t3.par] := true;
  end;

  -- free list: pop at T2, push at T3
  if next_t3.act = A_ALLOC then
    for i: 0..NBIN-1 do
      if i + 1 < free_count then
        free_list[i] := free_list[i + 1];
      end;
    end;
    undefine free_list[free_count - 1];
    free_count := free_count - 1;
  end;
  if take_t3 then
    assert free_count < NBIN "free list overflow";
    assert !(exists p: ParT do bitmap[t3.bin][p] end) "bin freed with bits set";
    free_list[free_count] := t3.bin;
    free_count := free_count + 1;
  end;

  -- stage advance; a park squashes every younger lookup
  if t3.act = A_ALLOC | t3.act = A_TAKE then
    t4 := t3;
  else
    clear_result(t4);
  end;
  t3 := next_t3;
  if park_now & t1.kind = OP_LOOKUP then
    clear_op(t2);
    undefine t2_snap;
  else
    t2 := t1;
    t2_snap := snap;
  end;
  if park_now & t0.kind = OP_LOOKUP then
    clear_op(t1);
  else
    t1 := t0;
  end;
  if park_now & issued.kind = OP_LOOKUP then
    clear_op(t0);
  else
    t0 := issued;
  end;

  -- FIFO pointers and park state
  if issued.kind = OP_LOOKUP & !park_now then
    spec := spec + 1;
    if park = P_WAIT then
      park := P_FLIGHT;
      wake := false;
    end;
  end;
  if commit then
    if commit_in_flight then
      spec := spec - 1;
    end;
    pop_fifo();
    if park != P_NONE then
      park := P_NONE;
      wake := false;
    end;
  end;
  if park_now then
    spec := 0;
    park := P_WAIT;
    wake := take_t3;
  elsif park = P_WAIT & take_t3 then
    wake := true;
  end;

  -- read data and clear request registers
  rd_valid := next_rd_valid;
  if next_rd_valid then
    rd_bit := next_rd_bit;
  else
    undefine rd_bit;
  end;
  rd_rev := next_rd_rev;
  if clr_request then
    clr_valid := true;
    clr_bin := drain_bin;
    clr_par := old_par;
  end;

  -- chassis: one descriptor under credit, then the cut
  if arrival < NKEY then
    assert fifo_count < FIFO_DEPTH "descriptor FIFO overflow";
    fifo[fifo_count].key := arrival;
    fifo[fifo_count].par := cur_par;
    fifo_count := fifo_count + 1;
    credits := credits - 1;
    if arrival = 0 then
      written[cur_par] := true;
    end;
  end;
  if cut then
    cur_par := old_par;
    draining := true;
  end;
end;

ruleset first_par: ParT do
startstate "reset"
begin
  undefine mem;
  for s: SlotT do
    mem[s].valid := false;
  end;
  undefine rev;
  undefine setter;
  for b: BinT do
    free_list[b] := b;
    for p: ParT do
      bitmap[b][p] := false;
      nonempty[b][p] := false;
    end;
  end;
  free_count := NBIN;
  undefine fifo;
  fifo_count := 0;
  spec := 0;
  credits := FIFO_DEPTH;
  clear_op(t0);
  clear_op(t1);
  clear_op(t2);
  undefine t2_snap;
  clear_result(t3);
  clear_result(t4);
  park := P_NONE;
  wake := false;
  prefer_free := false;
  rd_valid := false;
  undefine rd_bit;
  undefine rd_rev;
  clr_valid := false;
  undefine clr_bin;
  undefine clr_par;
  cur_par := first_par;
  draining := false;
  drain := D_IDLE;
  undefine drain_bin;
  undefine drain_rev;
  freq_valid := false;
  clear_op(freq);
  for p: ParT do
    written[p] := false;
    reported[p] := false;
    ovf_par[p] := false;
  end;
end;
end;

ruleset arrival: ArrivalT do
  ruleset cut: boolean do
    ruleset stall_limit: boolean do
      ruleset rec_wait: boolean do
        rule "cycle"
          (arrival = NKEY | credits > 0)
          & (!cut | !draining)
          & (!stall_limit | park = P_WAIT)
          & (!rec_wait | drain = D_READ | drain = D_RECORD)
        ==>
        begin
          cycle(arrival, cut, stall_limit, rec_wait);
        end;
      end;
    end;
  end;
end;

-- ownership
invariant "no key in two slots"
  forall k: KeyT do
    forall s1: SlotT do
      forall s2: SlotT do
        (s1 != s2 & mem[s1].valid & mem[s2].valid)
          -> (mem[s1].key != k | mem[s2].key != k)
      end
    end
  end;

invariant "every bin owned once or free once"
  forall b: BinT do
    (exists s: SlotT do mem[s].valid & mem[s].bin = b end
       | (t3.act = A_ALLOC & t3.bin = b)
       | (exists i: 0..NBIN-1 do i < free_count & free_list[i] = b end))
    & forall s1: SlotT do
        forall s2: SlotT do
          (s1 != s2 & mem[s1].valid & mem[s2].valid) -> (mem[s1].bin != b | mem[s2].bin != b)
        end
      end
    & !(t3.act = A_ALLOC & t3.bin = b & exists s: SlotT do mem[s].valid & mem[s].bin = b end)
    & forall i: 0..NBIN-1 do
        i < free_count & free_list[i] = b
          -> (!(t3.act = A_ALLOC & t3.bin = b)
              & !(exists s: SlotT do mem[s].valid & mem[s].bin = b end)
              & forall j: 0..NBIN-1 do (j < free_count & j != i) -> free_list[j] != b end)
      end
  end;

-- a lookup waiting at the FIFO head has been woken if a bin and a slot are there for it
invariant "no lookup waits for a free bin and slot"
  park = P_WAIT -> (wake | free_count = 0 | !slot_free_for(fifo[0].key));

-- credits: the chassis never holds more than the FIFO has room for
invariant "credits match FIFO room"
  fifo_count + credits = FIFO_DEPTH & spec <= fifo_count;

-- progress: the tracker can always get back to idle
liveness "can go idle"
  fifo_count = 0 & t0.kind = OP_NONE & t1.kind = OP_NONE & t2.kind = OP_NONE
  & t3.act = A_NONE & park = P_NONE & !draining & !freq_valid & drain = D_IDLE;

-- Ordering protocol of one Nikko-NTB direction (chassis RX to host TX), message level,
-- with up to two TLP starts per beat as in the x16 build

const
  NPW: 2;
  NREQ: 2;
  REQ_UNITS: 2;
  TMO_LIMIT: 1;
  QUAR_LIMIT: 1;
  RESP_LIMIT: 2;
  PIPE_CAP: 2;
  RX_P_CR: 2;
  RX_NP_CR: 1;
  RX_CPL_CR: 2;
  TX_P_CR: 2;
  TX_CPL_CR: 2;
  LP_CAP: 2;
  LC_CAP: 1;

type
  req_t: 0..NREQ-1;
  units_t: 0..REQ_UNITS;
  pw_cnt_t: 0..NPW;
  epoch_t: 0..1;
  tick_t: 0..RESP_LIMIT;

  item_kind_t: enum { I_PW, I_NP, I_CPL, I_TMO };
  cpl_state_t: enum { C_OPEN, C_GOOD, C_BAD };
  lp_kind_t: enum { L_CREC, L_EMSI };
  tag_state_t: enum { T_FREE, T_LIVE, T_QUAR };
  log_state_t: enum { LW_IDLE, LW_WAIT, LW_CREC, LW_DONE };
  qsel_t: enum { Q_NONE, Q_FP, Q_LP, Q_NP, Q_FC, Q_LC };
  slot_t: 0..1;

  -- ingress pipeline from the RX port to the queue writes
  -- hi: the high half of the beat whose low half is the item before it
  pipe_item_t: record
    kind: item_kind_t;
    hi: boolean;
    epoch: epoch_t;
    pw_before: pw_cnt_t;
    truth: req_t;
    owner: req_t;
    size: units_t;
    last: boolean;
    state: cpl_state_t;
  end;

  fp_entry_t: record
    epoch: epoch_t;
  end;

  -- stamps are kept as the number of older TLPs still queued, which is what the
  -- wrap-safe counters compare
  np_entry_t: record
    fp_wait: 0..RX_P_CR;
    lp_wait: 0..LP_CAP;
    pw_before: pw_cnt_t;
  end;

  fc_entry_t: record
    fp_wait: 0..RX_P_CR;
    lp_wait: 0..LP_CAP;
    pw_before: pw_cnt_t;
    truth: req_t;
    owner: req_t;
    size: units_t;
    last: boolean;
    state: cpl_state_t;
  end;

  lc_entry_t: record
    fp_wait: 0..RX_P_CR;
    lp_wait: 0..LP_CAP;
    fc_wait: 0..RX_CPL_CR;
    pw_before: pw_cnt_t;
    owner: req_t;
    remain: units_t;
  end;

  lp_entry_t: record
    kind: lp_kind_t;
    fp_wait: 0..RX_P_CR;
  end;

  tmo_item_t: record
    owner: req_t;
    remain: units_t;
    pw_before: pw_cnt_t;
  end;

  tag_t: record
    state: tag_state_t;
    owner: req_t;
    remain: units_t;
    busy: boolean;
    age: 0..TMO_LIMIT;
    quar_age: 0..QUAR_LIMIT;
  end;

  req_rec_t: record
    issued: boolean;
    sent: units_t;
    resp_age: tick_t;
    got_units: units_t;
    answered: boolean;
  end;

var
  -- size chosen at the start: one posted write with two RX and TX completion credits
  -- (FC takes both grants of a beat), or two posted writes with one of each and one host
  -- read (FP takes both grants of a beat)
  two_writes: boolean;

  -- chassis RX side
  pw_sent: pw_cnt_t;
  pw0_total: pw_cnt_t;
  np_sent: boolean;
  cut_done: boolean;
  epoch: epoch_t;
  rx_open: boolean;
  p_used: 0..RX_P_CR;
  np_used: 0..RX_NP_CR;
  cpl_used: 0..RX_CPL_CR;

  pipe: array [0..PIPE_CAP-1] of pipe_item_t;
  pipe_n: 0..PIPE_CAP;

  -- register block and MSI-X
  emsi_pending: boolean;

  -- tracker of host requests toward the chassis, one tag
  tag: tag_t;
  req: array [req_t] of req_rec_t;

  -- local request unit
  tmo_q: array [0..NREQ-1] of tmo_item_t;
  tmo_n: 0..NREQ;

  -- log writer
  log_state: log_state_t;

  -- host TX queues
  fp_q: array [0..RX_P_CR-1] of fp_entry_t;
  fp_n: 0..RX_P_CR;
  np_q: array [0..RX_NP_CR-1] of np_entry_t;
  np_n: 0..RX_NP_CR;
  fc_q: array [0..RX_CPL_CR-1] of fc_entry_t;
  fc_n: 0..RX_CPL_CR;
  lc_q: array [0..LC_CAP-1] of lc_entry_t;
  lc_n: 0..LC_CAP;
  lp_q: array [0..LP_CAP-1] of lp_entry_t;
  lp_n: 0..LP_CAP;

  -- tag of the host-side tracker that a forwarded chassis read takes
  np_tag_busy: boolean;

  -- host controller: TX credits it holds free, and what it has received
  h_p_cr: 0..TX_P_CR;
  h_cpl_cr: 0..TX_CPL_CR;
  h_p_owed: 0..TX_P_CR;
  h_cpl_owed: 0..TX_CPL_CR;
  h_pw: pw_cnt_t;
  h_pw0: pw_cnt_t;
  h_np: boolean;
  h_crec: boolean;
  h_emsi: boolean;

-- the two sizes

function npw_lim(): pw_cnt_t;
begin
  return two_writes ? NPW : 1;
end;

function cpl_lim(): 0..RX_CPL_CR;
begin
  return two_writes ? 1 : RX_CPL_CR;
end;

-- state reset

procedure init_all();
begin
  pw_sent := 0;
  pw0_total := 0;
  np_sent := false;
  cut_done := false;
  epoch := 0;
  rx_open := false;
  p_used := 0;
  np_used := 0;
  cpl_used := 0;
  undefine pipe;
  pipe_n := 0;
  emsi_pending := false;
  undefine tag;
  tag.state := T_FREE;
  for r: req_t do
    req[r].issued := false;
    undefine req[r].sent;
    undefine req[r].resp_age;
    req[r].got_units := 0;
    req[r].answered := false;
  end;
  undefine tmo_q;
  tmo_n := 0;
  log_state := LW_IDLE;
  undefine fp_q;
  fp_n := 0;
  undefine np_q;
  np_n := 0;
  undefine fc_q;
  fc_n := 0;
  undefine lc_q;
  lc_n := 0;
  undefine lp_q;
  lp_n := 0;
  np_tag_busy := false;
  h_p_cr := TX_P_CR;
  h_cpl_cr := two_writes ? 1 : TX_CPL_CR;
  h_p_owed := 0;
  h_cpl_owed := 0;
  h_pw := 0;
  h_pw0 := 0;
  h_np := false;
  h_crec := false;
  h_emsi := false;
end;

-- pipeline and queue helpers

procedure pipe_push(item: pipe_item_t);
begin
  assert pipe_n < PIPE_CAP "ingress pipeline overflow";
  pipe[pipe_n] := item;
  pipe_n := pipe_n + 1;
end;

procedure pipe_pop();
begin
  for i: 1..PIPE_CAP do
    if i < pipe_n then pipe[i - 1] := pipe[i]; end;
  end;
  pipe_n := pipe_n - 1;
  undefine pipe[pipe_n];
end;

function epoch0_pw_in_pipe(): boolean;
begin
  for i: 0..PIPE_CAP-1 do
    if i < pipe_n then
      if pipe[i].kind = I_PW & pipe[i].epoch = 0 then
        return true;
      end;
    end;
  end;
  return false;
end;

-- a read of FP lets every stamped entry behind it move up
procedure fp_read_done();
begin
  for i: 0..RX_NP_CR-1 do
    if i < np_n then
      if np_q[i].fp_wait > 0 then np_q[i].fp_wait := np_q[i].fp_wait - 1; end;
    end;
  end;
  for i: 0..RX_CPL_CR-1 do
    if i < fc_n then
      if fc_q[i].fp_wait > 0 then fc_q[i].fp_wait := fc_q[i].fp_wait - 1; end;
    end;
  end;
  for i: 0..LC_CAP-1 do
    if i < lc_n then
      if lc_q[i].fp_wait > 0 then lc_q[i].fp_wait := lc_q[i].fp_wait - 1; end;
    end;
  end;
  for i: 0..LP_CAP-1 do
    if i < lp_n then
      if lp_q[i].fp_wait > 0 then lp_q[i].fp_wait := lp_q[i].fp_wait - 1; end;
    end;
  end;
end;

procedure lp_read_done();
begin
  for i: 0..RX_NP_CR-1 do
    if i < np_n then
      if np_q[i].lp_wait > 0 then np_q[i].lp_wait := np_q[i].lp_wait - 1; end;
    end;
  end;
  for i: 0..RX_CPL_CR-1 do
    if i < fc_n then
      if fc_q[i].lp_wait > 0 then fc_q[i].lp_wait := fc_q[i].lp_wait - 1; end;
    end;
  end;
  for i: 0..LC_CAP-1 do
    if i < lc_n then
      if lc_q[i].lp_wait > 0 then lc_q[i].lp_wait := lc_q[i].lp_wait - 1; end;
    end;
  end;
end;

procedure fc_read_done();
begin
  for i: 0..LC_CAP-1 do
    if i < lc_n then
      if lc_q[i].fc_wait > 0 then lc_q[i].fc_wait := lc_q[i].fc_wait - 1; end;
    end;
  end;
end;

procedure lp_push(kind: lp_kind_t);
begin
  assert lp_n < LP_CAP "LP overflow";
  lp_q[lp_n].kind := kind;
  lp_q[lp_n].fp_wait := fp_n;
  lp_n := lp_n + 1;
end;

procedure lc_push_tmo(t: tmo_item_t);
begin
  assert lc_n < LC_CAP "LC overflow";
  undefine lc_q[lc_n];
  lc_q[lc_n].fp_wait := fp_n;
  lc_q[lc_n].lp_wait := lp_n;
  lc_q[lc_n].fc_wait := fc_n;
  lc_q[lc_n].pw_before := t.pw_before;
  lc_q[lc_n].owner := t.owner;
  lc_q[lc_n].remain := t.remain;
  lc_n := lc_n + 1;
end;

-- host side checks

procedure host_answer(truth: req_t; owner: req_t; units: units_t; terminal: boolean);
begin
  assert truth = owner "completion taken as the answer to another request";
  assert !req[owner].answered "second answer to one request";
  assert req[owner].got_units + units <= REQ_UNITS "more data than requested";
  req[owner].got_units := req[owner].got_units + units;
  if terminal then
    assert req[owner].got_units = REQ_UNITS "answer ends without the whole byte count";
    req[owner].answered := true;
  end;
end;

function all_done(): boolean;
begin
  return pw_sent = npw_lim() & np_sent & cut_done
    & h_np & h_emsi & log_state = LW_DONE
    & (forall r: req_t do req[r].answered | r != 0 & two_writes end)
    & pipe_n = 0 & fp_n = 0 & np_n = 0 & fc_n = 0 & lc_n = 0 & lp_n = 0
    & tmo_n = 0 & tag.state = T_FREE & !np_tag_busy & !rx_open
    & h_p_owed = 0 & h_cpl_owed = 0;
end;

ruleset w: boolean do
  startstate "reset"
  begin
    two_writes := w;
    init_all();
  end;
end;

-- RX half: a TLP may take the high half of the beat whose low half is the newest
-- pipeline item, unless a cut or an expiry fell after that item (both fall between
-- beats) or the item is itself a high half
function hi_free(): boolean;
begin
  if pipe_n = 0 then
    return false;
  end;
  return pipe[pipe_n - 1].kind != I_TMO & !pipe[pipe_n - 1].hi
    & pipe[pipe_n - 1].epoch = epoch;
end;

-- chassis RX: forwarded posted write
ruleset hi: boolean do
  rule "rx posted write"
    pw_sent < npw_lim() & !rx_open & p_used < RX_P_CR & pipe_n < PIPE_CAP & (!hi | hi_free())
  ==>
  var item: pipe_item_t;
  begin
    undefine item;
    item.kind := I_PW;
    item.hi := hi;
    item.epoch := epoch;
    pipe_push(item);
    pw_sent := pw_sent + 1;
    if epoch = 0 then
      pw0_total := pw0_total + 1;
    end;
    p_used := p_used + 1;
  end;
end;

-- chassis RX: read forwarded to the host
ruleset hi: boolean do
  rule "rx non-posted"
    !np_sent & !rx_open & np_used < RX_NP_CR & pipe_n < PIPE_CAP & (!hi | hi_free())
  ==>
  var item: pipe_item_t;
  begin
    undefine item;
    item.kind := I_NP;
    item.hi := hi;
    item.epoch := epoch;
    item.pw_before := pw_sent;
    pipe_push(item);
    np_sent := true;
    np_used := np_used + 1;
  end;
end;

-- cut at a TLP boundary in ingress order
rule "cut"
  !cut_done & !rx_open
==>
begin
  cut_done := true;
  epoch := 1;
  log_state := LW_WAIT;
end;

-- host issues a read toward the chassis; both reads share the one tag
ruleset r: req_t do
  rule "issue host read"
    !req[r].issued & (r = 0 | req[0].issued & !two_writes) & tag.state = T_FREE
  ==>
  begin
    req[r].issued := true;
    req[r].sent := 0;
    req[r].resp_age := 0;
    tag.state := T_LIVE;
    tag.owner := r;
    tag.remain := REQ_UNITS;
    tag.busy := false;
    tag.age := 0;
    undefine tag.quar_age;
  end;
end;

-- chassis completer answers, whole or split, until the response window closes;
-- the header is matched against the tag in the same step (the RX boundary)
ruleset r: req_t; size: 1..REQ_UNITS; hi: boolean do
    rule "rx completion header"
      req[r].issued & !isundefined(req[r].sent) & req[r].sent + size <= REQ_UNITS
      & req[r].resp_age < RESP_LIMIT & !rx_open & cpl_used < cpl_lim()
      & pipe_n < PIPE_CAP & (!hi | hi_free())
    ==>
    var item: pipe_item_t;
        byte_count: units_t;
    begin
      byte_count := REQ_UNITS - req[r].sent;
      req[r].sent := req[r].sent + size;
      if req[r].sent = REQ_UNITS then
        undefine req[r].sent;
        undefine req[r].resp_age;
      end;
      if tag.state = T_LIVE & !tag.busy & tag.remain = byte_count then
        undefine item;
        item.kind := I_CPL;
        item.hi := hi;
        item.epoch := epoch;
        item.pw_before := pw_sent;
        item.truth := r;
        item.owner := tag.owner;
        item.size := size;
        item.last := (size = byte_count);
        item.state := C_OPEN;
        pipe_push(item);
        tag.busy := true;
        rx_open := true;
        cpl_used := cpl_used + 1;
      end;
    end;
end;

-- completion end: the tracker commits only a good completion
ruleset good: boolean do
  rule "rx completion eop"
    rx_open
  ==>
  var found: boolean;
      units: units_t;
  begin
    found := false;
    for i: 0..PIPE_CAP-1 do
      if i < pipe_n then
        if pipe[i].kind = I_CPL then
          if pipe[i].state = C_OPEN then
            pipe[i].state := good ? C_GOOD : C_BAD;
            units := pipe[i].size;
            found := true;
          end;
        end;
      end;
    end;
    for i: 0..RX_CPL_CR-1 do
      if i < fc_n then
        if fc_q[i].state = C_OPEN then
          fc_q[i].state := good ? C_GOOD : C_BAD;
          units := fc_q[i].size;
          found := true;
        end;
      end;
    end;
    assert found "open completion lost";
    assert tag.state = T_LIVE & tag.busy "tag left while its completion was open";
    tag.busy := false;
    if good then
      tag.remain := tag.remain - units;
      if tag.remain = 0 then
        undefine tag;
        tag.state := T_FREE;
      end;
    end;
    rx_open := false;
  end;
end;

-- expiry, serialized with completion matches; a busy tag waits for its eop
rule "tag expiry"
  tag.state = T_LIVE & !tag.busy & tag.age = TMO_LIMIT & pipe_n < PIPE_CAP
==>
var item: pipe_item_t;
begin
  undefine item;
  item.kind := I_TMO;
  item.hi := false;
  item.owner := tag.owner;
  item.size := tag.remain;
  item.pw_before := pw_sent;
  pipe_push(item);
  undefine tag;
  tag.state := T_QUAR;
  tag.quar_age := 0;
end;

-- timer tick; an expiry that is due is taken before the next tick
rule "tick"
  !(tag.state = T_LIVE & !tag.busy & tag.age = TMO_LIMIT)
  & ((tag.state = T_LIVE & tag.age < TMO_LIMIT)
     | tag.state = T_QUAR
     | (exists r: req_t do !isundefined(req[r].resp_age) end))
==>
begin
  if tag.state = T_LIVE then
    if tag.age < TMO_LIMIT then tag.age := tag.age + 1; end;
  elsif tag.state = T_QUAR then
    if tag.quar_age + 1 >= QUAR_LIMIT then
      undefine tag;
      tag.state := T_FREE;
    else
      tag.quar_age := tag.quar_age + 1;
    end;
  end;
  for r: req_t do
    if !isundefined(req[r].resp_age) then
      req[r].resp_age := req[r].resp_age + 1;
      if req[r].resp_age = RESP_LIMIT then
        undefine req[r].resp_age;
        undefine req[r].sent;
      end;
    end;
  end;
end;

-- queue write of one pipeline item, stamped with the given write counts
procedure queue_write(item: pipe_item_t; fp_w: pw_cnt_t; lp_w: 0..LP_CAP);
var t: tmo_item_t;
begin
  switch item.kind
  case I_PW:
    assert fp_n < RX_P_CR "FP overflow";
    fp_q[fp_n].epoch := item.epoch;
    fp_n := fp_n + 1;
  case I_NP:
    assert np_n < RX_NP_CR "NP overflow";
    np_q[np_n].fp_wait := fp_w;
    np_q[np_n].lp_wait := lp_w;
    np_q[np_n].pw_before := item.pw_before;
    np_n := np_n + 1;
  case I_CPL:
    assert fc_n < RX_CPL_CR "FC overflow";
    fc_q[fc_n].fp_wait := fp_w;
    fc_q[fc_n].lp_wait := lp_w;
    fc_q[fc_n].pw_before := item.pw_before;
    fc_q[fc_n].truth := item.truth;
    fc_q[fc_n].owner := item.owner;
    fc_q[fc_n].size := item.size;
    fc_q[fc_n].last := item.last;
    fc_q[fc_n].state := item.state;
    fc_n := fc_n + 1;
  case I_TMO:
    assert tmo_n < NREQ "timeout queue overflow";
    t.owner := item.owner;
    t.remain := item.size;
    t.pw_before := item.pw_before;
    tmo_q[tmo_n] := t;
    tmo_n := tmo_n + 1;
  end;
end;

-- queue writes at the end of the ingress pipeline: one beat, its low half and its
-- high half together, in half order
rule "queue write"
  pipe_n > 0
==>
var low: pipe_item_t;
    high: pipe_item_t;
    two: boolean;
    fp_w: pw_cnt_t;
    lp_w: 0..LP_CAP;
begin
  low := pipe[0];
  two := false;
  if pipe_n > 1 then
    two := pipe[1].hi;
  end;
  assert !low.hi "high half without its low half";
  if two then
    high := pipe[1];
    assert high.kind != I_TMO "expiry inside a beat";
  else
    undefine high;
  end;
  pipe_pop();
  if two then
    pipe_pop();
  end;
  -- write counts at the beat's start
  fp_w := fp_n;
  lp_w := lp_n;
  queue_write(low, fp_w, lp_w);
  if two then
    -- the high half is stamped after a posted write of the low half
    if low.kind = I_PW then
      fp_w := fp_w + 1;
    end;
    queue_write(high, fp_w, lp_w);
  end;
end;

-- local request unit: timeout completions into LC
rule "timeout to LC"
  tmo_n > 0 & lc_n < LC_CAP
==>
begin
  lc_push_tmo(tmo_q[0]);
  for i: 1..NREQ do
    if i < tmo_n then tmo_q[i - 1] := tmo_q[i]; end;
  end;
  tmo_n := tmo_n - 1;
  undefine tmo_q[tmo_n];
end;

-- log writer for epoch 0, behind every epoch-0 write still in the pipeline
rule "log writer start"
  log_state = LW_WAIT & !epoch0_pw_in_pipe()
==>
begin
  log_state := LW_CREC;
end;

rule "completion record"
  log_state = LW_CREC & lp_n < LP_CAP
==>
begin
  lp_push(L_CREC);
  emsi_pending := true;
  log_state := LW_DONE;
end;

-- MSI-X message, merged into LP behind the log TLPs that started before it
rule "epoch MSI-X"
  emsi_pending & lp_n < LP_CAP
==>
begin
  lp_push(L_EMSI);
  emsi_pending := false;
end;

-- host TX: what a grant sends

procedure send_fp();
begin
  assert fp_n > 0 "FP grant without an entry";
  assert h_p_cr > 0 "TX sent without credit";
  h_pw := h_pw + 1;
  if fp_q[0].epoch = 0 then
    h_pw0 := h_pw0 + 1;
  end;
  for i: 1..RX_P_CR do
    if i < fp_n then fp_q[i - 1] := fp_q[i]; end;
  end;
  fp_n := fp_n - 1;
  undefine fp_q[fp_n];
  fp_read_done();
  h_p_cr := h_p_cr - 1;
  h_p_owed := h_p_owed + 1;
  p_used := p_used - 1;
end;

procedure send_lp();
begin
  assert lp_n > 0 "LP grant without an entry";
  assert h_p_cr > 0 "TX sent without credit";
  switch lp_q[0].kind
  case L_CREC:
    assert h_pw0 = pw0_total "completion record before its epoch's data";
    h_crec := true;
  case L_EMSI:
    assert h_crec "epoch interrupt before the completion record";
    h_emsi := true;
  end;
  for i: 1..LP_CAP do
    if i < lp_n then lp_q[i - 1] := lp_q[i]; end;
  end;
  lp_n := lp_n - 1;
  undefine lp_q[lp_n];
  lp_read_done();
  h_p_cr := h_p_cr - 1;
  h_p_owed := h_p_owed + 1;
end;

procedure send_np();
begin
  assert np_n > 0 "NP grant without an entry";
  assert !np_tag_busy "NP sent without a tag";
  assert h_pw >= np_q[0].pw_before "read passed an older posted write";
  h_np := true;
  for i: 1..RX_NP_CR do
    if i < np_n then np_q[i - 1] := np_q[i]; end;
  end;
  np_n := np_n - 1;
  undefine np_q[np_n];
  np_tag_busy := true;
  np_used := np_used - 1;
end;

procedure send_fc();
begin
  assert fc_n > 0 "FC grant without an entry";
  assert h_cpl_cr > 0 "TX sent without credit";
  if fc_q[0].state = C_GOOD then
    assert h_pw >= fc_q[0].pw_before "completion passed an older posted write";
    host_answer(fc_q[0].truth, fc_q[0].owner, fc_q[0].size, fc_q[0].last);
    h_cpl_cr := h_cpl_cr - 1;
    h_cpl_owed := h_cpl_owed + 1;
  end;
  for i: 1..RX_CPL_CR do
    if i < fc_n then fc_q[i - 1] := fc_q[i]; end;
  end;
  fc_n := fc_n - 1;
  undefine fc_q[fc_n];
  fc_read_done();
  cpl_used := cpl_used - 1;
end;

procedure send_lc();
begin
  assert lc_n > 0 "LC grant without an entry";
  assert h_cpl_cr > 0 "TX sent without credit";
  assert h_pw >= lc_q[0].pw_before "timeout completion passed an older posted write";
  host_answer(lc_q[0].owner, lc_q[0].owner, lc_q[0].remain, true);
  h_cpl_owed := h_cpl_owed + 1;
  for i: 1..LC_CAP do
    if i < lc_n then lc_q[i - 1] := lc_q[i]; end;
  end;
  lc_n := lc_n - 1;
  undefine lc_q[lc_n];
  h_cpl_cr := h_cpl_cr - 1;
end;

procedure tx_send(q: qsel_t);
begin
  switch q
  case Q_FP: send_fp();
  case Q_LP: send_lp();
  case Q_NP: send_np();
  case Q_FC: send_fc();
  case Q_LC: send_lc();
  else
  end;
end;

-- eligibility of entry i of a queue, from the read counts at the beat's start
function elig(q: qsel_t; i: slot_t): boolean;
begin
  switch q
  case Q_FP:
    return i < fp_n;
  case Q_LP:
    if i < lp_n then
      return lp_q[i].fp_wait = 0;
    end;
  case Q_NP:
    if i < np_n then
      return np_q[i].fp_wait = 0 & np_q[i].lp_wait = 0 & !np_tag_busy;
    end;
  case Q_FC:
    if i < fc_n then
      return fc_q[i].fp_wait = 0 & fc_q[i].lp_wait = 0 & fc_q[i].state != C_OPEN;
    end;
  case Q_LC:
    if i < lc_n then
      return lc_q[i].fp_wait = 0 & lc_q[i].lp_wait = 0 & lc_q[i].fc_wait = 0;
    end;
  else
    return true;
  end;
  return false;
end;

function p_class(q: qsel_t): 0..1;
begin
  return (q = Q_FP | q = Q_LP) ? 1 : 0;
end;

function cpl_class(q: qsel_t): 0..1;
begin
  return (q = Q_FC | q = Q_LC) ? 1 : 0;
end;

-- up to two grants per beat, low half first; FP and FC may start two of their own,
-- NP, LP and LC one; eligibility of both from the beat's start, and one credit check
-- for both
function grant_ok(lo: qsel_t; hi: qsel_t): boolean;
begin
  if lo = Q_NONE then
    return false;
  end;
  if lo = hi then
    if !(lo = Q_FP | lo = Q_FC) then
      return false;
    end;
    if !(elig(lo, 0) & elig(lo, 1)) then
      return false;
    end;
  elsif !(elig(lo, 0) & elig(hi, 0)) then
    return false;
  end;
  return h_p_cr >= p_class(lo) + p_class(hi)
    & h_cpl_cr >= cpl_class(lo) + cpl_class(hi);
end;

-- host TX arbitration: any eligible set of heads with credit may win, the rest are
-- skipped
ruleset lo: qsel_t; hi: qsel_t do
  rule "TX beat"
    grant_ok(lo, hi)
  ==>
  begin
    tx_send(lo);
    tx_send(hi);
  end;
end;

-- host controller returns the credits of what it accepted, and the forwarded
-- read's tag comes back through the other direction; a nullified TLP was never
-- charged because TX framing restores its credits
rule "host returns credits"
  h_p_owed > 0 | h_cpl_owed > 0 | np_tag_busy
==>
begin
  h_p_cr := h_p_cr + h_p_owed;
  h_p_owed := 0;
  h_cpl_cr := h_cpl_cr + h_cpl_owed;
  h_cpl_owed := 0;
  np_tag_busy := false;
end;

-- a finished run starts again, so that the end is not taken for a deadlock
rule "run complete"
  all_done()
==>
begin
  init_all();
end;

invariant "credits cover the queues"
  fp_n <= p_used & np_n <= np_used & fc_n <= cpl_used;


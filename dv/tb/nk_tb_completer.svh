// Completer behind one port: answers the reads that the bridge forwards to it, from the
// memory on its side, with latency, splitting and faults on demand

typedef enum int {
  FAULT_NONE,
  FAULT_UR,
  FAULT_CA,
  FAULT_POISON,
  FAULT_BYTE_COUNT,
  FAULT_LOWER_ADDR,
  FAULT_REQ_ID,
  FAULT_SHORT,
  FAULT_LONG,
  FAULT_SILENT,
  FAULT_LATE
} nk_fault_e;

class nk_pending_cpl;
  longint due;
  nk_tlp  tlp;
endclass

class nk_completer;
  string name;
  side_e side;
  nk_mem mem;
  nk_rx_driver driver;
  bit [15:0] completer_id;

  int unsigned latency_min = 20;
  int unsigned latency_max = 60;
  int unsigned rcb = 64;
  bit split = 1;
  int unsigned max_payload = 256;
  bit in_order;

  // faults for the next requests, then random faults by weight
  nk_fault_e fault_queue[$];
  int unsigned fault_percent;
  nk_fault_e fault_choices[$];
  int unsigned late_extra = 2000;

  // Answer with the first beat on the RX pins exactly this many cycles after the request's
  // first beat on TX, when not negative.
  int fixed_delay = -1;
  int fixed_delays[$];
  nk_tlp fixed_sent[$];

  // While hold is set, answers that fall due wait here, and release_held sends them all at
  // once, so that they enter back to back (two per beat in the x16 build).
  bit hold;
  nk_tlp held[$];

  // +HEADER_NOISE: a random padding dword and TD on every completion made here, drawn from
  // a generator of their own so that the latency and split draws stay as they were
  bit header_noise = $test$plusargs("HEADER_NOISE");
  bit [31:0] noise_state;

  nk_pending_cpl pending[$];
  longint requests_seen;
  longint completions_sent;
  nk_tlp requests[$];

  function new(string name, side_e side, nk_mem mem, nk_rx_driver driver, bit [15:0] completer_id);
    this.name = name;
    this.side = side;
    this.mem = mem;
    this.driver = driver;
    this.completer_id = completer_id;
    noise_state = (side == SIDE_H) ? 32'h2F6B_1D35 : 32'h7ED5_5D2B;
  endfunction

  function bit [31:0] noise();
    noise_state ^= noise_state << 13;
    noise_state ^= noise_state >> 17;
    noise_state ^= noise_state << 5;
    return noise_state;
  endfunction

  function nk_fault_e next_fault();
    if (fault_queue.size() != 0) return fault_queue.pop_front();
    if (fault_choices.size() != 0 && $urandom_range(0, 99) < fault_percent)
      return fault_choices[$urandom_range(0, fault_choices.size()-1)];
    return FAULT_NONE;
  endfunction

  function nk_tlp make_cpl(nk_tlp request, bit [63:0] start, int unsigned bytes,
                           int unsigned remaining);
    nk_tlp cpl = new();
    bit [63:0] first_dword = {start[63:2], 2'b00};
    bit [63:0] end_addr = start + bytes;
    int unsigned dwords = ((end_addr - first_dword) + 3) / 4;
    cpl.fmt_type = FT_CPLD;
    cpl.tc = request.tc;
    cpl.attr = request.attr;
    cpl.req_id = request.req_id;
    cpl.tag = request.tag;
    cpl.cpl_id = completer_id;
    cpl.status = CPL_SC;
    cpl.byte_count = 12'(remaining);
    cpl.lower_addr = start[6:0];
    cpl.length = 10'(dwords);
    for (int k = 0; k < 4 * dwords; k++) cpl.payload.push_back(mem.read_byte(first_dword + k));
    if (header_noise) begin
      cpl.pad_dw3 = noise();
      cpl.td = 1'(noise() >> 31);
    end
    return cpl;
  endfunction

  // The completions of one read, split at read completion boundaries, in address order.
  function void answer(nk_tlp request, ref nk_tlp answers[$]);
    int unsigned total;
    bit [63:0] start;
    bit [63:0] stop;
    bit [63:0] cursor;
    total  = nk_read_byte_count(request.length_dw_any(), request.first_be, request.last_be);
    start  = {request.addr[63:7], nk_read_lower_addr(request.addr, request.first_be)};
    stop   = start + total;
    cursor = start;
    answers.delete();
    while (cursor < stop) begin
      bit [63:0] limit;
      bit [63:0] next;
      limit = cursor + max_payload;
      limit = limit - (limit % rcb);
      if (limit <= cursor) limit = cursor + rcb - (cursor % rcb);
      if (split && $urandom_range(0, 2) == 0) begin
        next = cursor - (cursor % rcb) + rcb * $urandom_range(1, 4);
        if (next < limit) limit = next;
      end
      if (limit > stop) limit = stop;
      answers.push_back(make_cpl(request, cursor, int'(limit - cursor), int'(stop - cursor)));
      cursor = limit;
    end
  endfunction

  function void schedule(nk_tlp tlp, longint due);
    nk_pending_cpl entry = new();
    int position;
    entry.due = due;
    entry.tlp = tlp;
    position  = pending.size();
    while (position > 0 && pending[position-1].due > due) position--;
    pending.insert(position, entry);
  endfunction

  function void request(nk_tlp request, longint now);
    nk_tlp answers[$];
    nk_fault_e fault;
    longint due;
    requests_seen++;
    requests.push_back(request);
    answer(request, answers);
    fault = next_fault();
    due   = now + $urandom_range(latency_min, latency_max);
    if (in_order && pending.size() != 0 && pending[$].due > due) due = pending[$].due;
    if (fixed_delays.size() != 0 || fixed_delay >= 0) begin
      int delay = (fixed_delays.size() != 0) ? fixed_delays.pop_front() : fixed_delay;
      if (delay >= 0) begin
        foreach (answers[i]) begin
          answers[i].not_before = request.tx_time + delay + i;
          fixed_sent.push_back(answers[i]);
          driver.send(answers[i]);
          completions_sent++;
        end
      end
      return;
    end
    case (fault)
      FAULT_UR, FAULT_CA: begin
        nk_tlp refusal = answers[0];
        refusal.fmt_type = FT_CPL;
        refusal.status   = (fault == FAULT_UR) ? CPL_UR : CPL_CA;
        refusal.payload.delete();
        refusal.length = 0;
        answers.delete();
        answers.push_back(refusal);
      end
      FAULT_POISON: answers[0].ep = 1;
      FAULT_SILENT: answers.delete();
      FAULT_LATE: due += late_extra;
      FAULT_BYTE_COUNT, FAULT_LOWER_ADDR, FAULT_REQ_ID, FAULT_SHORT, FAULT_LONG: begin
        nk_tlp bad = answers[0].copy();
        case (fault)
          FAULT_BYTE_COUNT: bad.byte_count = bad.byte_count + 12'd4;
          FAULT_LOWER_ADDR: bad.lower_addr = bad.lower_addr ^ 7'h04;
          FAULT_REQ_ID: bad.req_id = bad.req_id ^ 16'h0001;
          FAULT_SHORT: repeat (4) void'(bad.payload.pop_back());
          FAULT_LONG: repeat (4) bad.payload.push_back(8'hA5);
          default: ;
        endcase
        bad.note = "faulty";
        schedule(bad, due);
        due++;
      end
      default: ;
    endcase
    foreach (answers[i]) begin
      schedule(answers[i], due);
      due += $urandom_range(0, 3);
    end
  endfunction

  function void tick(longint now);
    while (pending.size() != 0 && pending[0].due <= now) begin
      nk_pending_cpl entry = pending.pop_front();
      if (hold) begin
        held.push_back(entry.tlp);
        continue;
      end
      driver.send(entry.tlp);
      completions_sent++;
    end
  endfunction

  function void release_held();
    foreach (held[i]) begin
      driver.send(held[i]);
      completions_sent++;
    end
    held.delete();
  endfunction

  function void flush();
    pending.delete();
    requests.delete();
    held.delete();
  endfunction
endclass

// Free tags of one requester ID
class nk_tag_pool;
  bit [15:0] req_id;
  bit [9:0] free[$];

  function new(bit [15:0] req_id, int unsigned count = 256);
    this.req_id = req_id;
    for (int i = 0; i < count; i++) free.push_back(10'(i));
  endfunction

  function bit take(output bit [9:0] tag);
    if (free.size() == 0) return 0;
    tag = free.pop_front();
    return 1;
  endfunction

  function void give(bit [9:0] tag);
    free.push_back(tag);
  endfunction
endclass

// Controller side of one RX port: sends TLPs within the credits the bridge has returned

class nk_rx_driver;
  string name;
  side_e side;
  virtual nk_port_if vif;
  virtual nk_sys_if sys;

  nk_tlp queues[NUM_CR_TYPES][$];
  int unsigned submitted;

  // credits returned by the bridge and not yet spent
  int avail_hdr[NUM_CR_TYPES];
  int avail_data[NUM_CR_TYPES];
  longint returned_hdr[NUM_CR_TYPES];
  longint returned_data[NUM_CR_TYPES];

  // TLP on the pins
  nk_tlp current;
  nk_beat_t beats[$];
  int unsigned beat_index;
  int unsigned last_dw_count;

  // idle cycles between TLPs, drawn per TLP
  int unsigned gap_min;
  int unsigned gap_max;
  int unsigned gap_left;
  bit hold;

  // link control; link_up follows link_target at the next rising edge
  bit link_target;
  bit link_state;
  nk_tlp abort_tlp;
  int unsigned abort_beat;
  // x16 build: the link falls in the beat that would carry this half of abort_tlp, when
  // not negative, so that half and the rest of the TLP are never sent. The link can fall
  // only between beats, so a high half goes with the low half before it, and a half of the
  // TLP's first beat with the second beat.
  int abort_half = -1;

  // x16 build: halves per beat, the chance of an idle half between two TLPs, and the
  // groups of TLPs that must enter in chosen halves of one beat
  int unsigned lanes = 1;
  int unsigned idle_half_pct;
  nk_tlp groups[$][$];
  int unsigned group_seq[$];
  longint halves_sent;

  // TLPs whose first beat has been driven, taken by the environment every cycle
  nk_tlp arrivals[$];
  // x16 build: TLPs cut short by link down, also taken every cycle
  nk_tlp cut_short[$];
  longint beats_sent;
  longint tlps_sent;
  // first edge after a reset or link up at which a non-posted request could go
  longint first_np_credit_edge = -1;

  function new(string name, side_e side, virtual nk_port_if vif, virtual nk_sys_if sys);
    this.name = name;
    this.side = side;
    this.vif  = vif;
    this.sys  = sys;
    noise_state = (side == SIDE_H) ? 32'h6C07_8965 : 32'h3B9A_CA07;
  endfunction

  // the bridge advertises the package's credits once per half
  static function int unsigned full_hdr(nk_cr_type_e kind);
    case (kind)
      CR_P: return nk_build::lanes * RX_P_HDR_CREDITS;
      CR_NP: return nk_build::lanes * RX_NP_HDR_CREDITS;
      default: return nk_build::lanes * RX_CPL_HDR_CREDITS;
    endcase
  endfunction

  static function int unsigned full_data(nk_cr_type_e kind);
    case (kind)
      CR_P: return nk_build::lanes * RX_P_DATA_CREDITS;
      CR_NP: return nk_build::lanes * RX_NP_DATA_CREDITS;
      default: return nk_build::lanes * RX_CPL_DATA_CREDITS;
    endcase
  endfunction

  // x16 build only: the driver draws a small chance of idle halves for the seed, unless
  // +IDLE_HALF_PCT gives it
  function void set_lanes(int unsigned value);
    lanes = value;
    if (lanes == 1) return;
    idle_half_pct = $urandom_range(0, 20);
    void'($value$plusargs("IDLE_HALF_PCT=%d", idle_half_pct));
  endfunction

  function void send(nk_tlp tlp);
    tlp.rx_side = side;
    tlp.seq = submitted++;
    queues[tlp.cr_type()].push_back(tlp);
  endfunction

  // A group enters in one beat, each TLP in the half its start_half names, or right behind
  // the TLP before it. It waits for every TLP sent before it, and holds back every TLP sent
  // after it, so that it takes credits for all of its TLPs at once.
  function void send_group(nk_tlp tlps[$]);
    if (lanes == 1)
      nk_report::error(name, "a group of TLPs in one beat needs the x16 build");
    foreach (tlps[i]) begin
      tlps[i].rx_side = side;
      tlps[i].seq = submitted;
    end
    group_seq.push_back(submitted++);
    groups.push_back(tlps);
  endfunction

  // one TLP in each half of one beat; either may be null
  function void send_beat(nk_tlp low, nk_tlp high);
    nk_tlp tlps[$];
    if (low != null) begin
      low.start_half = 0;
      if (high != null && low.halves() > 1)
        nk_report::error(name, $sformatf("%s fills more than the low half: %s", "send_beat",
                                         low.sprint()));
      tlps.push_back(low);
    end
    if (high != null) begin
      high.start_half = 1;
      tlps.push_back(high);
    end
    send_group(tlps);
  endfunction

  function int unsigned pending();
    int unsigned grouped;
    foreach (groups[i]) grouped += groups[i].size();
    return queues[CR_P].size() + queues[CR_NP].size() + queues[CR_CPL].size() + (current != null) +
        grouped + in_group.size();
  endfunction

  function bit idle();
    return pending() == 0;
  endfunction

  function void drop_all();
    foreach (queues[kind]) queues[kind].delete();
    groups.delete();
    group_seq.delete();
    in_group.delete();
  endfunction

  // Link down or reset: the TLP on the pins is cut and the gap drawn after the last TLP is
  // dropped, so the first TLP after the link returns goes as soon as it has credit.
  function void clear_link_state();
    if (current != null) current.aborted = 1;
    current = null;
    beats.delete();
    beat_index = 0;
    last_dw_count = 0;
    gap_left = 0;
    in_group.delete();
    clear_credits();
  endfunction

  function void clear_credits();
    first_np_credit_edge = -1;
    foreach (avail_hdr[kind]) begin
      avail_hdr[kind]  = 0;
      avail_data[kind] = 0;
    end
  endfunction

  function bit credits_full();
    foreach (avail_hdr[kind])
    if (avail_hdr[kind] != full_hdr(
            nk_cr_type_e'(kind)
        ) || avail_data[kind] != full_data(
            nk_cr_type_e'(kind)
        ))
      return 0;
    return 1;
  endfunction

  function string credit_text();
    return $sformatf(
        "P %0d/%0d NP %0d/%0d CPL %0d/%0d",
        avail_hdr[CR_P],
        avail_data[CR_P],
        avail_hdr[CR_NP],
        avail_data[CR_NP],
        avail_hdr[CR_CPL],
        avail_data[CR_CPL]
    );
  endfunction

  function bit has_credit(nk_tlp tlp);
    nk_cr_type_e kind = tlp.cr_type();
    return avail_hdr[kind] >= 1 && avail_data[kind] >= int'(tlp.data_credits());
  endfunction

  // Oldest head that has credit. A request or completion never passes an older posted
  // write, while posted writes may pass both.
  function nk_tlp pick();
    nk_tlp best;
    int best_kind;
    best = choose(best_kind);
    if (best != null) void'(queues[best_kind].pop_front());
    return best;
  endfunction

  function nk_tlp choose(output int best_kind);
    nk_tlp best;
    best_kind = -1;
    foreach (queues[kind]) begin
      nk_tlp head;
      if (queues[kind].size() == 0) continue;
      head = queues[kind][0];
      if (!has_credit(head)) continue;
      if (head.not_before > longint'(sys.cycle) + 1) continue;
      if (kind != CR_P && queues[CR_P].size() != 0 && queues[CR_P][0].seq < head.seq) continue;
      if (group_seq.size() != 0 && group_seq[0] < head.seq) continue;
      if (best == null || head.seq < best.seq) begin
        best = head;
        best_kind = kind;
      end
    end
    return best;
  endfunction

  function void collect_credits();
    int increment[NUM_CR_TYPES][2];
    increment[CR_P][0]   = vif.rx_cr_p_hdr;
    increment[CR_P][1]   = vif.rx_cr_p_data;
    increment[CR_NP][0]  = vif.rx_cr_np_hdr;
    increment[CR_NP][1]  = vif.rx_cr_np_data;
    increment[CR_CPL][0] = vif.rx_cr_cpl_hdr;
    increment[CR_CPL][1] = vif.rx_cr_cpl_data;
    foreach (increment[kind]) begin
      if ($isunknown(increment[kind][0]) || $isunknown(increment[kind][1])) begin
        nk_report::error(name, "RX credit return is unknown");
        continue;
      end
      if (increment[kind][0] == 0 && increment[kind][1] == 0) continue;
      avail_hdr[kind] += increment[kind][0];
      avail_data[kind] += increment[kind][1];
      returned_hdr[kind] += increment[kind][0];
      returned_data[kind] += increment[kind][1];
      if (avail_hdr[kind] > int'(full_hdr(
              nk_cr_type_e'(kind)
          )) || avail_data[kind] > int'(full_data(
              nk_cr_type_e'(kind)
          )))
        nk_report::error(name, $sformatf(
                         "bridge returned more credits than its buffers hold: %s", credit_text()));
    end
  endfunction

  // A return with link_up or rst_n low is not counted, because the bridge no longer counts
  // it either, so it would leave the controller holding credit for space it does not have.
  function void refuse_credits(string condition = "link_up low");
    logic [CR_HDR_W-1:0] hdr[NUM_CR_TYPES];
    logic [CR_DATA_W-1:0] data[NUM_CR_TYPES];
    hdr[CR_P]   = vif.rx_cr_p_hdr;
    data[CR_P]  = vif.rx_cr_p_data;
    hdr[CR_NP]  = vif.rx_cr_np_hdr;
    data[CR_NP] = vif.rx_cr_np_data;
    hdr[CR_CPL] = vif.rx_cr_cpl_hdr;
    data[CR_CPL] = vif.rx_cr_cpl_data;
    foreach (hdr[kind]) begin
      if (hdr[kind] === '0 && data[kind] === '0) continue;
      nk_report::error(name, $sformatf("%s credit return %0d/%0d with %s at edge %0d",
                                       kind == CR_P ? "P" : kind == CR_NP ? "NP" : "CPL",
                                       hdr[kind], data[kind], condition, sys.cycle));
    end
  endfunction

  // Idle cycles and the dword count of beats other than the last carry random values,
  // which the bridge must ignore; +QUIET_IDLE makes them zero.
  bit quiet_idle = $test$plusargs("QUIET_IDLE");

  function void drive_idle();
    nk_beat_t junk;
    for (int i = 0; i < DATA_W / 32; i++) junk[32*i+:32] = quiet_idle ? 32'h0 : $urandom();
    vif.rx_valid <= 1'b0;
    vif.rx_sop <= 1'b0;
    vif.rx_eop <= 1'b0;
    vif.rx_data <= junk;
    vif.rx_dw_count <= quiet_idle ? '0 : DW_CNT_W'($urandom_range(0, 16));
    vif.rx_prefix_valid <= 1'b0;
    vif.rx_prefix <= quiet_idle ? '0 : PFX_W'($urandom());
  endfunction

  // Junk for the prefix pins on later beats comes from a generator of its own, so the
  // driver's draws of gaps and idle data stay as they were before prefixes were driven.
  bit [31:0] junk_state = 32'h2545_F491;

  function bit [31:0] prefix_junk();
    if (quiet_idle) return '0;
    junk_state ^= junk_state << 13;
    junk_state ^= junk_state >> 17;
    junk_state ^= junk_state << 5;
    return junk_state;
  endfunction

  // +HEADER_NOISE fills the padding dword of every 3-DW header and sets TD at random, both
  // of which the bridge must clear on what it forwards. The draws come from a generator of
  // their own, so a test keeps its traffic with the knob on or off.
  bit header_noise = $test$plusargs("HEADER_NOISE");
  bit [31:0] noise_state;

  function bit [31:0] noise();
    noise_state ^= noise_state << 13;
    noise_state ^= noise_state >> 17;
    noise_state ^= noise_state << 5;
    return noise_state;
  endfunction

  function void add_header_noise(nk_tlp tlp);
    bit [31:0] value;
    if (!header_noise || tlp.raw_header) return;
    value = noise();
    tlp.td = value[31];
    if (!tlp.is_4dw()) tlp.pad_dw3 = noise();
  endfunction

  function void drive_beat();
    bit last;
    bit first;
    last  = (beat_index == beats.size() - 1);
    first = (beat_index == 0);
    vif.rx_valid <= 1'b1;
    vif.rx_sop <= first;
    vif.rx_eop <= last;
    vif.rx_data <= beats[beat_index];
    vif.rx_prefix_valid <= first && current.pfx_valid;
    vif.rx_prefix <= (first && current.pfx_valid) ? current.pfx : prefix_junk();
    vif.rx_dw_count <= last ? DW_CNT_W'(last_dw_count) : quiet_idle ? '0 : DW_CNT_W'($urandom_range(
        0, 16
    ));
    beats_sent++;
    beat_index++;
    current.sent_beats = beat_index;
    if (last) begin
      current.eop_time = longint'(sys.cycle) + 1;
      current = null;
      gap_left = $urandom_range(gap_min, gap_max);
    end
  endfunction

  task run();
    drive_idle();
    vif.link_up <= 1'b0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  function void step();
    nk_tlp next;
    if (lanes > 1) begin
      step_beat();
      return;
    end
    if (sys.rst_n !== 1'b1) begin
      refuse_credits("rst_n low");
      clear_link_state();
      vif.link_up <= link_target;
      link_state = link_target;
      drive_idle();
      return;
    end

    if (link_state) collect_credits();
    else refuse_credits();
    if (first_np_credit_edge < 0 && avail_hdr[CR_NP] >= 1)
      first_np_credit_edge = longint'(sys.cycle) + 1;

    // link down, requested or at a chosen beat of a chosen TLP
    if (current != null && current == abort_tlp && beat_index == abort_beat) begin
      link_target = 0;
      abort_tlp   = null;
    end
    if (!link_target) begin
      clear_link_state();
      link_state = 0;
      vif.link_up <= 1'b0;
      drive_idle();
      return;
    end
    link_state = 1;
    vif.link_up <= 1'b1;

    if (current != null) begin
      drive_beat();
      return;
    end
    if (gap_left > 0) begin
      gap_left--;
      drive_idle();
      return;
    end
    next = hold ? null : pick();
    if (next == null) begin
      drive_idle();
      return;
    end
    avail_hdr[next.cr_type()] -= 1;
    avail_data[next.cr_type()] -= next.data_credits();
    current = next;
    add_header_noise(current);
    void'(current.to_beats(beats, last_dw_count));
    beat_index = 0;
    current.rx_time = longint'(sys.cycle) + 1;
    arrivals.push_back(current);
    tlps_sent++;
    drive_beat();
  endfunction

  // ---------------------------------------------------------------------------------------
  // x16 build: each beat is filled half by half

  // TLPs of the group being placed, and beats on the pins since the current TLP started
  nk_tlp in_group[$];
  int unsigned current_cycles;

  function nk_beat_t junk_half();
    nk_beat_t junk;
    for (int i = 0; i < DATA_W / 32; i++) junk[32*i+:32] = quiet_idle ? 32'h0 : $urandom();
    return junk;
  endfunction

  function void drive_idle_beat();
    vif.rx_valid <= '0;
    vif.rx_sop <= '0;
    vif.rx_eop <= '0;
    vif.rx_data <= {junk_half(), junk_half()};
    vif.rx_dw_count <= quiet_idle ? '0 :
        {DW_CNT_W'($urandom_range(0, 16)), DW_CNT_W'($urandom_range(0, 16))};
    vif.rx_prefix_valid <= '0;
    vif.rx_prefix <= {prefix_junk(), prefix_junk()};
  endfunction

  // idle halves after a TLP: the gap knobs count beats, and idle_half_pct adds single halves
  function int unsigned draw_idle_halves();
    int unsigned halves = 2 * $urandom_range(gap_min, gap_max);
    while (halves < 64 && $urandom_range(0, 99) < idle_half_pct) halves++;
    return halves;
  endfunction

  function bit group_ready();
    int unsigned hdr[NUM_CR_TYPES];
    int unsigned data[NUM_CR_TYPES];
    if (groups.size() == 0) return 0;
    foreach (queues[kind])
      if (queues[kind].size() != 0 && queues[kind][0].seq < group_seq[0]) return 0;
    for (int i = 0; i < groups[0].size(); i++) begin
      nk_tlp tlp = groups[0][i];
      if (tlp.not_before > longint'(sys.cycle) + 1) return 0;
      hdr[tlp.cr_type()] += 1;
      data[tlp.cr_type()] += tlp.data_credits();
    end
    foreach (hdr[kind])
      if (avail_hdr[kind] < int'(hdr[kind]) || avail_data[kind] < int'(data[kind])) return 0;
    return 1;
  endfunction

  function void charge(nk_tlp tlp);
    avail_hdr[tlp.cr_type()] -= 1;
    avail_data[tlp.cr_type()] -= tlp.data_credits();
  endfunction

  // The TLP that starts in this half, or null for an idle half. A TLP held for the other
  // half leaves this one idle, and so does a gap, unless the next TLP is packed. The idle
  // halves of a gap count only while a TLP is ready, so that a TLP sent to an idle port
  // also starts in either half.
  function nk_tlp place(int half);
    nk_tlp next;
    int kind;
    if (in_group.size() == 0 && gap_left > 0 && !hold) begin
      bit group_waits = groups.size() != 0 && group_ready();
      next = choose(kind);
      if (next == null && !group_waits) return null;
      if (next != null && next.pack || next == null && groups[0][0].pack) gap_left = 0;
      else begin
        gap_left--;
        return null;
      end
    end
    if (in_group.size() == 0 && !hold && group_ready()) begin
      in_group = groups.pop_front();
      void'(group_seq.pop_front());
      foreach (in_group[i]) charge(in_group[i]);
    end
    if (in_group.size() != 0) begin
      if (in_group[0].start_half >= 0 && in_group[0].start_half != half) return null;
      return in_group.pop_front();
    end
    if (hold) return null;
    next = choose(kind);
    if (next == null) return null;
    if (next.start_half >= 0 && next.start_half != half) return null;
    void'(queues[kind].pop_front());
    charge(next);
    return next;
  endfunction

  function void step_beat();
    bit [MAX_LANES-1:0] valid;
    bit [MAX_LANES-1:0] sop;
    bit [MAX_LANES-1:0] eop;
    bit [MAX_LANES-1:0] pfx_valid;
    nk_beat_t data[MAX_LANES];
    bit [DW_CNT_W-1:0] dw_count[MAX_LANES];
    bit [PFX_W-1:0] pfx[MAX_LANES];

    if (sys.rst_n !== 1'b1) begin
      refuse_credits("rst_n low");
      clear_link_state();
      vif.link_up <= link_target;
      link_state = link_target;
      drive_idle_beat();
      return;
    end

    if (link_state) collect_credits();
    else refuse_credits();
    if (first_np_credit_edge < 0 && avail_hdr[CR_NP] >= 1)
      first_np_credit_edge = longint'(sys.cycle) + 1;

    // link down at a chosen half or beat of a chosen TLP, always between two beats
    if (current != null && current == abort_tlp &&
        (abort_half >= 0 ? beat_index + 1 >= abort_half : current_cycles >= abort_beat)) begin
      link_target = 0;
      abort_tlp   = null;
      abort_half  = -1;
    end
    if (!link_target) begin
      if (current != null) cut_short.push_back(current);
      clear_link_state();
      link_state = 0;
      vif.link_up <= 1'b0;
      drive_idle_beat();
      return;
    end
    link_state = 1;
    vif.link_up <= 1'b1;

    if (current != null) current_cycles++;
    for (int half = 0; half < MAX_LANES; half++) begin
      bit first;
      bit last;
      data[half] = junk_half();
      dw_count[half] = quiet_idle ? '0 : DW_CNT_W'($urandom_range(0, 16));
      pfx[half] = prefix_junk();
      if (current == null) begin
        nk_tlp next = place(half);
        if (next == null) continue;
        current = next;
        add_header_noise(current);
        void'(current.to_beats(beats, last_dw_count));
        beat_index = 0;
        current_cycles = 1;
        current.rx_time = longint'(sys.cycle) + 1;
        current.rx_half = half;
        arrivals.push_back(current);
        tlps_sent++;
      end
      first = (beat_index == 0);
      last = (beat_index == beats.size() - 1);
      valid[half] = 1;
      sop[half] = first;
      eop[half] = last;
      data[half] = beats[beat_index];
      pfx_valid[half] = first && current.pfx_valid;
      if (first && current.pfx_valid) pfx[half] = current.pfx;
      if (last) dw_count[half] = DW_CNT_W'(last_dw_count);
      halves_sent++;
      beat_index++;
      current.sent_beats = beat_index;
      if (last) begin
        current.eop_time = longint'(sys.cycle) + 1;
        current = null;
        gap_left = draw_idle_halves();
      end
    end

    if (valid != 0) beats_sent++;
    vif.rx_valid <= valid;
    vif.rx_sop <= sop;
    vif.rx_eop <= eop;
    vif.rx_data <= {data[1], data[0]};
    vif.rx_dw_count <= {dw_count[1], dw_count[0]};
    vif.rx_prefix_valid <= pfx_valid;
    vif.rx_prefix <= {pfx[1], pfx[0]};
  endfunction
endclass

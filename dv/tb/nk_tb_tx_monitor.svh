// Controller side of one TX port: collects TLPs, checks the beat protocol and the bridge's
// use of credits, and grants credits back with delays

class nk_tx_monitor;
  string name;
  side_e side;
  virtual nk_port_if vif;
  virtual nk_sys_if sys;

  // credit settings of the controller
  int unsigned init_hdr[NUM_CR_TYPES];
  int unsigned init_data[NUM_CR_TYPES];
  bit inf_hdr[NUM_CR_TYPES];
  bit inf_data[NUM_CR_TYPES];
  int unsigned delay_min;
  int unsigned delay_max;
  int unsigned init_delay = 4;
  bit withhold;

  // what the bridge holds, as the controller counts it
  longint granted_hdr[NUM_CR_TYPES];
  longint granted_data[NUM_CR_TYPES];
  longint charged_hdr[NUM_CR_TYPES];
  longint charged_data[NUM_CR_TYPES];
  // TLPs taken whole, that is charged and not nullified
  longint accepted_hdr[NUM_CR_TYPES];

  typedef struct {
    longint due;
    int kind;
    int hdr;
    int data;
  } credit_return_t;
  credit_return_t returns[$];
  int carry_hdr[NUM_CR_TYPES];
  int carry_data[NUM_CR_TYPES];
  bit granted_initial;
  int unsigned up_cycles;

  // TLP being collected
  bit in_tlp;
  bit link_was_down;
  nk_beat_t beats[$];
  longint sop_time;
  bit sop_pfx_valid;
  bit [31:0] sop_pfx;

  // finished TLPs, taken by the environment every cycle
  nk_tlp received[$];
  // TLPs cut off on the pins by link down or reset, also taken every cycle
  nk_tlp cut_off[$];
  longint beats_seen;
  longint nullified_count;
  // last beat on the pins and whether its TLP is a Completer Abort completion
  longint beat_edge = -1;
  bit beat_of_abort;
  bit abort_on_pins;

  // x16 build: halves per beat, and beats that carried two starts
  int unsigned lanes = 1;
  longint halves_seen;
  longint two_start_beats;
  // every TLP taken, with its start cycle and half, while keep_history is set
  bit keep_history;
  nk_tlp history[$];

  function new(string name, side_e side, virtual nk_port_if vif, virtual nk_sys_if sys);
    this.name = name;
    this.side = side;
    this.vif  = vif;
    this.sys  = sys;
    foreach (init_hdr[kind]) begin
      init_hdr[kind]  = 64;
      init_data[kind] = 1024;
    end
  endfunction

  // Credit granted in the next cycle on top of the returns, for tests that hold back
  // returns with withhold and then let exactly one TLP go.
  function void grant_extra(nk_cr_type_e kind, int unsigned hdr, int unsigned data);
    carry_hdr[kind] += hdr;
    carry_data[kind] += data;
  endfunction

  function void grant_for(nk_tlp tlp);
    grant_extra(tlp.cr_type(), 1, tlp.data_credits());
  endfunction

  function void set_infinite(bit value);
    foreach (inf_hdr[kind]) begin
      inf_hdr[kind]  = value;
      inf_data[kind] = value;
    end
  endfunction

  function void reset_credits();
    foreach (granted_hdr[kind]) begin
      granted_hdr[kind] = 0;
      granted_data[kind] = 0;
      charged_hdr[kind] = 0;
      charged_data[kind] = 0;
      accepted_hdr[kind] = 0;
      carry_hdr[kind] = 0;
      carry_data[kind] = 0;
    end
    returns.delete();
    granted_initial = 0;
    up_cycles = 0;
  endfunction

  function void drive_zero();
    vif.tx_cr_p_hdr <= '0;
    vif.tx_cr_p_data <= '0;
    vif.tx_cr_np_hdr <= '0;
    vif.tx_cr_np_data <= '0;
    vif.tx_cr_cpl_hdr <= '0;
    vif.tx_cr_cpl_data <= '0;
  endfunction

  function void drive_flags();
    vif.tx_cr_p_hdr_inf <= inf_hdr[CR_P];
    vif.tx_cr_p_data_inf <= inf_data[CR_P];
    vif.tx_cr_np_hdr_inf <= inf_hdr[CR_NP];
    vif.tx_cr_np_data_inf <= inf_data[CR_NP];
    vif.tx_cr_cpl_hdr_inf <= inf_hdr[CR_CPL];
    vif.tx_cr_cpl_data_inf <= inf_data[CR_CPL];
  endfunction

  function void drive_grants(int hdr[NUM_CR_TYPES], int data[NUM_CR_TYPES]);
    vif.tx_cr_p_hdr <= CR_HDR_W'(hdr[CR_P]);
    vif.tx_cr_p_data <= CR_DATA_W'(data[CR_P]);
    vif.tx_cr_np_hdr <= CR_HDR_W'(hdr[CR_NP]);
    vif.tx_cr_np_data <= CR_DATA_W'(data[CR_NP]);
    vif.tx_cr_cpl_hdr <= CR_HDR_W'(hdr[CR_CPL]);
    vif.tx_cr_cpl_data <= CR_DATA_W'(data[CR_CPL]);
    foreach (hdr[kind]) begin
      granted_hdr[kind] += hdr[kind];
      granted_data[kind] += data[kind];
    end
  endfunction

  // Grants of this cycle, from the returns that are due, within the field widths.
  function void grant();
    int hdr[NUM_CR_TYPES];
    int data[NUM_CR_TYPES];
    longint now = longint'(sys.cycle);
    if (!granted_initial) begin
      if (up_cycles < init_delay) begin
        drive_zero();
        return;
      end
      foreach (hdr[kind]) begin
        carry_hdr[kind] += init_hdr[kind];
        carry_data[kind] += init_data[kind];
      end
      granted_initial = 1;
    end
    if (!withhold) begin
      for (int i = returns.size() - 1; i >= 0; i--) begin
        if (returns[i].due <= now) begin
          carry_hdr[returns[i].kind] += returns[i].hdr;
          carry_data[returns[i].kind] += returns[i].data;
          returns.delete(i);
        end
      end
    end
    foreach (hdr[kind]) begin
      hdr[kind]  = (carry_hdr[kind] > 255) ? 255 : carry_hdr[kind];
      data[kind] = (carry_data[kind] > 4095) ? 4095 : carry_data[kind];
      carry_hdr[kind] -= hdr[kind];
      carry_data[kind] -= data[kind];
    end
    drive_grants(hdr, data);
  endfunction

  function void check_credit(nk_tlp header_only);
    nk_cr_type_e kind = header_only.cr_type();
    charged_hdr[kind] += 1;
    charged_data[kind] += header_only.data_credits();
    if (!inf_hdr[kind] && charged_hdr[kind] > granted_hdr[kind])
      nk_report::error(name, $sformatf(
                       "TLP started without a header credit (%s, charged %0d, granted %0d)",
                       header_only.sprint(),
                       charged_hdr[kind],
                       granted_hdr[kind]
                       ));
    if (!inf_data[kind] && charged_data[kind] > granted_data[kind])
      nk_report::error(name, $sformatf(
                       "TLP started without data credits (%s, charged %0d, granted %0d)",
                       header_only.sprint(),
                       charged_data[kind],
                       granted_data[kind]
                       ));
  endfunction

  // header of the TLP now on the pins, or null between TLPs
  function nk_tlp current_header();
    nk_tlp header_only;
    bit [31:0] dw[4];
    if (!in_tlp || beats.size() == 0) return null;
    header_only = new();
    for (int i = 0; i < 4; i++) dw[i] = beats[0][32*i+:32];
    header_only.set_from_header(dw);
    header_only.tx_time = sop_time;
    return header_only;
  endfunction

  task run();
    drive_zero();
    drive_flags();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  function void step();
    bit valid;
    if (lanes > 1) begin
      step_beat();
      return;
    end
    valid = vif.tx_valid;
    drive_flags();
    if (sys.rst_n === 1'b1 && vif.link_up !== 1'b1 && link_was_down && valid === 1'b1 && vif.tx_sop)
      nk_report::error(name, "TLP started on TX while the link is down");
    link_was_down = (vif.link_up !== 1'b1);
    if (sys.rst_n !== 1'b1 || vif.link_up !== 1'b1) begin
      // a TLP that starts in the cycle the link goes down is lost with it
      if (!in_tlp && valid === 1'b1 && vif.tx_sop === 1'b1) begin
        in_tlp = 1;
        beats.delete();
        beats.push_back(vif.tx_data);
        sop_time = longint'(sys.cycle);
      end
      if (in_tlp) begin
        nk_tlp partial = new();
        bit [31:0] dw[4];
        for (int i = 0; i < 4; i++) dw[i] = beats[0][32*i+:32];
        partial.set_from_header(dw);
        partial.tx_time = sop_time;
        // The beat granted before the link fell is not on the pins. When it is the last one,
        // the arbiter was free in that cycle and may have granted the next TLP. A bridge that
        // still drives that beat fails the port checker, and its end flag counts here too.
        partial.cut_at_last_beat = (valid === 1'b1 && vif.tx_eop === 1'b1) ||
            (valid !== 1'b1 && beats.size() + 1 == units_by_length(partial));
        cut_off.push_back(partial);
      end
      in_tlp = 0;
      beats.delete();
      reset_credits();
      drive_zero();
      return;
    end
    up_cycles++;
    collect(valid);
    grant();
  endfunction

  // beats (x16 build: halves) of a TLP from its header's Length
  static function int unsigned units_by_length(nk_tlp header_only);
    int unsigned tail_dw;
    if (!header_only.has_data()) return 1;
    tail_dw = (header_only.length_dw() > 12) ? header_only.length_dw() - 12 : 0;
    return 1 + (tail_dw + 15) / 16;
  endfunction

  function void collect(bit valid);
    nk_tlp tlp;
    string problem;
    if (valid !== 1'b1) begin
      if (valid !== 1'b0) nk_report::error(name, "tx_valid is unknown");
      if (in_tlp) nk_report::error(name, "gap inside a TLP on TX");
      return;
    end
    beats_seen++;
    if (vif.tx_sop) begin
      if (in_tlp) nk_report::error(name, "start of a TLP inside another");
      in_tlp = 1;
      beats.delete();
      sop_time = longint'(sys.cycle);
      begin
        nk_tlp header_only = new();
        bit [31:0] dw[4];
        for (int i = 0; i < 4; i++) dw[i] = vif.tx_data[32*i+:32];
        header_only.set_from_header(dw);
        check_credit(header_only);
        abort_on_pins = header_only.is_cpl() && header_only.status == CPL_CA;
      end
      if ($isunknown(vif.tx_prefix_valid) || vif.tx_prefix_valid && $isunknown(vif.tx_prefix))
        nk_report::error(name, "TX prefix has unknown bits on a first beat");
      sop_pfx_valid = (vif.tx_prefix_valid === 1'b1);
      sop_pfx = vif.tx_prefix;
    end else if (!in_tlp) begin
      nk_report::error(name, "TX beat outside a TLP");
      return;
    end else if (vif.tx_prefix_valid !== 1'b0) begin
      nk_report::error(name, $sformatf("tx_prefix_valid is %b on beat %0d of a TLP",
                                       vif.tx_prefix_valid, beats.size()));
    end
    if ($isunknown(vif.tx_data)) nk_report::error(name, "TX data has unknown bits");
    beats.push_back(vif.tx_data);
    beat_edge = longint'(sys.cycle);
    beat_of_abort = abort_on_pins;
    if (vif.tx_nullify && !vif.tx_eop) nk_report::error(name, "nullify without eop");
    if (!vif.tx_eop) return;

    in_tlp = 0;
    tlp = new();
    problem = tlp.from_beats(beats, vif.tx_dw_count);
    tlp.tx_time = sop_time;
    tlp.eop_time = longint'(sys.cycle);
    tlp.nullified = vif.tx_nullify;
    tlp.pfx_valid = sop_pfx_valid;
    tlp.pfx = sop_pfx_valid ? sop_pfx : 32'h0;
    if (problem != "") begin
      if (!tlp.nullified) nk_report::error(name, {"bad TLP on TX: ", problem});
    end else if (!tlp.nullified) begin
      if (!tlp.is_4dw() && beats[0][127:96] != 0)
        nk_report::error(name, $sformatf("padding dword of a 3-DW header is %08h", beats[0][127:96]
                         ));
      // The bridge never sends a digest, so TD set on TX is malformed at the link partner.
      if (tlp.td) nk_report::error(name, {"TD set: ", tlp.sprint()});
      if (tlp.payload_length_bad())
        nk_report::error(name, {"payload does not match Length: ", tlp.sprint()});
    end
    if (tlp.nullified) begin
      // the bridge takes back its own charge for a nullified TLP
      charged_hdr[tlp.cr_type()] -= 1;
      charged_data[tlp.cr_type()] -= tlp.data_credits();
      nullified_count++;
    end else begin
      credit_return_t entry;
      accepted_hdr[tlp.cr_type()]++;
      entry.due  = longint'(sys.cycle) + $urandom_range(delay_min, delay_max);
      entry.kind = tlp.cr_type();
      entry.hdr  = 1;
      entry.data = tlp.data_credits();
      returns.push_back(entry);
    end
    received.push_back(tlp);
  endfunction

  // ---------------------------------------------------------------------------------------
  // x16 build: two halves per beat, each with its own sideband

  int unsigned tx_half_of_tlp;

  function nk_beat_t half_data(int half);
    return vif.tx_data[DATA_W*half+:DATA_W];
  endfunction

  function bit [DW_CNT_W-1:0] half_dw_count(int half);
    return vif.tx_dw_count[DW_CNT_W*half+:DW_CNT_W];
  endfunction

  function bit [PFX_W-1:0] half_prefix(int half);
    return vif.tx_prefix[PFX_W*half+:PFX_W];
  endfunction

  function nk_tlp header_of(nk_beat_t first);
    nk_tlp header_only = new();
    bit [31:0] dw[4];
    for (int i = 0; i < 4; i++) dw[i] = first[32*i+:32];
    header_only.set_from_header(dw);
    return header_only;
  endfunction

  function void step_beat();
    logic [MAX_LANES-1:0] valid;
    valid = vif.tx_valid;
    drive_flags();
    if (sys.rst_n === 1'b1 && vif.link_up !== 1'b1 && link_was_down &&
        (valid & vif.tx_sop) !== '0)
      nk_report::error(name, "TLP started on TX while the link is down");
    link_was_down = (vif.link_up !== 1'b1);
    if (sys.rst_n !== 1'b1 || vif.link_up !== 1'b1) begin
      cut_beat(valid);
      lone_start_edge = -1;
      in_tlp = 0;
      beats.delete();
      reset_credits();
      drive_zero();
      return;
    end
    up_cycles++;
    collect_beat(valid);
    grant();
  endfunction

  // The beat on the pins as the link falls is lost. Every TLP that it carries a half of,
  // or that was in progress before it, is cut off.
  function void cut_beat(logic [MAX_LANES-1:0] valid);
    bit pins_idle = 1;
    for (int half = 0; half < lanes; half++) begin
      if (valid[half] !== 1'b0) pins_idle = 0;
      if (valid[half] !== 1'b1) continue;
      if (vif.tx_sop[half] === 1'b1) begin
        if (in_tlp) cut_partial(0);
        in_tlp = 1;
        beats.delete();
        beats.push_back(half_data(half));
        sop_time = longint'(sys.cycle);
        tx_half_of_tlp = half;
      end
      if (in_tlp && vif.tx_eop[half] === 1'b1) begin
        cut_partial(1);
        in_tlp = 0;
      end
    end
    // With the pins idle, a TLP whose last halves were due in this beat counts as cut at
    // its last beat, as it does when they are driven.
    if (in_tlp)
      cut_partial(pins_idle && beats.size() + lanes >= units_by_length(header_of(beats[0])));
  endfunction

  function void cut_partial(bit at_last);
    nk_tlp partial = header_of(beats[0]);
    partial.tx_time = sop_time;
    partial.tx_half = tx_half_of_tlp;
    partial.cut_at_last_beat = at_last;
    cut_off.push_back(partial);
  endfunction

  // non-posted starts in the beat being collected
  int unsigned np_starts;

  // Last beat whose only start was a one-half TLP in the low half, and the credit left after
  // it, for the cover point of credit for one of two TLPs. The bridge saw no more credit than
  // we count here, so a TLP that this does not cover could not have taken the high half.
  longint lone_start_edge = -1;
  longint lone_spare_hdr[NUM_CR_TYPES];
  longint lone_spare_data[NUM_CR_TYPES];
  longint short_since_lone;
  int unsigned start_half_of_beat;

  function void collect_beat(logic [MAX_LANES-1:0] valid);
    bit any_valid;
    bit all_abort = 1;
    int unsigned starts;
    np_starts = 0;
    for (int half = 0; half < lanes; half++) begin
      if (valid[half] !== 1'b1) begin
        if (valid[half] !== 1'b0)
          nk_report::error(name, $sformatf("tx_valid of half %0d is unknown", half));
        if (in_tlp) nk_report::error(name, $sformatf("idle half %0d inside a TLP on TX", half));
        if (vif.tx_sop[half] === 1'b1 || vif.tx_eop[half] === 1'b1 ||
            vif.tx_nullify[half] === 1'b1 || vif.tx_prefix_valid[half] === 1'b1)
          nk_report::debug(name, $sformatf("sideband of idle half %0d is set", half));
        continue;
      end
      any_valid = 1;
      halves_seen++;
      if (vif.tx_sop[half] === 1'b1) starts++;
      collect_half(half);
      all_abort &= abort_on_pins;
    end
    if (!any_valid) return;
    if (np_starts > 1) nk_report::error(name, "two non-posted requests started in one beat");
    beats_seen++;
    if (starts == 2) two_start_beats++;
    if (starts == 1 && start_half_of_beat == 0 && valid[1] !== 1'b1) begin
      lone_start_edge = longint'(sys.cycle);
      foreach (lone_spare_hdr[kind]) begin
        lone_spare_hdr[kind] = inf_hdr[kind] ? 1 << 30 : granted_hdr[kind] - charged_hdr[kind];
        lone_spare_data[kind] = inf_data[kind] ? 1 << 30 : granted_data[kind] - charged_data[kind];
      end
    end else if (starts != 0) begin
      lone_start_edge = -1;
    end
    beat_edge = longint'(sys.cycle);
    beat_of_abort = all_abort;
  endfunction

  function void collect_half(int half);
    nk_tlp tlp;
    string problem;
    nk_beat_t data = half_data(half);
    bit sop = vif.tx_sop[half];
    bit eop = vif.tx_eop[half];
    bit nullify = vif.tx_nullify[half];
    if ($isunknown({vif.tx_sop[half], vif.tx_eop[half], vif.tx_nullify[half]}))
      nk_report::error(name, $sformatf("sideband of half %0d has unknown bits", half));
    if (sop) begin
      nk_tlp header_only;
      if (in_tlp)
        nk_report::error(name, $sformatf("start of a TLP in half %0d, which is not free", half));
      in_tlp = 1;
      beats.delete();
      sop_time = longint'(sys.cycle);
      tx_half_of_tlp = half;
      header_only = header_of(data);
      short_since_lone = -1;
      if (lone_start_edge >= 0 &&
          (lone_spare_hdr[header_only.cr_type()] < 1 ||
           lone_spare_data[header_only.cr_type()] < header_only.data_credits()))
        short_since_lone = lone_start_edge;
      start_half_of_beat = half;
      check_credit(header_only);
      if (header_only.cr_type() == CR_NP) np_starts++;
      abort_on_pins = header_only.is_cpl() && header_only.status == CPL_CA;
      if ($isunknown(vif.tx_prefix_valid[half]) ||
          vif.tx_prefix_valid[half] && $isunknown(half_prefix(half)))
        nk_report::error(name, $sformatf("TX prefix of half %0d has unknown bits at a start",
                                         half));
      sop_pfx_valid = (vif.tx_prefix_valid[half] === 1'b1);
      sop_pfx = half_prefix(half);
    end else if (!in_tlp) begin
      nk_report::error(name, $sformatf("TX half %0d outside a TLP", half));
      return;
    end else if (vif.tx_prefix_valid[half] !== 1'b0) begin
      nk_report::error(name, $sformatf("tx_prefix_valid of half %0d is %b on half %0d of a TLP",
                                       half, vif.tx_prefix_valid[half], beats.size()));
    end
    if ($isunknown(data)) nk_report::error(name, $sformatf("TX half %0d has unknown bits", half));
    beats.push_back(data);
    if (nullify && !eop) nk_report::error(name, $sformatf("nullify without eop in half %0d", half));
    if (eop && (half_dw_count(half) < 1 || half_dw_count(half) > 16))
      nk_report::error(name, $sformatf("dw_count %0d at the end of half %0d", half_dw_count(half),
                                       half));
    if (!eop) return;

    in_tlp = 0;
    tlp = new();
    problem = tlp.from_beats(beats, half_dw_count(half));
    tlp.tx_time = sop_time;
    tlp.tx_half = tx_half_of_tlp;
    tlp.tx_end_half = half;
    tlp.credit_short_edge = short_since_lone;
    tlp.eop_time = longint'(sys.cycle);
    tlp.nullified = nullify;
    tlp.pfx_valid = sop_pfx_valid;
    tlp.pfx = sop_pfx_valid ? sop_pfx : 32'h0;
    if (problem != "") begin
      if (!tlp.nullified) nk_report::error(name, {"bad TLP on TX: ", problem});
    end else if (!tlp.nullified) begin
      if (!tlp.is_4dw() && beats[0][127:96] != 0)
        nk_report::error(name, $sformatf("padding dword of a 3-DW header is %08h", beats[0][127:96]
                         ));
      // The bridge never sends a digest, so TD set on TX is malformed at the link partner.
      if (tlp.td) nk_report::error(name, {"TD set: ", tlp.sprint()});
      if (tlp.payload_length_bad())
        nk_report::error(name, {"payload does not match Length: ", tlp.sprint()});
    end
    if (tlp.nullified) begin
      charged_hdr[tlp.cr_type()] -= 1;
      charged_data[tlp.cr_type()] -= tlp.data_credits();
      nullified_count++;
    end else begin
      credit_return_t entry;
      accepted_hdr[tlp.cr_type()]++;
      entry.due  = longint'(sys.cycle) + $urandom_range(delay_min, delay_max);
      entry.kind = tlp.cr_type();
      entry.hdr  = 1;
      entry.data = tlp.data_credits();
      returns.push_back(entry);
    end
    if (keep_history) history.push_back(tlp);
    received.push_back(tlp);
  endfunction
endclass

// Cover points of the test plan, sampled by the scoreboard and the model

class nk_coverage;
  // forwarded TLPs
  side_e direction;
  int kind;
  bit form_in;
  bit form_out;
  int window;
  int beats;
  bit segmented;
  bit rid_table;
  bit nullified;

  covergroup forwarded_cg;
    coverpoint direction;
    coverpoint kind {bins posted = {0}; bins read = {1}; bins completion = {2};}
    coverpoint window {bins windows[] = {[0 : 7]};}
    coverpoint beats {bins one = {1}; bins two = {2}; bins few = {[3 : 5]}; bins many = {[6 : 17]};}
    form_cross: coverpoint {
      form_in, form_out
    } {
      bins same_3dw = {2'b00};
      bins up_to_4dw = {2'b01};
      bins down_to_3dw = {2'b10};
      bins same_4dw = {2'b11};
    }
    coverpoint segmented;
    coverpoint rid_table;
    coverpoint nullified;
    direction_kind: cross direction, kind;
    direction_form: cross direction, form_cross;
  endgroup

  // error reports
  int error_type;
  side_e error_side;
  covergroup error_cg;
    coverpoint error_type {bins types[] = {[0 : NUM_ERR_TYPES - 1]};}
    coverpoint error_side;
  endgroup

  // completions from the completer and from the bridge
  int cpl_status;
  bit cpl_split;
  bit cpl_late;
  bit cpl_timeout;
  covergroup completion_cg;
    coverpoint cpl_status {bins sc = {0}; bins ur = {1}; bins ca = {4};}
    coverpoint cpl_split;
    coverpoint cpl_late;
    coverpoint cpl_timeout;
  endgroup

  // tracker
  int record_type;
  bit overflow;
  bit cut_refused;
  bit timer_cut;
  covergroup tracker_cg;
    coverpoint record_type {bins short_record = {1}; bins full_record = {2};}
    coverpoint overflow;
    coverpoint cut_refused;
    coverpoint timer_cut;
  endgroup

  // per-guest tracking
  typedef enum int {
    GUEST_ENABLE_REFUSED,
    GUEST_BIN_HANDOVER,
    GUEST_PARKED_DISCARD
  } guest_event_e;
  typedef enum int {
    GUEST_CUT_REGISTER,
    GUEST_CUT_TIMER,
    GUEST_CUT_ENABLE
  } guest_cut_way_e;
  int guest_number;
  bit guest_cut_refused;
  bit guest_cut_several;
  bit guest_cut_timer;
  guest_cut_way_e guest_cut_way;
  bit guest_overflow;
  bit guest_ring_full;
  bit guest_ring_alone;
  covergroup guest_cut_cg;
    coverpoint guest_number {bins first = {0}; bins middle = {[1 : 6]}; bins last = {7};}
    coverpoint guest_cut_refused;
    coverpoint guest_cut_several;
    coverpoint guest_cut_timer;
    coverpoint guest_cut_way {
      bins register = {GUEST_CUT_REGISTER};
      bins timer = {GUEST_CUT_TIMER};
      bins enable = {GUEST_CUT_ENABLE};
    }
    several_by_way: cross guest_cut_several, guest_cut_way;
  endgroup
  covergroup guest_record_cg;
    coverpoint guest_number {bins first = {0}; bins middle = {[1 : 6]}; bins last = {7};}
    coverpoint guest_overflow;
    coverpoint guest_ring_full;
    coverpoint guest_ring_alone;
    ring_by_guest: cross guest_number, guest_ring_full;
  endgroup
  covergroup guest_write_cg;
    coverpoint guest_number {bins first = {0}; bins middle = {[1 : 6]}; bins last = {7};}
  endgroup
  guest_event_e guest_event;
  covergroup guest_event_cg;
    coverpoint guest_event {
      bins enable_refused = {GUEST_ENABLE_REFUSED};
      bins bin_handover = {GUEST_BIN_HANDOVER};
      bins parked_discard = {GUEST_PARKED_DISCARD};
    }
  endgroup

  // interrupts
  int msix_vector;
  side_e msix_side;
  covergroup msix_cg;
    coverpoint msix_vector {bins doorbells = {[0 : 23]}; bins sources[] = {[24 : 29]};}
    coverpoint msix_side;
  endgroup

  // containment
  typedef enum int {
    CONTAIN_WRITE_DROPPED,
    CONTAIN_READ_REFUSED,
    CONTAIN_CPL_DROPPED,
    CONTAIN_TAG_RETIRED,
    CONTAIN_TAG_QUARANTINED,
    CONTAIN_OWN_READ_DROPPED,
    CONTAIN_EXIT_HELD,
    CONTAIN_STARTED_WHOLE
  } contain_event_e;
  contain_event_e contain_event;
  side_e contain_side;
  bit contain_by_link;
  covergroup contain_cg;
    coverpoint contain_event {
      bins write_dropped = {CONTAIN_WRITE_DROPPED};
      bins read_refused = {CONTAIN_READ_REFUSED};
      bins cpl_dropped = {CONTAIN_CPL_DROPPED};
      bins tag_retired = {CONTAIN_TAG_RETIRED};
      bins tag_quarantined = {CONTAIN_TAG_QUARANTINED};
      bins own_read_dropped = {CONTAIN_OWN_READ_DROPPED};
      bins exit_held = {CONTAIN_EXIT_HELD};
      bins started_whole = {CONTAIN_STARTED_WHOLE};
    }
    coverpoint contain_side;
    coverpoint contain_by_link;
    event_side: cross contain_event, contain_side;
  endgroup

  // tag reuse: what freed the tag, and cycles past the first cycle allowed
  int reuse_way;
  longint reuse_margin;
  covergroup reuse_cg;
    coverpoint reuse_way {bins completion = {0}; bins quarantine = {1};}
    coverpoint reuse_margin {bins at_bound = {[0 : 3]}; bins near = {[4 : 15]}; bins later = {[16 : $]};}
    way_margin: cross reuse_way, reuse_margin;
  endgroup

  // prefix cases of arriving TLPs
  typedef enum int {
    PFX_UNTAGGED,
    PFX_TABLE_OFF,
    PFX_TABLE_HIT,
    PFX_TABLE_MISS,
    PFX_NOT_PASID,
    PFX_MESSAGE,
    PFX_COMPLETION,
    PFX_REGISTER,
    PFX_UNSUP_TYPE
  } prefix_case_e;
  prefix_case_e prefix_case;
  side_e prefix_side;
  bit prefix_posted;
  covergroup prefix_cg;
    coverpoint prefix_case {
      bins untagged = {PFX_UNTAGGED};
      bins table_off = {PFX_TABLE_OFF};
      bins table_hit = {PFX_TABLE_HIT};
      bins table_miss = {PFX_TABLE_MISS};
      bins not_pasid = {PFX_NOT_PASID};
      bins message = {PFX_MESSAGE};
      bins completion = {PFX_COMPLETION};
      bins register = {PFX_REGISTER};
      bins unsup_type = {PFX_UNSUP_TYPE};
    }
    coverpoint prefix_side;
    coverpoint prefix_posted;
    case_side: cross prefix_case, prefix_side;
    case_posted: cross prefix_case, prefix_posted;
  endgroup

  // x16 build: where TLPs start in a beat, on RX and on TX
  side_e half_side;
  bit half_tx;
  int unsigned start_half;
  int half_count;
  bit beat_shared;
  covergroup halves_cg;
    coverpoint half_side;
    coverpoint half_tx;
    coverpoint start_half {bins low = {0}; bins high = {1};}
    coverpoint half_count {bins one = {1}; bins two = {2}; bins more = {[3 : 17]};}
    coverpoint beat_shared;
    placement: cross half_tx, start_half, half_count;
    shared: cross half_tx, start_half, beat_shared;
  endgroup

  // x16 build: two starts in one TX beat, by the queues the two TLPs left from. The five
  // queues are told apart by what the scoreboard matched each TLP to, because forwarded and
  // bridge-made writes, and forwarded and bridge-made completions, look alike at the pins.
  typedef enum int {
    QUEUE_FP,
    QUEUE_LP,
    QUEUE_NP,
    QUEUE_FC,
    QUEUE_LC
  } queue_e;
  int queue_pair;
  covergroup x16_pair_cg;
    coverpoint queue_pair {
      bins fp_fp = {0};
      bins fp_lp = {1};
      bins fp_np = {2};
      bins fp_fc = {3};
      bins fp_lc = {4};
      bins lp_np = {6};
      bins lp_fc = {7};
      bins lp_lc = {8};
      bins np_fc = {9};
      bins np_lc = {10};
      bins fc_fc = {11};
      bins fc_lc = {12};
      // LP and LC start one TLP of their own per beat, as NP does
      ignore_bins one_per_beat = {5, 13};
    }
  endgroup

  // x16 build: the half a forwarded TLP started in on RX and on TX
  int half_move;
  bit move_several;
  covergroup x16_move_cg;
    coverpoint half_move {
      bins low_low = {0};
      bins low_high = {1};
      bins high_low = {2};
      bins high_high = {3};
    }
    coverpoint move_several;
    move_by_size: cross half_move, move_several;
  endgroup

  // x16 build: two completions in one RX beat, by what each came to
  typedef enum int {
    CPL_OUT_PART,
    CPL_OUT_LAST,
    CPL_OUT_STATUS,
    CPL_OUT_MISMATCH,
    CPL_OUT_UNEXPECTED,
    CPL_OUT_LATE,
    CPL_OUT_OTHER
  } cpl_outcome_e;
  typedef enum int {
    CPL_PAIR_TWO_TAGS,
    CPL_PAIR_SAME_TAG,
    CPL_PAIR_SECOND_STALE,
    CPL_PAIR_SECOND_STATUS,
    CPL_PAIR_LAST_THEN_UNEXPECTED,
    CPL_PAIR_STATUS_THEN_UNEXPECTED,
    CPL_PAIR_LATE_THEN_LATE,
    CPL_PAIR_OTHER
  } cpl_pair_e;
  cpl_pair_e cpl_pair;
  covergroup x16_cpl_cg;
    coverpoint cpl_pair {
      bins two_tags = {CPL_PAIR_TWO_TAGS};
      bins same_tag = {CPL_PAIR_SAME_TAG};
      bins second_stale = {CPL_PAIR_SECOND_STALE};
      bins second_status = {CPL_PAIR_SECOND_STATUS};
      bins last_then_unexpected = {CPL_PAIR_LAST_THEN_UNEXPECTED};
      bins status_then_unexpected = {CPL_PAIR_STATUS_THEN_UNEXPECTED};
      bins late_then_late = {CPL_PAIR_LATE_THEN_LATE};
    }
  endgroup

  // x16 build: register accesses applied in one cycle
  int reg_host;
  int reg_chassis;
  covergroup x16_reg_cg;
    coverpoint reg_host {bins one = {1}; bins two = {2};}
    coverpoint reg_chassis {bins one = {1}; bins two = {2};}
    sides: cross reg_host, reg_chassis;
  endgroup

  // x16 build: a cut against a beat with a tracked write in each half, by the cycles from
  // the beat's first cycle on the RX pins to the cut
  int cut_gap;
  covergroup x16_cut_cg;
    coverpoint cut_gap {bins at_arrival = {0}; bins in_rx_cycle_1 = {1};}
  endgroup

  // x16 build: a lone start in the low half that left too little credit for the next TLP,
  // which was ready by then
  int credit_kind;
  covergroup x16_credit_cg;
    coverpoint credit_kind {bins posted = {0}; bins read = {1}; bins completion = {2};}
  endgroup

  // x16 build: link down in a TLP on RX, by its first half and the halves sent before it
  int cut_start_half;
  int cut_halves_sent;
  bit cut_completion;
  covergroup x16_link_cg;
    coverpoint cut_start_half {bins low = {0}; bins high = {1};}
    coverpoint cut_halves_sent {bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};}
    coverpoint cut_completion;
    start_by_sent: cross cut_start_half, cut_halves_sent;
  endgroup

  // x16 build: the half in which a nullified TLP ends on TX
  int nullify_half;
  covergroup x16_nullify_cg;
    coverpoint nullify_half {bins low = {0}; bins high = {1};}
  endgroup

  // x16 build: beats from a window's CTRL write on the RX pins to a posted write through the
  // window. The commit governs the write from 7 beats on.
  int commit_gap;
  covergroup x16_commit_cg;
    coverpoint commit_gap {
      bins same_beat = {0};
      bins next_beat = {1};
      bins last_old = {6};
      bins first_new = {7};
    }
  endgroup

  function new();
    std::process self = std::process::self();
    string state;
    contain_cg = new();
    forwarded_cg = new();
    error_cg = new();
    completion_cg = new();
    tracker_cg = new();
    msix_cg = new();
    // added after the others, so the seeds of the earlier tests keep their stimulus
    state = self.get_randstate();
    reuse_cg = new();
    prefix_cg = new();
    guest_cut_cg = new();
    guest_record_cg = new();
    guest_event_cg = new();
    guest_write_cg = new();
    if (nk_build::lanes > 1) begin
      halves_cg = new();
      x16_pair_cg = new();
      x16_move_cg = new();
      x16_cpl_cg = new();
      x16_reg_cg = new();
      x16_cut_cg = new();
      x16_credit_cg = new();
      x16_link_cg = new();
      x16_nullify_cg = new();
      x16_commit_cg = new();
    end
    self.set_randstate(state);
  endfunction

  function void sample_half(side_e side, bit on_tx, int unsigned half, int unsigned halves,
                            bit shared_beat);
    if (halves_cg == null) return;
    half_side = side;
    half_tx = on_tx;
    start_half = half;
    half_count = halves;
    beat_shared = shared_beat;
    halves_cg.sample();
  endfunction

  // x16 corners seen by this test, by bin name, for the summary
  int unsigned x16_seen[string];
  string pair_names[14] = '{
      "fp_fp", "fp_lp", "fp_np", "fp_fc", "fp_lc", "lp_lp", "lp_np", "lp_fc", "lp_lc",
      "np_fc", "np_lc", "fc_fc", "fc_lc", "lc_lc"};
  string move_names[4] = '{"low_low", "low_high", "high_low", "high_high"};
  string cpl_pair_names[7] = '{
      "two_tags", "same_tag", "second_stale", "second_status", "last_then_unexpected",
      "status_then_unexpected", "late_then_late"};
  string credit_names[3] = '{"posted", "read", "completion"};

  function void note(string name);
    x16_seen[name]++;
  endfunction

  function void sample_two_starts(queue_e low, queue_e high);
    queue_e first = (low < high) ? low : high;
    queue_e second = (low < high) ? high : low;
    // index of the unordered pair in the order of the bins
    int first_index[5] = '{0, 5, 9, 11, 13};
    if (x16_pair_cg == null) return;
    // NP, LP and LC start one TLP of their own per beat
    if (first == second && first inside {QUEUE_NP, QUEUE_LP, QUEUE_LC}) begin
      nk_report::error("coverage", $sformatf("two starts of queue %s in one TX beat",
                                             first.name()));
      return;
    end
    queue_pair = first_index[first] + (second - first) - (first == QUEUE_NP ? 1 : 0);
    x16_pair_cg.sample();
    note({"pair.", pair_names[queue_pair]});
  endfunction

  function void sample_move(int unsigned rx_half, int unsigned tx_half, int unsigned halves);
    if (x16_move_cg == null) return;
    half_move = 2 * rx_half + tx_half;
    move_several = halves > 1;
    x16_move_cg.sample();
    note({"move.", move_names[half_move], move_several ? "_several" : "_one"});
  endfunction

  function void sample_cpl_pair(cpl_outcome_e low, cpl_outcome_e high, bit same_tag);
    if (x16_cpl_cg == null) return;
    if (!same_tag)
      cpl_pair = (low inside {CPL_OUT_PART, CPL_OUT_LAST} && high inside {CPL_OUT_PART, CPL_OUT_LAST}) ?
          CPL_PAIR_TWO_TAGS : CPL_PAIR_OTHER;
    else if (low == CPL_OUT_PART && high inside {CPL_OUT_PART, CPL_OUT_LAST})
      cpl_pair = CPL_PAIR_SAME_TAG;
    else if (low == CPL_OUT_PART && high == CPL_OUT_MISMATCH) cpl_pair = CPL_PAIR_SECOND_STALE;
    else if (low == CPL_OUT_PART && high == CPL_OUT_STATUS) cpl_pair = CPL_PAIR_SECOND_STATUS;
    else if (low == CPL_OUT_LAST && high == CPL_OUT_UNEXPECTED)
      cpl_pair = CPL_PAIR_LAST_THEN_UNEXPECTED;
    else if (low == CPL_OUT_STATUS && high == CPL_OUT_UNEXPECTED)
      cpl_pair = CPL_PAIR_STATUS_THEN_UNEXPECTED;
    else if (low == CPL_OUT_LATE && high == CPL_OUT_LATE) cpl_pair = CPL_PAIR_LATE_THEN_LATE;
    else cpl_pair = CPL_PAIR_OTHER;
    x16_cpl_cg.sample();
    if (cpl_pair != CPL_PAIR_OTHER) note({"cpl.", cpl_pair_names[cpl_pair]});
  endfunction

  function void sample_reg_cycle(int host, int chassis);
    if (x16_reg_cg == null) return;
    reg_host = host;
    reg_chassis = chassis;
    x16_reg_cg.sample();
    note($sformatf("reg.%0d_%0d", host, chassis));
  endfunction

  function void sample_cut_gap(int gap);
    if (x16_cut_cg == null) return;
    cut_gap = gap;
    x16_cut_cg.sample();
    note($sformatf("cut.gap_%0d", gap));
  endfunction

  function void sample_credit_one(int kind);
    if (x16_credit_cg == null) return;
    credit_kind = kind;
    x16_credit_cg.sample();
    note({"credit.", credit_names[kind]});
  endfunction

  function void sample_link_cut(int unsigned start, int unsigned sent, bit completion);
    if (x16_link_cg == null) return;
    cut_start_half = start;
    cut_halves_sent = sent;
    cut_completion = completion;
    x16_link_cg.sample();
    note($sformatf("link.%s_%0d_%s", start ? "high" : "low", sent, completion ? "cpl" : "other"));
  endfunction

  function void sample_nullify(int unsigned end_half);
    if (x16_nullify_cg == null) return;
    nullify_half = end_half;
    x16_nullify_cg.sample();
    note({"nullify.", end_half ? "high" : "low"});
  endfunction

  function void sample_commit_gap(longint gap);
    if (x16_commit_cg == null) return;
    commit_gap = int'(gap);
    x16_commit_cg.sample();
    if (gap >= 0 && gap <= 9) note($sformatf("commit.gap_%0d", gap));
  endfunction

  function void sample_forwarded(nk_expect entry, nk_tlp seen, bit rid_enabled, bit segment_mode);
    direction = entry.tx_side;
    kind = (entry.kind == EXP_FWD_P) ? 0 : (entry.kind == EXP_FWD_NP) ? 1 : 2;
    form_in = entry.src.is_4dw();
    form_out = seen.is_4dw();
    window = entry.seen_window();
    beats = seen.beats();
    segmented = segment_mode;
    rid_table = rid_enabled;
    nullified = seen.nullified;
    forwarded_cg.sample();
  endfunction

  function void sample_error(err_type_e etype, side_e side);
    error_type = etype;
    error_side = side;
    error_cg.sample();
  endfunction

  function void sample_completion(int status, bit split, bit late, bit timeout);
    cpl_status = status;
    cpl_split = split;
    cpl_late = late;
    cpl_timeout = timeout;
    completion_cg.sample();
  endfunction

  function void sample_record(int record_kind, bit overflowed);
    record_type = record_kind;
    overflow = overflowed;
    tracker_cg.sample();
  endfunction

  function void sample_cut(bit refused, bit from_timer);
    cut_refused = refused;
    timer_cut   = from_timer;
    record_type = 0;
    tracker_cg.sample();
  endfunction

  function void sample_guest_cut(int guest, bit refused, bit several, bit from_timer,
                                 bit by_enable = 0);
    guest_number = guest;
    guest_cut_refused = refused;
    guest_cut_several = several;
    guest_cut_timer = from_timer;
    guest_cut_way = from_timer ? GUEST_CUT_TIMER : by_enable ? GUEST_CUT_ENABLE :
        GUEST_CUT_REGISTER;
    guest_cut_cg.sample();
  endfunction

  // A ring overflow is an overflow with no discard and no host containment behind it. It is
  // alone when another guest cut in the same cycle completed without overflow.
  function void sample_guest_record(int guest, bit overflowed, bit ring_full, bit alone = 0);
    guest_number = guest;
    guest_overflow = overflowed;
    guest_ring_full = ring_full;
    guest_ring_alone = alone;
    guest_record_cg.sample();
  endfunction

  function void sample_guest_write(int guest);
    guest_number = guest;
    guest_write_cg.sample();
  endfunction

  function void sample_guest_event(guest_event_e what);
    guest_event = what;
    guest_event_cg.sample();
  endfunction

  function void sample_msix(side_e side, int vector);
    msix_side   = side;
    msix_vector = vector;
    msix_cg.sample();
  endfunction

  function void sample_contain(contain_event_e what, side_e side, bit by_link);
    contain_event = what;
    contain_side = side;
    contain_by_link = by_link;
    contain_cg.sample();
  endfunction

  function void sample_reuse(bit after_quarantine, longint margin);
    reuse_way = after_quarantine;
    reuse_margin = margin;
    reuse_cg.sample();
  endfunction

  function void sample_prefix(prefix_case_e what, side_e side, bit posted);
    prefix_case = what;
    prefix_side = side;
    prefix_posted = posted;
    prefix_cg.sample();
  endfunction

  function void summary();
    $display(
        "coverage: forwarded %0.1f%%, errors %0.1f%%, completions %0.1f%%, tracker %0.1f%%, MSI-X %0.1f%%, containment %0.1f%%, tag reuse %0.1f%%, prefixes %0.1f%%, guests %0.1f%%",
        forwarded_cg.get_inst_coverage(), error_cg.get_inst_coverage(),
        completion_cg.get_inst_coverage(), tracker_cg.get_inst_coverage(),
        msix_cg.get_inst_coverage(), contain_cg.get_inst_coverage(),
        reuse_cg.get_inst_coverage(), prefix_cg.get_inst_coverage(),
        (guest_cut_cg.get_inst_coverage() + guest_record_cg.get_inst_coverage() +
         guest_event_cg.get_inst_coverage() + guest_write_cg.get_inst_coverage()) / 4.0);
    if (halves_cg != null)
      $display(
          "coverage: halves %0.1f%%, x16 two starts %0.1f%%, half moves %0.1f%%, completion pairs %0.1f%%, register cycles %0.1f%%, cut beats %0.1f%%, credit for one %0.1f%%, link cuts %0.1f%%, nullify halves %0.1f%%, commit gaps %0.1f%%",
          halves_cg.get_inst_coverage(), x16_pair_cg.get_inst_coverage(),
          x16_move_cg.get_inst_coverage(), x16_cpl_cg.get_inst_coverage(),
          x16_reg_cg.get_inst_coverage(), x16_cut_cg.get_inst_coverage(),
          x16_credit_cg.get_inst_coverage(), x16_link_cg.get_inst_coverage(),
          x16_nullify_cg.get_inst_coverage(), x16_commit_cg.get_inst_coverage());
    if (x16_seen.size() != 0) begin
      string text;
      foreach (x16_seen[name]) text = {text, " ", name};
      $display("coverage: x16 corners seen:%s", text);
    end
  endfunction
endclass

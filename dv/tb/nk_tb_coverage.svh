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
    if (nk_build::lanes > 1) halves_cg = new();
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
      $display("coverage: halves %0.1f%%", halves_cg.get_inst_coverage());
  endfunction
endclass
